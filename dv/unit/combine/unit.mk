# =============================================================================
# unit.mk : wry_combine unit test, with and without voting
# =============================================================================

UNIT_TESTS += unit-combine

COMBINE_OUT    := $(UNIT_OUT)/combine
COMBINE_SRC    := rtl/wry_pkg.sv rtl/wry_ram_1r1w.sv rtl/wry_rank_matrix.sv rtl/wry_rank_place.sv \
                  rtl/wry_combine_merge.sv rtl/wry_combine_cut.sv rtl/wry_combine.sv \
                  dv/unit/combine/tb_combine.sv

# Loops stay rolled in the C++ model, as in the wry_rank test
COMBINE_UNROLL := --unroll-count 4 --unroll-stmts 100

# At -O0 one variant took 73 s of build and 26 s of run CPU, against 136 s
# and 4 s at -O1
COMBINE_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0

.PHONY: unit-combine
unit-combine:
	@mkdir -p $(COMBINE_OUT)/vote $(COMBINE_OUT)/no_vote
	verilator --binary $(SIZE_DEFINES) --timing --assert -j 2 -Irtl -Wno-WIDTH -MAKEFLAGS "$(COMBINE_OPT)" $(COMBINE_UNROLL) --top-module tb_combine \
	  --Mdir $(COMBINE_OUT)/vote -o tb_combine $(COMBINE_SRC) > $(COMBINE_OUT)/vote/build.log 2>&1 \
	  || { tail -30 $(COMBINE_OUT)/vote/build.log; exit 1; }
	$(COMBINE_OUT)/vote/tb_combine
	verilator --binary $(SIZE_DEFINES) --timing --assert -j 2 -Irtl -Wno-WIDTH -MAKEFLAGS "$(COMBINE_OPT)" $(COMBINE_UNROLL) --top-module tb_combine -DNO_VOTE \
	  --Mdir $(COMBINE_OUT)/no_vote -o tb_combine $(COMBINE_SRC) > $(COMBINE_OUT)/no_vote/build.log 2>&1 \
	  || { tail -30 $(COMBINE_OUT)/no_vote/build.log; exit 1; }
	$(COMBINE_OUT)/no_vote/tb_combine
