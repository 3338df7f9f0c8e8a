# =============================================================================
# constraints.sdc : clock and port timing, 400 MHz
# =============================================================================

set clk_period   2500
set uncertainty  50
set in_max       625
set in_min       50
set out_max      625
set out_min      [expr {-$in_min}]

# Port electrical budget, in ps and fF
set drive_cell   BUFx2_ASAP7_75t_R
set reset_cell   DFFASRHQNx1_ASAP7_75t_R
set port_load    2.4

# The gated clock input of wry_pfq carries the same clock when the unit is
# timed alone.
create_clock -name clk -period $clk_period [get_ports -quiet {clk_i clk_gated_i}]
set_clock_uncertainty $uncertainty [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budget
# -----------------------------------------------------------------------------
# Port delays are measured from the clock pin of one flop rather than from the
# clock port. With ideal clocks the two are the same. After clock tree
# synthesis the neighbouring units see the same insertion delay, and measuring
# from the port would demand that delay as extra hold on every input path.
set reference_pin [lindex [all_registers -clock clk -clock_pins -edge_triggered] 0]
set reference     [expr {[llength $reference_pin] ? [list -reference_pin $reference_pin] : {}}]

# The minimum output delay is the negated minimum input delay, so every output
# holds for as long as the inputs of the unit it drives assume.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $in_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $in_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $out_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $out_min -clock clk {*}$reference [all_outputs]

set_driving_cell -lib_cell $drive_cell -pin Y $data_inputs
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# In the top, rst_ni is the asynchronous input of the reset synchronizer and
# is false. Everywhere else it is the synchronizer output, launched by a flop
# on clk, so its release is timed by the recovery and removal checks.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port]} {
  if {$::env(DESIGN_NAME) eq "wry_top"} {
    set_false_path -from $reset_port
  } else {
    set_driving_cell -lib_cell $reset_cell -from_pin CLK -pin QN $reset_port
  }
}

# -----------------------------------------------------------------------------
# Scan
# -----------------------------------------------------------------------------
# Scan mode is timed off. The input is tied low in functional operation and
# only holds the clock gates open in test, so it has no functional path.
set scan_port [get_ports -quiet scan_mode_i]
if {[llength $scan_port]} {
  set_case_analysis 0 $scan_port
}
