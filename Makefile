# =============================================================================
# Makefile : lint, elaboration and tests of Wryneck-PF
# =============================================================================

SHELL    := /bin/bash
BUILD    ?= full
BUILDS   := full no_mdpf no_thin no_decay no_probe no_vote
OUT      := build
export TMPDIR := /tmp

RTL_F    := rtl/wry.f
TOP      := wry_top

# Build option parameters
PARAMS_full     :=
PARAMS_no_mdpf  := -GMDPF_EN=0
PARAMS_no_thin  := -GTHIN_EN=0
PARAMS_no_decay := -GDECAY_EN=0
PARAMS_no_probe := -GPROBE_EN=0
PARAMS_no_vote  := -GVOTE_EN=0
PARAMS          := $(PARAMS_$(BUILD))

ifeq ($(filter $(BUILD),$(BUILDS)),)
$(error BUILD must be one of $(BUILDS))
endif

.PHONY: all lint elab test unit top model synth mutants clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every build
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@$(MAKE) --no-print-directory lint-one BUILD=$*

lint-one:
	@echo "lint: $(BUILD)"
	verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP) $(PARAMS)
	slang -q -Irtl -f $(RTL_F) --top $(TOP) $(subst -G,-G ,$(PARAMS))

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the design and rejects latches, loops and bad nets
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@$(MAKE) --no-print-directory elab-one BUILD=$*

elab-one:
	@mkdir -p $(OUT)/elab
	scripts/elab.sh $(BUILD) $(OUT)/elab "$(subst -G,,$(PARAMS))"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_TESTS :=
TOP_TESTS  :=
-include dv/unit/*/unit.mk
-include dv/tb/tb.mk

test: unit top

unit: $(UNIT_TESTS)

top: $(TOP_TESTS)

# -----------------------------------------------------------------------------
# Line, branch and cover-point coverage over the top-level test list
# -----------------------------------------------------------------------------
.PHONY: coverage

coverage:
	scripts/coverage.py --out $(OUT)/coverage --verilate '$(call TB_VERILATE,full)' \
	  --cflags '$(TB_CFLAGS)' --sources '$(abspath $(TB_SRCS) $(TB_MODEL_SRCS))' \
	  --list $(TB_LIST) --known $(TB_KNOWN) --plusargs '$(TB_PLUSARGS)' --jobs $(TB_JOBS)

# -----------------------------------------------------------------------------
# Formal proofs of the metadata cache
# -----------------------------------------------------------------------------
.PHONY: formal

formal:
	scripts/formal.sh

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	scripts/model.sh $(OUT)/model

# -----------------------------------------------------------------------------
# Planted faults, each applied to a copy of the tree
# -----------------------------------------------------------------------------
mutants:
	scripts/mutants.sh $(OUT)/mutants

# -----------------------------------------------------------------------------
# ASAP7 synthesis and timing, outside CI (DESIGN selects a unit)
# -----------------------------------------------------------------------------
DESIGN ?= wry_top

synth:
	scripts/synth.sh $(DESIGN) $(OUT)/syn

clean:
	rm -rf $(OUT) obj_dir
