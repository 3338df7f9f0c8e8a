# =============================================================================
# unit.mk : wry_pfq unit test
# =============================================================================

PFQ_OUT := $(UNIT_OUT)/pfq
PFQ_SRC := rtl/wry_pkg.sv rtl/wry_pfq_lbuf.sv rtl/wry_pfq_recent.sv rtl/wry_pfq_mdpf.sv \
           rtl/wry_pfq_xlat.sv \
           rtl/wry_pfq.sv \
           dv/unit/pfq/tb_pfq.sv

.PHONY: unit-pfq

unit-pfq:
	@mkdir -p $(PFQ_OUT)
	verilator --binary $(SIZE_DEFINES) --assert --timing --timescale 1ns/1ps -j 1 -Irtl -Wno-fatal \
	  --top-module tb_pfq -Mdir $(PFQ_OUT) -o tb_pfq $(PFQ_SRC) >$(PFQ_OUT)/build.log 2>&1 \
	  || { tail -30 $(PFQ_OUT)/build.log; exit 1; }
	$(PFQ_OUT)/tb_pfq +verilator+seed+5

UNIT_TESTS += unit-pfq
