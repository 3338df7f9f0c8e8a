# =============================================================================
# Makefile : lint, elaboration and tests of Wryneck-PF
# =============================================================================

SHELL    := /bin/bash
BUILD    ?= full
BUILDS   := full no_mdpf no_thin no_decay no_probe no_vote
OUT      := build
export TMPDIR := /tmp

# Compiler cache, used when installed. Copies of the tree made by the mutant
# run inherit the cache folder of the tree that started them.
export OBJCACHE         := $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR       ?= $(abspath $(OUT))/ccache
export CCACHE_BASEDIR   := $(CURDIR)
export CCACHE_NOHASHDIR := 1

# Verilator writes every C++ file as its own compile unit instead of joining
# them into one unit per build job, and ccache takes precompiled headers. A
# planted fault then changes only the few files that hold the changed logic,
# so the tree and every mutant copy of one testbench compile the rest once.
# The generated code is the same either way. Compiled alone and cold, the
# unit-mdc files took 20 s against 40 s grouped, and those of unit-pfq and
# unit-pctab 41% and 21% more than grouped, while a second copy of unit-mdc
# or unit-pfq took 9 s or 8 s. The option reaches every call through
# VERILATOR_TEST_FLAGS, which the verilator wrapper script appends to its
# arguments although it does not document the variable. A wrapper that
# ignores it builds the same code, only slower.
ifeq ($(filter --output-groups,$(VERILATOR_TEST_FLAGS)),)
export VERILATOR_TEST_FLAGS := $(strip $(VERILATOR_TEST_FLAGS) --output-groups 0)
endif
export CCACHE_SLOPPINESS := pch_defines,time_macros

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

# Array size set of lint, elab and the unit tests. The reduced layout set is
# never run by the top-level tests, whose model knows the full set only.
SIZE    ?= full
SIZES   := full layout

SIZE_DEFINES_full   :=
SIZE_DEFINES_layout := -DWRY_SIZE_LAYOUT
SIZE_DEFINES        := $(SIZE_DEFINES_$(SIZE))
SIZE_TAG            := $(if $(filter full,$(SIZE)),,-$(SIZE))
UNIT_OUT            := $(OUT)/unit$(SIZE_TAG)
export WRY_SIZE      ?= $(SIZE)

ifeq ($(filter $(SIZE),$(SIZES)),)
$(error SIZE must be one of $(SIZES))
endif

ifneq ($(SIZE),full)
ifneq ($(filter test test-all top coverage,$(MAKECMDGOALS)),)
$(error the top-level tests and coverage run at full size only)
endif
endif

.PHONY: all lint elab test test-all unit top model synth pnr gate mutants clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every build
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@$(MAKE) --no-print-directory lint-one BUILD=$* SIZE=$(SIZE)

lint-one:
	@echo "lint: $(BUILD)$(SIZE_TAG)"
	verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt $(SIZE_DEFINES) -f $(RTL_F) --top-module $(TOP) $(PARAMS)
	slang -q -Irtl $(SIZE_DEFINES) -f $(RTL_F) --top $(TOP) $(subst -G,-G ,$(PARAMS))

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the design and rejects latches, loops and bad nets
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@$(MAKE) --no-print-directory elab-one BUILD=$* SIZE=$(SIZE)

elab-one:
	@mkdir -p $(OUT)/elab
	scripts/elab.sh $(BUILD)$(SIZE_TAG) $(OUT)/elab "$(subst -G,,$(PARAMS))" "$(SIZE_DEFINES)"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_TESTS :=
-include dv/unit/*/unit.mk
-include dv/tb/tb.mk

# The full build comes first so that its harness, and perf_listwalk after it,
# start ahead of the rest. The longest unit targets follow it.
test: $(TB_TEST_ORDER)
	@$(TB_TALLY) --units "$(UNIT_TESTS)" --unit-status $(TB_STATUS)

# Every test of the list on every build, which must pass before a release
test-all:
	@$(MAKE) --no-print-directory test TB_SCOPE=all

unit: $(UNIT_TESTS)

top: $(TB_RESULTS)
	@$(TB_TALLY)

# -----------------------------------------------------------------------------
# Line, branch and cover-point coverage over the top-level test list
# -----------------------------------------------------------------------------
.PHONY: coverage

# The data comes from the full-build runs of make test, which are run here
# only when they are missing or older than the harness.
coverage: $(TB_OUT)/full/results.tsv
	scripts/coverage.py --out $(OUT)/coverage --data $(TB_COVER_DIR) --results $< \
	  --logs $(TB_OUT)/full/logs --list $(TB_LIST) \
	  $(if $(and $(filter ci,$(TB_SCOPE)),$(TB_RELEASE_ONLY)),--release-only $(subst $(TB_SPACE),$(TB_COMMA),$(TB_RELEASE_ONLY)))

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

# -----------------------------------------------------------------------------
# ASAP7 layout unit by unit, outside CI (PNR_UNITS selects the units)
# -----------------------------------------------------------------------------
PNR_UNITS ?= wry_thr wry_evin wry_mdmem wry_csr wry_keyflt

pnr: $(addprefix pnr-,$(PNR_UNITS))
	scripts/pnr_report.py $(OUT)/pnr $(PNR_UNITS)

pnr-%:
	scripts/pnr.sh $* $(OUT)/pnr

# -----------------------------------------------------------------------------
# Gate-level reset check of a netlist from make synth, outside CI
# -----------------------------------------------------------------------------
GATE_NETLIST = $(if $(filter $(TOP),$(DESIGN)),$(OUT)/syn/$(TOP)/$(TOP).v,\
               $(OUT)/syn/$(DESIGN)/results/asap7/$(DESIGN)/base/1_2_yosys.v)

gate:
	scripts/gate.py $(DESIGN) $(GATE_NETLIST) $(OUT)/gate

# -----------------------------------------------------------------------------
# Top-level test of a top netlist against the model, outside CI
# -----------------------------------------------------------------------------
# The harness, model and test list are taken from GATE_REVISION, which must be
# the commit the netlist was synthesized from. GATE_UNITS adds unit netlists to
# a top whose units are black boxes, and the units not given run as RTL.
NETLIST       ?= $(GATE_NETLIST)
GATE_REVISION ?= HEAD
GATE_TEST     ?= smoke_listwalk
GATE_UNITS    ?=
GATE_JOBS     ?= 2

.PHONY: gate-test
gate-test:
	dv/gate/gate_test.py --netlist $(NETLIST) --revision $(GATE_REVISION) --test $(GATE_TEST) \
	  $(addprefix --unit ,$(GATE_UNITS)) --jobs $(GATE_JOBS) --out $(OUT)/gate/test

clean:
	rm -rf $(OUT) obj_dir
