# =============================================================================
# tb.mk : build and run the top-level testbench
# =============================================================================

TB_DIR       := dv/tb
TB_OUT       := $(OUT)/tb
TB_LIST      := dv/tests/cases/top_tests.txt
TB_KNOWN     := dv/tests/known_failures.txt
TB_JOBS      ?= $(shell nproc 2>/dev/null || echo 2)
TB_PLUSARGS  := +verilator+rand+reset+2

# The default folder keeps obj_dir/wry_tb where the README shows it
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

# Only the full build runs the long perf tests, so the others trade run time
# for a shorter C++ build.
TB_OPT       = $(if $(filter full,$(1)),-O2,-O1)
TB_CFLAGS    := -O2 -std=c++17 -I$(CURDIR)/$(TB_DIR) -I$(CURDIR)/dv/model
TB_VERILATE  = verilator --cc --exe --build -j $(call TB_BUILD_JOBS,$(1)) --assert --x-assign unique \
               --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Irtl -f $(RTL_F) --top-module $(TOP) \
               $(PARAMS_$(1)) $(call TB_COVER,$(1)) -o wry_tb \
               -MAKEFLAGS "OPT_FAST=$(call TB_OPT,$(1)) OPT_SLOW=-O0"

# The full build is the only one instrumented. Its cover module and data
# writer are bound in from dv/coverage and leave the RTL as it is.
TB_COVER     = $(if $(filter full,$(1)),--coverage-line --coverage-user $(TB_COVER_SV) $(abspath $(TB_COVER_CPP)))

TB_DEPS      := $(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(TB_MODEL_HDRS) $(TB_RTL) $(RTL_F) $(TB_DIR)/tb.mk \
                $(TB_COVER_SV) $(TB_COVER_CPP)

# -----------------------------------------------------------------------------
# Scheduling of make test
# -----------------------------------------------------------------------------
# The full harness followed by perf_listwalk is the longest chain, so the full
# harness is built first, alone and on every core. The other five harnesses
# then start together with the full runner, which is held to half the jobs so
# that they get their slots, and the unit tests start once every harness is
# built. Building the other harnesses after the full one also keeps the
# compilers within memory. Everything but the full build runs at a lower
# priority.
TB_BUILD_JOBS = $(if $(filter full,$(1)),$(TB_JOBS),2)
TB_NICE       = $(if $(filter full,$(1)),,nice -n 10)
TB_FULL_JOBS := $(shell echo $$(( $(TB_JOBS) > 1 ? $(TB_JOBS) / 2 : 1 )))

# -----------------------------------------------------------------------------
# Harness binary per build, always linked with the model
# -----------------------------------------------------------------------------
$(TB_OUT)/%/wry_tb: $(TB_DEPS)
	@mkdir -p $(TB_OUT)/$*
	@rm -f $@
	@echo "tb: building $* harness"
	@[ -n "$(TB_MODEL_SRCS)" ] || { echo "tb: no model sources in dv/model"; exit 1; }
	@begin=$$(date +%s); \
	 $(call TB_NICE,$*) $(call TB_VERILATE,$*) -Mdir $(TB_OUT)/$*/obj \
	   -CFLAGS "$(TB_CFLAGS) -DTB_BUILD=\\\"$*\\\"" \
	   $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) > $(TB_OUT)/$*/build.log 2>&1 || \
	 { echo "tb: $* harness did not build, see $(TB_OUT)/$*/build.log"; \
	   grep -m10 -E "error|Error" $(TB_OUT)/$*/build.log; exit 1; }; \
	 cp $(TB_OUT)/$*/obj/wry_tb $@; \
	 echo "tb: $* harness built in $$(($$(date +%s) - begin)) s"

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
# Top-level runs, one runner per build
# -----------------------------------------------------------------------------
# Each runner starts as soon as its own harness is built and takes run slots
# from the make jobserver. It records its runs in results.tsv and leaves the
# verdict to the tally of make test, so that a failure on one build does not
# stop the others.
TB_RUN = python3 $(TB_DIR)/run_tests.py --list $(TB_LIST) --known $(TB_KNOWN) \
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
	     $(if $(filter full,$*),--jobs $(TB_FULL_JOBS) --cover-dir $(TB_COVER_DIR)); \
	 fi

TB_RESULTS   := $(foreach build,$(BUILDS),$(TB_OUT)/$(build)/results.tsv)

# One build, every suite or a few tests (make top-suite BUILD=no_thin ONLY=name,name)
top-suite: $(TB_OUT)/$(BUILD)/wry_tb $(TB_BIN_DIR)/wry_tb
	$(TB_RUN) --builds $(BUILD) $(if $(ONLY),--only $(ONLY))

# -----------------------------------------------------------------------------
# Tally of make test
# -----------------------------------------------------------------------------
# Each unit target runs in a sub-make whose status is recorded, for the same
# reason as the runners above.
TB_STATUS    := $(OUT)/unit/status

unit-status-%: | $(addprefix harness-,$(BUILDS))
	@mkdir -p $(TB_STATUS)
	@rm -f $(TB_STATUS)/$*
	@if nice -n 10 $(MAKE) --no-print-directory $*; then status=PASS; else status=FAIL; fi; \
	 echo $$status > $(TB_STATUS)/$*

TB_TALLY = python3 $(TB_DIR)/run_tests.py --summary --list $(TB_LIST) --known $(TB_KNOWN) --bins $(TB_OUT) \
           --builds $(shell echo $(BUILDS) | tr " " ,)
