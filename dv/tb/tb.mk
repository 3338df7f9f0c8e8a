# =============================================================================
# tb.mk : build and run the top-level testbench
# =============================================================================

TB_DIR       := dv/tb
TB_OUT       := $(OUT)/tb
TB_LIST      := dv/tests/cases/top_tests.txt
TB_KNOWN     := dv/tests/known_failures.txt
TB_JOBS      ?= $(shell nproc 2>/dev/null || echo 2)
TB_PLUSARGS  := +verilator+rand+reset+2

# Default harness folder
TB_BIN_DIR   := $(if $(filter build,$(OUT)),obj_dir,$(OUT)/obj_dir)

TB_SRCS      := $(wildcard $(TB_DIR)/*.cpp)
TB_HDRS      := $(wildcard $(TB_DIR)/*.h)
TB_RTL       := $(shell cat $(RTL_F) 2>/dev/null) $(wildcard rtl/*.svh)

# Model sources, less any self-test program of its own
TB_MODEL_SRCS := $(filter-out %_test.cpp %_selftest.cpp %_main.cpp,$(wildcard dv/model/*.cpp))
TB_MODEL_HDRS := $(wildcard dv/model/*.h)

# Coverage instrumentation of the full build
TB_COVER_SV  := dv/coverage/wry_cover.sv
TB_COVER_CPP := dv/coverage/wry_cov_write.cpp
TB_COVER_DIR  = $(TB_OUT)/full/coverage

# One C++ level for the harness, the model and the hot Verilated code. The
# Verilated constructors and initial blocks run once, so they stay at -O0.
TB_OPT       ?= -O1
TB_CFLAGS    := -std=c++17 -I$(CURDIR)/$(TB_DIR) -I$(CURDIR)/dv/model

# Verilator only writes the C++ here. The compile is a sub-make on the make
# jobserver, so the compilers of every build share the -j limit of make.
TB_VERILATE  = verilator --cc --exe --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
               -Wno-style -Irtl -f $(RTL_F) --top-module $(TOP) $(PARAMS_$(1)) $(call TB_COVER,$(1)) -o wry_tb
TB_COMPILE   = OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TB_OPT) VM_PARALLEL_BUILDS=1

# The full build is the only one instrumented. Its cover module and data
# writer are bound in from dv/coverage and leave the RTL as it is.
TB_COVER     = $(if $(filter full,$(1)),--coverage-line --coverage-user $(TB_COVER_SV) $(abspath $(TB_COVER_CPP)))

TB_DEPS      := $(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(TB_MODEL_HDRS) $(TB_RTL) $(RTL_F) $(TB_DIR)/tb.mk \
                $(TB_COVER_SV) $(TB_COVER_CPP)

# -----------------------------------------------------------------------------
# Scheduling of make test
# -----------------------------------------------------------------------------
# The full harness followed by perf_listwalk is the longest chain, so the full
# harness is written first and its compilers run at normal priority. The
# other harnesses wait for it, which also keeps the compilers within memory.
# Everything but the full build runs at a lower priority. The full runner
# keeps half the processors as its own run slots beside the -j limit, because
# with tokens of the jobserver alone the other runners and the unit targets
# took nearly every free token and its runs went one at a time.
TB_NICE       = $(if $(filter full,$(1)),,nice -n 10)
TB_FULL_JOBS := $(shell echo $$(( $(TB_JOBS) > 1 ? $(TB_JOBS) / 2 : 1 )))

# -----------------------------------------------------------------------------
# Harness and model objects shared by every build
# -----------------------------------------------------------------------------
# These files do not include the Verilated model, so they are compiled once.
# The files that do, and wry_tb.cpp with its build name, go with each build.
TB_SHARED     := $(filter-out %/tb_env.cpp %/tb_tests.cpp %/wry_tb.cpp,$(TB_SRCS)) $(TB_MODEL_SRCS)
TB_OWN        := $(filter %/tb_env.cpp %/tb_tests.cpp %/wry_tb.cpp,$(TB_SRCS))
TB_SHARED_DIR := $(TB_OUT)/shared
TB_SHARED_LIB := $(TB_SHARED_DIR)/libwry_tb.a
TB_SHARED_OBJ := $(addprefix $(TB_SHARED_DIR)/,$(notdir $(TB_SHARED:.cpp=.o)))

vpath %.cpp $(TB_DIR) dv/model

$(TB_SHARED_DIR)/%.o: %.cpp $(TB_HDRS) $(TB_MODEL_HDRS) $(TB_DIR)/tb.mk
	@mkdir -p $(TB_SHARED_DIR)
	$(OBJCACHE) g++ $(TB_OPT) $(TB_CFLAGS) -c -o $@ $<

$(TB_SHARED_LIB): $(TB_SHARED_OBJ)
	@rm -f $@
	ar rcs $@ $^

# -----------------------------------------------------------------------------
# Harness binary per build, always linked with the model
# -----------------------------------------------------------------------------
$(TB_OUT)/%/wry_tb: $(TB_DEPS) $(TB_SHARED_LIB)
	@mkdir -p $(TB_OUT)/$*
	@rm -rf $@ $(TB_OUT)/$*/obj
	@echo "tb: building $* harness"
	@[ -n "$(TB_MODEL_SRCS)" ] || { echo "tb: no model sources in dv/model"; exit 1; }
	@date +%s > $(TB_OUT)/$*/build.begin
	@$(call TB_NICE,$*) $(call TB_VERILATE,$*) -Mdir $(TB_OUT)/$*/obj \
	   -CFLAGS "$(TB_CFLAGS) -DTB_BUILD=\\\"$*\\\"" \
	   $(abspath $(TB_OWN) $(TB_SHARED_LIB)) > $(TB_OUT)/$*/build.log 2>&1 || \
	 { echo "tb: $* harness did not verilate, see $(TB_OUT)/$*/build.log"; \
	   grep -m10 -E "error|Error" $(TB_OUT)/$*/build.log; exit 1; }
	@$(call TB_NICE,$*) $(MAKE) --no-print-directory -C $(TB_OUT)/$*/obj -f Vwry_top.mk $(TB_COMPILE) \
	   >> $(TB_OUT)/$*/build.log 2>&1 || \
	 { echo "tb: $* harness did not build, see $(TB_OUT)/$*/build.log"; \
	   grep -m10 -E "error|Error" $(TB_OUT)/$*/build.log; exit 1; }
	@cp $(TB_OUT)/$*/obj/wry_tb $@
	@echo "tb: $* harness built in $$(($$(date +%s) - $$(cat $(TB_OUT)/$*/build.begin))) s"

# The binary in TB_BIN_DIR follows BUILD
$(TB_BIN_DIR)/wry_tb.build: FORCE
	@mkdir -p $(TB_BIN_DIR)
	@[ "`cat $@ 2>/dev/null`" = "$(BUILD)" ] || echo "$(BUILD)" > $@

$(TB_BIN_DIR)/wry_tb: $(TB_OUT)/$(BUILD)/wry_tb $(TB_BIN_DIR)/wry_tb.build
	cp $< $@

.PHONY: FORCE tb top-suite
FORCE:

tb: $(TB_BIN_DIR)/wry_tb

# -----------------------------------------------------------------------------
# Tests of each build in CI
# -----------------------------------------------------------------------------
# make test runs the CI scope and make test-all the whole list on every build.
# A reduced build runs the smoke suite, the tests below and one in TB_SHARE of
# the main tests. The full build runs everything but TB_RELEASE_ONLY.
TB_SCOPE            ?= ci
TB_SHARE            := 3
TB_RELEASE_ONLY     := cold_start listwalk_k4_l4
TB_FEATURE_no_mdpf  := registers no_probe_ctrl replay_slow_fill pc_set_thrash mshr_new_keys drops_rows_off_chip
TB_FEATURE_no_thin  := registers aliased alias_burst_k4 params_k4_l4 self_successor rows_same_set
TB_FEATURE_no_decay := registers row_aging decay_every_cycle sampled_short_epoch method_rewrite rows_same_set
TB_FEATURE_no_probe := registers no_probe_ctrl slow_ports pf_port_stalled alias_burst_k4 method_rewrite_s113
TB_FEATURE_no_vote  := registers aliased alias_burst_k4 listwalk_ctx shared_key hash_chain batch_one_tree

TB_COMMA     := ,
TB_SPACE     := $(subst ,, )
TB_REDUCED   := $(filter-out full,$(BUILDS))
TB_SELECT     = --scope $(TB_SCOPE) --share $(TB_SHARE) --reduced $(subst $(TB_SPACE),$(TB_COMMA),$(TB_REDUCED)) \
                $(foreach build,$(TB_REDUCED),--feature $(build)=$(subst $(TB_SPACE),$(TB_COMMA),$(TB_FEATURE_$(build)))) \
                $(if $(TB_RELEASE_ONLY),--release-only $(subst $(TB_SPACE),$(TB_COMMA),$(TB_RELEASE_ONLY)))

# -----------------------------------------------------------------------------
# Top-level runs, one runner per build
# -----------------------------------------------------------------------------
# Each runner starts as soon as its own harness is built and takes run slots
# from the make jobserver. It records its runs in results.tsv and leaves the
# verdict to the tally of make test, so that a failure on one build does not
# stop the others.
TB_RUN = python3 $(TB_DIR)/run_tests.py --list $(TB_LIST) --known $(TB_KNOWN) $(TB_SELECT) \
         --jobs $(TB_JOBS) --plusargs "$(TB_PLUSARGS)" --bins $(TB_OUT) --logs $(TB_OUT)

# make test and make top always run the tests again. Other goals, such as make
# coverage, take the results already recorded while they are newer than the
# sources of the harness, the test list and the runner.
TB_GOALS     := $(or $(MAKECMDGOALS),all)
TB_AGAIN     := $(if $(filter test top all,$(TB_GOALS)),FORCE)

# A harness that does not build leaves no binary and no record, which the
# tally counts against every run of that build, and make goes on. These
# targets stay out of .PHONY, which would skip the pattern rule.
harness-%:
	@$(MAKE) --no-print-directory $(TB_OUT)/$*/wry_tb || echo "tb: no $* runs, as its harness did not build"

$(foreach build,$(filter-out full,$(BUILDS)),$(eval harness-$(build): | harness-full))

$(TB_OUT)/%/results.tsv: $(TB_DEPS) $(TB_LIST) $(TB_KNOWN) $(TB_DIR)/run_tests.py $(TB_AGAIN) | harness-%
	@rm -f $@
	@if [ -x $(TB_OUT)/$*/wry_tb ]; then \
	   echo "tb: running the $* tests"; \
	   $(call TB_NICE,$*) $(TB_RUN) --builds $* --results $@ \
	     $(if $(filter full,$*),--jobs $(TB_FULL_JOBS) --reserved --cover-dir $(TB_COVER_DIR)); \
	 fi

TB_RESULTS   := $(foreach build,$(BUILDS),$(TB_OUT)/$(build)/results.tsv)

# One build, every suite or a few tests (make top-suite BUILD=no_thin ONLY=name,name)
top-suite: TB_SCOPE := all
top-suite: $(TB_OUT)/$(BUILD)/wry_tb $(TB_BIN_DIR)/wry_tb
	$(TB_RUN) --builds $(BUILD) $(if $(ONLY),--only $(ONLY))

# -----------------------------------------------------------------------------
# Tally of make test
# -----------------------------------------------------------------------------
# Each unit target runs in a sub-make whose status is recorded, for the same
# reason as the runners above. The unit targets start once the full harness
# is built, at the priority of make formal and make mutants beside make test,
# and the longest go first. The wry_pctab testbench alone takes about 400 s
# of CPU to build on two processors, which held back the end of make test
# when the unit targets waited for every harness at nice 10.
TB_STATUS     := $(OUT)/unit/status
TB_UNIT_NICE  := nice -n 5
TB_UNIT_FIRST := unit-pctab unit-combine unit-rowupd unit-mdc
TB_TEST_ORDER := $(TB_OUT)/full/results.tsv \
                 $(addprefix unit-status-,$(foreach unit,$(TB_UNIT_FIRST),$(filter $(unit),$(UNIT_TESTS)))) \
                 $(filter-out $(TB_OUT)/full/results.tsv,$(TB_RESULTS)) \
                 $(addprefix unit-status-,$(filter-out $(TB_UNIT_FIRST),$(UNIT_TESTS)))

unit-status-%: | harness-full
	@mkdir -p $(TB_STATUS)
	@rm -f $(TB_STATUS)/$*
	@if $(TB_UNIT_NICE) $(MAKE) --no-print-directory $*; then status=PASS; else status=FAIL; fi; \
	 echo $$status > $(TB_STATUS)/$*

TB_TALLY = python3 $(TB_DIR)/run_tests.py --summary --list $(TB_LIST) --known $(TB_KNOWN) $(TB_SELECT) --bins $(TB_OUT) \
           --builds $(shell echo $(BUILDS) | tr " " ,)
