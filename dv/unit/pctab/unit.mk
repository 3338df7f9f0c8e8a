# =============================================================================
# unit.mk : PC table unit test
# =============================================================================

PCTAB_OUT := $(UNIT_OUT)/pctab
PCTAB_SRC := rtl/wry_pkg.sv rtl/wry_ram_1r1w.sv rtl/wry_keyflt.sv rtl/wry_pctab_reqbuf.sv \
             rtl/wry_pctab_keys.sv rtl/wry_pctab_req.sv rtl/wry_pctab.sv dv/unit/pctab/tb_pctab.sv

.PHONY: unit-pctab

unit-pctab:
	@mkdir -p $(PCTAB_OUT)
	verilator --binary $(SIZE_DEFINES) --assert --timing --timescale 1ns/1ps -j 2 -Irtl -Idv/unit/keyflt \
	  --top-module tb_pctab -Mdir $(PCTAB_OUT) -o tb_pctab $(PCTAB_SRC) >$(PCTAB_OUT)/build.log 2>&1 \
	  || { tail -30 $(PCTAB_OUT)/build.log; exit 1; }
	$(PCTAB_OUT)/tb_pctab +verilator+seed+7

UNIT_TESTS += unit-pctab
