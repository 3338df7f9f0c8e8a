# =============================================================================
# tb.mk : build and run the top-level testbench
# =============================================================================

TB_DIR       := dv/tb
TB_OUT       := $(OUT)/tb
TB_LIST      := dv/tests/cases/top_tests.txt
TB_KNOWN     := dv/tests/known_failures.txt
TB_JOBS      ?= 2
TB_PLUSARGS  := +verilator+rand+reset+2

TB_SRCS      := $(wildcard $(TB_DIR)/*.cpp)
TB_HDRS      := $(wildcard $(TB_DIR)/*.h)
TB_RTL       := $(shell cat $(RTL_F) 2>/dev/null) $(wildcard rtl/*.svh)

# Model sources, less any self-test program of its own
TB_MODEL_SRCS := $(filter-out %_test.cpp %_selftest.cpp %_main.cpp,$(wildcard dv/model/*.cpp))
TB_MODEL_HDRS := $(wildcard dv/model/*.h)

# The full build runs the long tests and is compiled for speed, the others
# run the smoke set only and are compiled for a shorter build.
TB_OPT       = $(if $(filter full,$(1)),-O2,-O1)
TB_CFLAGS    := -O2 -std=c++17 -I$(CURDIR)/$(TB_DIR) -I$(CURDIR)/dv/model
TB_VERILATE  = verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style -Irtl -f $(RTL_F) --top-module $(TOP) \
               $(PARAMS_$(1)) -o wry_tb \
               -MAKEFLAGS "OPT_FAST=$(call TB_OPT,$(1)) OPT_SLOW=-O0"

# -----------------------------------------------------------------------------
# Harness binary per build
# -----------------------------------------------------------------------------
# The harness is built with the model when the model's sources compile and
# link, and otherwise without it, so that it still runs and reports the model
# as not linked.
$(TB_OUT)/%/wry_tb: $(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(TB_MODEL_HDRS) $(TB_RTL) $(RTL_F) $(TB_DIR)/tb.mk
	@mkdir -p $(TB_OUT)/$*
	@rm -f $@
	@echo "tb: building $* harness"
	@if [ -n "$(TB_MODEL_SRCS)" ] && \
	   $(call TB_VERILATE,$*) -Mdir $(TB_OUT)/$*/obj_model \
	     -CFLAGS "$(TB_CFLAGS) -DTB_HAVE_MODEL -DTB_BUILD=\\\"$*\\\"" \
	     $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) > $(TB_OUT)/$*/build.log 2>&1; then \
	  cp $(TB_OUT)/$*/obj_model/wry_tb $@; \
	  echo "tb: $* harness built with the model"; \
	else \
	  echo "tb: $* harness with the model did not build, see $(TB_OUT)/$*/build.log"; \
	  grep -m5 -E "error|Error" $(TB_OUT)/$*/build.log || true; \
	  $(call TB_VERILATE,$*) -Mdir $(TB_OUT)/$*/obj_plain \
	    -CFLAGS "$(TB_CFLAGS) -DTB_BUILD=\\\"$*\\\"" \
	    $(abspath $(TB_SRCS)) > $(TB_OUT)/$*/build_plain.log 2>&1 || \
	    { tail -30 $(TB_OUT)/$*/build_plain.log; exit 1; }; \
	  cp $(TB_OUT)/$*/obj_plain/wry_tb $@; \
	  echo "tb: $* harness built WITHOUT the model (model: not linked)"; \
	fi

# obj_dir/wry_tb follows BUILD
obj_dir/wry_tb.build: FORCE
	@mkdir -p obj_dir
	@[ "`cat $@ 2>/dev/null`" = "$(BUILD)" ] || echo "$(BUILD)" > $@

obj_dir/wry_tb: $(TB_OUT)/$(BUILD)/wry_tb obj_dir/wry_tb.build
	cp $< $@

.PHONY: FORCE tb top-suite $(addprefix top-smoke-,$(BUILDS))
FORCE:

tb: obj_dir/wry_tb

# -----------------------------------------------------------------------------
# Tests: the whole list on BUILD, the smoke set on every other build
# -----------------------------------------------------------------------------
TB_RUN = python3 $(TB_DIR)/run_tests.py --list $(TB_LIST) --known $(TB_KNOWN) \
         --jobs $(TB_JOBS) --plusargs "$(TB_PLUSARGS)"

top-suite: $(TB_OUT)/$(BUILD)/wry_tb obj_dir/wry_tb
	$(TB_RUN) --build $(BUILD) --suite smoke,main --bin $< --logs $(TB_OUT)/$(BUILD)/logs

$(addprefix top-smoke-,$(BUILDS)): top-smoke-%: $(TB_OUT)/%/wry_tb
	$(TB_RUN) --build $* --suite smoke --bin $< --logs $(TB_OUT)/$*/logs

TOP_TESTS += top-suite $(addprefix top-smoke-,$(filter-out $(BUILD),$(BUILDS)))
