# =============================================================================
# unit.mk : key filter unit test
# =============================================================================

KEYFLT_OUT := $(UNIT_OUT)/keyflt
KEYFLT_SRC := rtl/wry_pkg.sv rtl/wry_ram_1r1w.sv rtl/wry_keyflt.sv \
              dv/unit/keyflt/tb_keyflt.sv

.PHONY: unit-keyflt

unit-keyflt:
	@mkdir -p $(KEYFLT_OUT)
	verilator --binary $(SIZE_DEFINES) --assert --timing --timescale 1ns/1ps -j 2 -Irtl -Idv/unit/keyflt \
	  --top-module tb_keyflt -Mdir $(KEYFLT_OUT) -o tb_keyflt $(KEYFLT_SRC) >$(KEYFLT_OUT)/build.log 2>&1 \
	  || { tail -30 $(KEYFLT_OUT)/build.log; exit 1; }
	$(KEYFLT_OUT)/tb_keyflt +verilator+seed+7

UNIT_TESTS += unit-keyflt
