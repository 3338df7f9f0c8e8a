# =============================================================================
# unit.mk : metadata cache unit test
# =============================================================================

MDC_DIR := dv/unit/mdc
MDC_OUT := $(UNIT_OUT)/mdc
MDC_RTL := rtl/wry_pkg.sv rtl/wry_ram_1p.sv rtl/wry_ram_1r1w.sv rtl/wry_mdc_data.sv \
           rtl/wry_mdc_wb.sv rtl/wry_mdc_miss.sv rtl/wry_mdc_walk.sv rtl/wry_mdc_update.sv rtl/wry_mdc_lookup.sv \
           rtl/wry_mdc_resp.sv rtl/wry_mdc.sv $(MDC_DIR)/tb_mdc.sv
MDC_RTL += $(MDC_DIR)/mdc_props.sv
MDC_RTL += $(MDC_DIR)/fill_hold_props.sv

.PHONY: unit-mdc

$(MDC_OUT)/Vtb_mdc: $(MDC_RTL) rtl/wry_assert.svh $(MDC_DIR)/tb_mdc.cpp $(MDC_DIR)/waivers.vlt
	@mkdir -p $(MDC_OUT)
	verilator --cc $(SIZE_DEFINES) $(if $(SIZE_DEFINES),-CFLAGS "$(SIZE_DEFINES)") --exe --build -j 2 --assert -O2 -Irtl --top-module tb_mdc $(MDC_DIR)/waivers.vlt \
	  --Mdir $(MDC_OUT) -o Vtb_mdc $(MDC_RTL) $(MDC_DIR)/tb_mdc.cpp \
	  >$(MDC_OUT)/build.log 2>&1 || { tail -30 $(MDC_OUT)/build.log; exit 1; }

unit-mdc: $(MDC_OUT)/Vtb_mdc
	$(MDC_OUT)/Vtb_mdc

UNIT_TESTS += unit-mdc
