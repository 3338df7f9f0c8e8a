# =============================================================================
# unit.mk : wry_rowupd unit test
# =============================================================================

ROWUPD_DIR      := dv/unit/rowupd
ROWUPD_OUT      := $(UNIT_OUT)/rowupd
ROWUPD_RTL      := rtl/wry_pkg.sv rtl/wry_rowupd.sv
ROWUPD_DEPS     := $(ROWUPD_RTL) rtl/wry_assert.svh $(wildcard $(ROWUPD_DIR)/*.cpp $(ROWUPD_DIR)/*.h)
ROWUPD_VARIANTS := full no_thin no_decay
ROWUPD_SEED     := 7

ROWUPD_PARAMS_full     :=
ROWUPD_PARAMS_no_thin  := -GTHIN_EN=0
ROWUPD_PARAMS_no_decay := -GDECAY_EN=0
ROWUPD_ARGS_full       :=
ROWUPD_ARGS_no_thin    := --no-thin
ROWUPD_ARGS_no_decay   := --no-decay

# Model executable per build option
define ROWUPD_BUILD
$(ROWUPD_OUT)/$(1)/Vwry_rowupd: $(ROWUPD_DEPS)
	@mkdir -p $(ROWUPD_OUT)/$(1)
	verilator --cc $(SIZE_DEFINES) $(if $(SIZE_DEFINES),-CFLAGS "$(SIZE_DEFINES)") --exe --build -j 2 \
	  --assert -O2 -Irtl \
	  --top-module wry_rowupd $(ROWUPD_PARAMS_$(1)) \
	  --Mdir $(ROWUPD_OUT)/$(1) -o Vwry_rowupd \
	  -CFLAGS "-I$(abspath $(ROWUPD_DIR))" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0" \
	  $(ROWUPD_RTL) $(abspath $(ROWUPD_DIR)/tb_rowupd.cpp) > $(ROWUPD_OUT)/$(1)/build.log 2>&1 \
	  || { tail -30 $(ROWUPD_OUT)/$(1)/build.log; exit 1; }
endef
$(foreach v,$(ROWUPD_VARIANTS),$(eval $(call ROWUPD_BUILD,$(v))))

.PHONY: unit-rowupd
unit-rowupd: $(foreach v,$(ROWUPD_VARIANTS),$(ROWUPD_OUT)/$(v)/Vwry_rowupd)
	@status=0; \
	for v in $(ROWUPD_VARIANTS); do \
	  case $$v in \
	    no_thin)  args="$(ROWUPD_ARGS_no_thin)" ;; \
	    no_decay) args="$(ROWUPD_ARGS_no_decay)" ;; \
	    *)        args="$(ROWUPD_ARGS_full)" ;; \
	  esac; \
	  timeout 300 $(ROWUPD_OUT)/$$v/Vwry_rowupd --seed=$(ROWUPD_SEED) $$args \
	    > $(ROWUPD_OUT)/$$v/run.log 2>&1; \
	  run=$$?; \
	  if [ $$run -eq 0 ]; then \
	    echo "unit-rowupd $$v: $$(tail -1 $(ROWUPD_OUT)/$$v/run.log)"; \
	  elif [ $$run -eq 124 ]; then \
	    echo "unit-rowupd $$v: FAILED, wall-clock time-out after 300 s"; \
	    status=1; \
	  else \
	    echo "unit-rowupd $$v: FAILED"; \
	    tail -40 $(ROWUPD_OUT)/$$v/run.log; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

UNIT_TESTS += unit-rowupd
