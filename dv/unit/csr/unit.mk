# =============================================================================
# unit.mk : wry_csr unit test
# =============================================================================

CSR_OUT := $(UNIT_OUT)/csr
CSR_SRC := rtl/wry_pkg.sv rtl/wry_csr_pmu.sv rtl/wry_csr.sv dv/unit/csr/tb_csr.sv

.PHONY: unit-csr

unit-csr:
	@mkdir -p $(CSR_OUT)
	verilator --binary $(SIZE_DEFINES) --assert --timing --timescale 1ns/1ps -j 2 -Irtl -Wno-fatal \
	  --top-module tb_csr -Mdir $(CSR_OUT) -o tb_csr $(CSR_SRC) >$(CSR_OUT)/build.log 2>&1 \
	  || { tail -30 $(CSR_OUT)/build.log; exit 1; }
	$(CSR_OUT)/tb_csr

UNIT_TESTS += unit-csr
