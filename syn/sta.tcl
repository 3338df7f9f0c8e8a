# =============================================================================
# sta.tcl : post-synthesis timing at the slow and fast corners
# =============================================================================

foreach lib $::env(WRY_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(WRY_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Resets are not buffered before placement, so only data pins are timed.
set_false_path -through [get_nets -hierarchical *rst_n*]

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3
report_wns
report_tns
report_worst_slack -max
report_worst_slack -min
