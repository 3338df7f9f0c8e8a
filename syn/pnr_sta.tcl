# =============================================================================
# pnr_sta.tcl : routed timing, size and routing state of one unit
# =============================================================================

read_db $::env(WRY_ODB)
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(WRY_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_sdc $::env(WRY_SDC)
read_spef $::env(WRY_SPEF)
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
# Fill, tap and end cells are physical only and are not counted.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type eq "CORE"} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal net with two or more terminals and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  set wire [$net getWire]
  if {$terms >= 2 && ($wire eq "NULL" || $wire eq "")} {
    incr unrouted
  }
}

# -----------------------------------------------------------------------------
# Worst slack by corner
# -----------------------------------------------------------------------------
proc worst {delay corner args} {
  set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner \
    -sort_by_slack {*}$args] 0]
  if {$path_end eq ""} {
    return none
  }
  return [format %.1f [get_property $path_end slack]]
}

# Recovery and removal of the reset release
set async_pins [get_pins -quiet -hierarchical -filter "name == RESETN || name == SETN"]
set to_async [expr {[llength $async_pins] ? [list -to $async_pins] : {}}]

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -fields {fanout cap slew}
  report_checks -path_delay min -corner $corner
  if {[llength $async_pins]} {
    report_checks -path_delay max -corner $corner {*}$to_async -fields {fanout cap slew}
    report_checks -path_delay min -corner $corner {*}$to_async -fields {fanout cap slew}
  }
}

puts ""
puts "wry_result routed [expr {[design_is_routed] ? 1 : 0}]"
puts "wry_result unrouted $unrouted"
puts "wry_result cells $cells"
puts "wry_result macros $macros"
puts [format "wry_result area_um2 %.1f" $area]
foreach corner {WC BC} {
  puts "wry_result ${corner}_setup_ps [worst max $corner]"
  puts "wry_result ${corner}_hold_ps [worst min $corner]"
  foreach {kind delay} {recovery max removal min} {
    set value [expr {[llength $async_pins] ? [worst $delay $corner {*}$to_async] : "none"}]
    puts "wry_result ${corner}_${kind}_ps $value"
  }
}
