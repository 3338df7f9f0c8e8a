# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

export WRY_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= wry_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Units of the top, largest first
export WRY_TOP   = wry_top
export WRY_UNITS = wry_rank wry_combine wry_mdc wry_pctab wry_pfq wry_rowupd \
                   wry_csr wry_keyflt wry_mdmem wry_evin wry_thr

# Synthesis-only wrappers, each built from its units as the top is
export WRY_WRAPPERS                     = wry_syn_pctab_keyflt wry_syn_evin_keyflt \
                                          wry_syn_combine_pctab wry_syn_evin_pctab
export WRY_UNITS_wry_syn_pctab_keyflt   = wry_pctab wry_keyflt
export WRY_THROUGH_wry_syn_pctab_keyflt = u_keyflt/member_o
export WRY_UNITS_wry_syn_evin_keyflt    = wry_pctab wry_keyflt wry_evin
export WRY_UNITS_wry_syn_combine_pctab  = wry_combine wry_pctab
export WRY_THROUGH_wry_syn_combine_pctab = u_combine/keys_rd_idx_o*
export WRY_UNITS_wry_syn_evin_pctab     = wry_pctab wry_evin
export WRY_THROUGH_wry_syn_evin_pctab   = u_evin/ev_o*

export VERILOG_FILES        = $(addprefix $(WRY_ROOT)/,$(shell cat $(WRY_ROOT)/rtl/wry.f)) \
                              $(if $(filter $(DESIGN_NAME),$(WRY_WRAPPERS)),$(WRY_ROOT)/syn/$(DESIGN_NAME).sv)
export VERILOG_INCLUDE_DIRS = $(WRY_ROOT)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS -D WRY_ASAP7_MACROS -D WRY_ASAP7_CELLS
export VERILOG_DEFINES     += $(if $(filter layout,$(WRY_SIZE)),-D WRY_SIZE_LAYOUT,$(if $(filter-out full,$(WRY_SIZE)),$(error WRY_SIZE must be full or layout)))
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
# The sorting and merge loops unroll past the front end's default limit of 4,000.
export SYNTH_SLANG_ARGS     = --unroll-limit=100000
export SDC_FILE             = $(WRY_ROOT)/syn/constraints.sdc

# Macros
export WRY_MACROS      = fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(WRY_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(WRY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# Floorplan
# wry_rank has no macros, and its cells carry many pins (AO222, AO32, MAJ). At
# the common density its first router pass left about 1,080 violations per
# 1,000 cells, most of them end-of-line keep-outs on M2 at cell pins, against
# about 300 in the units that converged, so its cells are spread over the
# whole core.
#
# At 0.48 over the common core the run of the release candidate stopped at
# global routing. On a core of 30 % utilization at a density of 0.40 the first
# router pass still left about 820 violations per 1,000 cells, half of them
# end-of-line keep-outs on M2, so each cell is also padded by one site on
# either side to leave room for the pin access of its neighbour.
ifeq ($(DESIGN_NAME),wry_rank)
export CORE_UTILIZATION                   = 30
export PLACE_DENSITY                      = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# Timing repair
# Hold is repaired to 10 ps above zero after global routing, because detailed
# routing still moves short paths at the fast corner (wry_thr lost 1.8 ps of a
# zero-margin repair). The repair after clock tree synthesis keeps zero margin,
# because a margin there makes every enabled flop that feeds itself take two or
# more buffers and stops the repair at its buffer limit (wry_evin, wry_csr).
export HOLD_SLACK_MARGIN = $(if $(filter do-5_1_grt,$(MAKECMDGOALS)),10,0)

# Macro clock pins get 70 ps of hold uncertainty in the repair after global
# routing, 20 ps above the clock's. Their insertion delay moves against that of
# the flops between the global-route estimate and extraction. In wry_mdmem the
# reference flop of the port budget came 14.5 ps after the beat-buffer write
# clock in the estimate and 4.1 ps after it when extracted, and an input that
# the repair had left 10 ps above zero ended 6.0 ps short.
#
# wry_mdmem takes 110 ps, because its beat-buffer inputs come straight from
# the read data port, whose budget follows a reference flop. On the release
# candidate an input that the repair left 30 ps above zero at the sign-off
# uncertainty ended 0.8 ps short after extraction.
export WRY_MACRO_HOLD_UNCERTAINTY = $(if $(filter wry_mdmem,$(DESIGN_NAME)),110,70)

# The hold repair of wry_combine after global routing stalls on about twenty
# stream-macro write-data pins at -20 ps against the raised uncertainty. From
# its 330th iteration, with about 750 buffers in, it inserted one buffer an
# iteration with no change in slack or total, and it would have run for hours
# to the default limit of 20 %. Neither an iteration nor a pass limit of the
# repair ends that loop, so the buffers it may insert are capped. Those pins
# then meet the 50 ps of sign-off with about zero margin before detailed
# routing.
export WRY_HOLD_MAX_BUFFER_PERCENT = $(if $(filter wry_combine,$(DESIGN_NAME)),2.5,)
export PRE_GLOBAL_ROUTE_TCL       = $(WRY_ROOT)/syn/pnr_macro_hold.tcl
export POST_GLOBAL_ROUTE_TCL      = $(WRY_ROOT)/syn/pnr_macro_hold.tcl
