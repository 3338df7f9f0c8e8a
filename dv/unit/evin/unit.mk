# =============================================================================
# unit.mk : event intake unit test
# =============================================================================

EVIN_OUT := $(UNIT_OUT)/evin
EVIN_SRC := rtl/wry_pkg.sv rtl/wry_evin.sv dv/unit/evin/tb_evin.sv

.PHONY: unit-evin

unit-evin:
	@mkdir -p $(EVIN_OUT)
	verilator --binary $(SIZE_DEFINES) --assert --timing --timescale 1ns/1ps -j 2 -Irtl -Idv/unit/evin \
	  --top-module tb_evin -Mdir $(EVIN_OUT) -o tb_evin $(EVIN_SRC) >$(EVIN_OUT)/build.log 2>&1 \
	  || { tail -30 $(EVIN_OUT)/build.log; exit 1; }
	$(EVIN_OUT)/tb_evin +verilator+seed+7

UNIT_TESTS += unit-evin
