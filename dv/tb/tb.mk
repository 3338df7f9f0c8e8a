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

# Only the full build runs the long perf tests, so the others trade run time
# for a shorter C++ build.
TB_OPT       = $(if $(filter full,$(1)),-O2,-O1)
TB_CFLAGS    := -O2 -std=c++17 -I$(CURDIR)/$(TB_DIR) -I$(CURDIR)/dv/model
TB_VERILATE  = verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style -Irtl -f $(RTL_F) --top-module $(TOP) \
               $(PARAMS_$(1)) -o wry_tb \
               -MAKEFLAGS "OPT_FAST=$(call TB_OPT,$(1)) OPT_SLOW=-O0"

# -----------------------------------------------------------------------------
# Harness binary per build, always linked with the model
# -----------------------------------------------------------------------------
$(TB_OUT)/%/wry_tb: $(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(TB_MODEL_HDRS) $(TB_RTL) $(RTL_F) $(TB_DIR)/tb.mk
	@mkdir -p $(TB_OUT)/$*
	@rm -f $@
	@echo "tb: building $* harness"
	@[ -n "$(TB_MODEL_SRCS)" ] || { echo "tb: no model sources in dv/model"; exit 1; }
	@$(call TB_VERILATE,$*) -Mdir $(TB_OUT)/$*/obj \
	   -CFLAGS "$(TB_CFLAGS) -DTB_BUILD=\\\"$*\\\"" \
	   $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) > $(TB_OUT)/$*/build.log 2>&1 || \
	 { echo "tb: $* harness did not build, see $(TB_OUT)/$*/build.log"; \
	   grep -m10 -E "error|Error" $(TB_OUT)/$*/build.log; exit 1; }
	@cp $(TB_OUT)/$*/obj/wry_tb $@
	@echo "tb: $* harness built"

# The binary in TB_BIN_DIR follows BUILD
$(TB_BIN_DIR)/wry_tb.build: FORCE
	@mkdir -p $(TB_BIN_DIR)
	@[ "`cat $@ 2>/dev/null`" = "$(BUILD)" ] || echo "$(BUILD)" > $@

$(TB_BIN_DIR)/wry_tb: $(TB_OUT)/$(BUILD)/wry_tb $(TB_BIN_DIR)/wry_tb.build
	cp $< $@

.PHONY: FORCE tb top-all top-suite
FORCE:

tb: $(TB_BIN_DIR)/wry_tb

# -----------------------------------------------------------------------------
# Tests: every suite on every build, one closing line for the whole run
# -----------------------------------------------------------------------------
TB_RUN = python3 $(TB_DIR)/run_tests.py --list $(TB_LIST) --known $(TB_KNOWN) \
         --jobs $(TB_JOBS) --plusargs "$(TB_PLUSARGS)" --bins $(TB_OUT) --logs $(TB_OUT)

# In make test the unit targets run first, and reaching this rule means that
# every one of them passed, so the closing line can count them.
TB_GOALS     := $(or $(MAKECMDGOALS),all)
TB_AFTER     := $(if $(filter test all,$(TB_GOALS)),$(UNIT_TESTS))
TB_BUILDS    := $(shell echo $(BUILDS) | tr " " ,)

top-all: $(foreach build,$(BUILDS),$(TB_OUT)/$(build)/wry_tb) | $(TB_AFTER)
	$(TB_RUN) --builds $(TB_BUILDS) --prior-passed $(words $(TB_AFTER))

# One build, every suite (make top-suite BUILD=no_thin ONLY=name,name)
top-suite: $(TB_OUT)/$(BUILD)/wry_tb $(TB_BIN_DIR)/wry_tb
	$(TB_RUN) --builds $(BUILD) $(if $(ONLY),--only $(ONLY))

TOP_TESTS += top-all
