# =============================================================================
# unit.mk : wry_mdmem unit test
# =============================================================================

MDMEM_DIR  := dv/unit/mdmem
MDMEM_OUT  := $(UNIT_OUT)/mdmem
MDMEM_RTL  := rtl/wry_pkg.sv rtl/wry_ram_1r1w.sv rtl/wry_mdmem.sv
MDMEM_DEPS := $(MDMEM_RTL) rtl/wry_assert.svh $(wildcard $(MDMEM_DIR)/*.cpp)
MDMEM_SEED := 11

$(MDMEM_OUT)/Vwry_mdmem: $(MDMEM_DEPS)
	@mkdir -p $(MDMEM_OUT)
	verilator --cc $(SIZE_DEFINES) --exe --build -j 2 --assert -O2 -Irtl \
	  --top-module wry_mdmem --Mdir $(MDMEM_OUT) -o Vwry_mdmem -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0" \
	  $(MDMEM_RTL) $(abspath $(MDMEM_DIR)/tb_mdmem.cpp) > $(MDMEM_OUT)/build.log 2>&1 \
	  || { tail -30 $(MDMEM_OUT)/build.log; exit 1; }

.PHONY: unit-mdmem

# The testbench drives 16 read and 8 write IDs, as many as the full set has
# MSHRs and writeback entries, so at the layout set it fails at once.
ifneq ($(SIZE),full)
unit-mdmem:
	@echo "unit-mdmem: FAILED, the testbench runs at full size only"; exit 1
else
unit-mdmem: $(MDMEM_OUT)/Vwry_mdmem
	@timeout 300 $(MDMEM_OUT)/Vwry_mdmem --seed=$(MDMEM_SEED) > $(MDMEM_OUT)/run.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then \
	  echo "unit-mdmem: $$(tail -1 $(MDMEM_OUT)/run.log)"; \
	elif [ $$status -eq 124 ]; then \
	  echo "unit-mdmem: FAILED, wall-clock time-out after 300 s"; \
	  exit 1; \
	else \
	  echo "unit-mdmem: FAILED"; \
	  tail -40 $(MDMEM_OUT)/run.log; \
	  exit 1; \
	fi
endif

UNIT_TESTS += unit-mdmem

# Writeback and discard counts of wry_mdc_wb in front of wry_mdmem
WBCOUNT_OUT := $(UNIT_OUT)/wb_count
WBCOUNT_SRC := rtl/wry_pkg.sv rtl/wry_ram_1r1w.sv rtl/wry_mdc_wb.sv rtl/wry_mdmem.sv \
               $(MDMEM_DIR)/tb_wb_count.sv

.PHONY: unit-wb-count
unit-wb-count:
	@mkdir -p $(WBCOUNT_OUT)
	verilator --binary $(SIZE_DEFINES) --timing --assert -j 2 -Irtl -Wno-WIDTH --top-module tb_wb_count \
	  --Mdir $(WBCOUNT_OUT) -o tb_wb_count $(WBCOUNT_SRC) > $(WBCOUNT_OUT)/build.log 2>&1 \
	  || { tail -30 $(WBCOUNT_OUT)/build.log; exit 1; }
	$(WBCOUNT_OUT)/tb_wb_count

UNIT_TESTS += unit-wb-count
