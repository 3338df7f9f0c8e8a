# =============================================================================
# unit.mk : wry_rank unit test
# =============================================================================

UNIT_TESTS += unit-rank

RANK_OUT    := $(UNIT_OUT)/rank
RANK_SRC    := rtl/wry_pkg.sv rtl/wry_rank_matrix.sv rtl/wry_rank_place.sv rtl/wry_rank.sv \
               dv/unit/rank/tb_rank.sv

# Loops stay rolled in the C++ model, because the unrolled candidate loops
# take minutes to compile, far longer than the test runs
RANK_UNROLL := --unroll-count 4 --unroll-stmts 100

.PHONY: unit-rank
unit-rank:
	@mkdir -p $(RANK_OUT)
	verilator --binary $(SIZE_DEFINES) --timing --assert -j 2 -Irtl -Wno-WIDTH -MAKEFLAGS OPT_FAST=-O1 $(RANK_UNROLL) --top-module tb_rank \
	  --Mdir $(RANK_OUT) -o tb_rank $(RANK_SRC) > $(RANK_OUT)/build.log 2>&1 \
	  || { tail -30 $(RANK_OUT)/build.log; exit 1; }
	$(RANK_OUT)/tb_rank
