# =============================================================================
# unit.mk : wry_thr unit test
# =============================================================================

THR_OUT := $(UNIT_OUT)/thr
THR_SRC := rtl/wry_pkg.sv rtl/wry_thr.sv dv/unit/thr/tb_thr.sv

.PHONY: unit-thr

unit-thr:
	@mkdir -p $(THR_OUT)
	verilator --binary $(SIZE_DEFINES) --assert --timing --timescale 1ns/1ps -j 2 -Irtl -Wno-fatal \
	  --top-module tb_thr -Mdir $(THR_OUT) -o tb_thr $(THR_SRC) >$(THR_OUT)/build.log 2>&1 \
	  || { tail -30 $(THR_OUT)/build.log; exit 1; }
	$(THR_OUT)/tb_thr

UNIT_TESTS += unit-thr
