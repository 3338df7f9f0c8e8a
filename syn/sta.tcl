# =============================================================================
# sta.tcl : post-synthesis timing of one corner
# =============================================================================

foreach lib $::env(WRY_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(WRY_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# -----------------------------------------------------------------------------
# Reset release
# -----------------------------------------------------------------------------
# Recovery and removal are checked at every asynchronous reset and set pin.
# The reset net is not buffered yet, so its slew leaves the Liberty tables
# and both figures are extrapolated until layout.
set sta_recovery_removal_checks_enabled 1
set async_pins [get_pins -quiet -hierarchical -filter "name == RESETN || name == SETN"]

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
proc is_port {pin} {
  return [get_property $pin is_port]
}

# Flops are named by instance, macros and ports by pin.
proc point_name {pin} {
  set name [get_full_name $pin]
  if {![is_port $pin]} {
    set cell [get_cells -of_objects $pin]
    if {![string match fake* [get_property $cell ref_name]]} {
      regsub {/[A-Za-z_]+$} $name "" name
    }
  }
  return $name
}

# Cells between the launching and the capturing element, and the largest
# fanout driven along the way.
proc path_depth {path_end} {
  set levels -1
  set fanout 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[is_port $pin] || [get_property $pin direction] ne "output"} {
      continue
    }
    incr levels
    set loads [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
      -filter "direction == input"]
    set fanout [expr {max($fanout, [llength $loads])}]
  }
  return [list [expr {max($levels, 0)}] $fanout]
}

# Startpoints and endpoints inside the design: flops, latches, clock gates
# and the clocked pins of the RAM macros.
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
set macro_clocks [get_pins -quiet -of_objects $macros \
  -filter "name == clk || name == rclk || name == wclk"]
set macro_inputs [get_pins -quiet -of_objects $macros \
  -filter "direction == input && name != clk && name != rclk && name != wclk"]
set clock_gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]

set internal_from [concat [all_registers -clock_pins] $macro_clocks]
set internal_to {}
foreach pin [all_registers -data_pins] {
  if {[get_property $pin name] ni {RESETN SETN}} {
    lappend internal_to $pin
  }
}
set internal_to [concat $internal_to $macro_inputs \
  [get_pins -quiet -of_objects $clock_gates -filter "name == ENA"]]

# One path group per class, so that the classes are sorted out in a single
# search. Filtering every query by thousands of pins instead takes minutes.
set classes {}
foreach {class from to} [list \
  internal    $internal_from          $internal_to \
  input       [all_inputs -no_clocks] $internal_to \
  output      $internal_from          [all_outputs] \
  feedthrough [all_inputs -no_clocks] [all_outputs] \
  reset       [concat [all_inputs -no_clocks] $internal_from] $async_pins] {
  if {[llength $from] && [llength $to]} {
    group_path -name $class -from $from -to $to
    lappend classes $class
  }
}

# Worst paths of each class, one per endpoint, then the worst slack and the
# number of failing endpoints of each class.
proc report_class_paths {delay count} {
  set kind [expr {$delay eq "max" ? "setup" : "hold"}]

  puts ""
  puts [format "%-6s %-11s %10s %6s %6s  %s" $kind class slack levels fanout path]
  foreach class {internal input output feedthrough reset} {
    if {[lsearch -exact $::classes $class] < 0} {
      set worst($class) none
      set failing($class) 0
      continue
    }
    set args [list -path_group $class]

    set path_ends [find_timing_paths -path_delay $delay {*}$args -sort_by_slack \
      -group_path_count [expr {$count * 50}] -endpoint_path_count 1 \
      -unique_paths_to_endpoint]
    set worst($class) none
    set shown {}
    foreach path_end $path_ends {
      set slack [get_property $path_end slack]
      if {$worst($class) eq "none"} {
        set worst($class) [format %.1f $slack]
      }

      # One line per pair of registers or buses
      set from [point_name [get_property $path_end startpoint]]
      set to [point_name [get_property $path_end endpoint]]
      set pair [regsub -all {\[[0-9]+\]} "$from $to" {[*]}]
      if {[lsearch -exact $shown $pair] >= 0 || [llength $shown] >= $count} {
        continue
      }
      lappend shown $pair
      lassign [path_depth $path_end] levels fanout
      puts [format "%-6s %-11s %10.1f %6d %6d  %s -> %s" $kind $class $slack \
        $levels $fanout $from $to]
    }

    set failing($class) [llength [find_timing_paths -path_delay $delay {*}$args \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
      -unique_paths_to_endpoint]]
  }

  foreach class {internal input output feedthrough reset} {
    puts "wry_result ${kind}_${class}_slack $worst($class)"
    puts "wry_result ${kind}_${class}_failing $failing($class)"
  }
}

# -----------------------------------------------------------------------------
# Unit boundaries
# -----------------------------------------------------------------------------
# Cells of the path by the unit instance they sit in, one entry each time
# the path enters an instance, such as "u_pctab:0 u_keyflt:12" for a
# registered output of wry_pctab.
proc unit_levels {path_end} {
  set runs {}
  set last ""
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[is_port $pin] || [get_property $pin direction] ne "output"} {
      continue
    }
    set parts [split [get_full_name $pin] /]
    set unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : "top"}]
    if {$unit ne $last} {
      lappend runs [list $unit 0]
      set last $unit
    }
    # The launching element is no level
    if {$first} {
      set first 0
    } else {
      lset runs end 1 [expr {[lindex $runs end 1] + 1}]
    }
  }
  return [join [lmap run $runs {format %s:%d {*}$run}] " "]
}

# Worst setup path leaving every output bus of every unit
proc report_boundaries {units} {
  set rows {}
  foreach cell [get_cells *] {
    if {[lsearch -exact $units [get_property $cell ref_name]] < 0} {
      continue
    }
    set buses {}
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $pin] ""] $pin
    }
    # A path end is freed by the next search, so each is printed at once.
    dict for {bus pins} $buses {
      # One path comes back for each path group the bus takes part in.
      set path_end [lindex [find_timing_paths -path_delay max -through $pins -sort_by_slack] 0]
      if {$path_end eq ""} {
        lappend rows [list 1e30 [format "%-8s %10s  %-40s %s" boundary none $bus \
          "(no constrained path)"]]
        continue
      }
      set slack [get_property $path_end slack]
      set from [point_name [get_property $path_end startpoint]]
      set to [point_name [get_property $path_end endpoint]]
      lappend rows [list $slack [format "%-8s %10.1f  %-40s %s -> %s (%s)" boundary \
        $slack $bus $from $to [unit_levels $path_end]]]
    }
  }

  puts ""
  puts [format "%-8s %10s  %-40s %s" boundary slack bus "path and levels by unit"]
  foreach row [lsort -real -index 0 $rows] {
    puts [lindex $row 1]
  }
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
check_setup -verbose

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew}
report_checks -path_delay min -group_path_count 3

report_class_paths max 15
report_class_paths min 5

if {[info exists ::env(WRY_UNITS)] && $::env(WRY_UNITS) ne ""} {
  report_boundaries $::env(WRY_UNITS)
}

# -----------------------------------------------------------------------------
# Macro addresses
# -----------------------------------------------------------------------------
# Worst setup path into the address pins of every macro, from anywhere and
# from the input ports, with the macro setup time included. An address
# driven from a port in the same cycle shows up in the second search with
# its levels by unit.
proc report_macro_addresses {macros} {
  set rows {}
  set worst(any) none
  set worst(input) none
  foreach macro $macros {
    foreach kind {addr_in raddr_in waddr_in} {
      set pins [get_pins -quiet -of_objects $macro -filter "name =~ ${kind}*"]
      if {![llength $pins]} {
        continue
      }
      foreach {start from} [list any {} input [list -from [all_inputs -no_clocks]]] {
        set path_end [lindex [find_timing_paths -path_delay max {*}$from -to $pins \
          -sort_by_slack] 0]
        if {$path_end eq ""} {
          continue
        }
        set slack [get_property $path_end slack]
        if {$worst($start) eq "none" || $slack < $worst($start)} {
          set worst($start) $slack
        }
        set begin [point_name [get_property $path_end startpoint]]
        set end [get_full_name [get_property $path_end endpoint]]
        lappend rows [list $slack [format "%-8s %-6s %10.1f  %s -> %s (%s)" address $start \
          $slack $begin $end [unit_levels $path_end]]]
      }
    }
  }

  # One line per array and start, for the worst of its macros
  puts ""
  puts [format "%-8s %-6s %10s  %s" address from slack "path and levels by unit"]
  set shown {}
  foreach row [lsort -real -index 0 $rows] {
    set pattern [regsub -all {\[[0-9]+\]} [lindex $row 1] {[*]}]
    set pattern [regsub {^ *address +[a-z]+ +[-0-9.]+} $pattern ""]
    set pattern "[lindex [lindex $row 1] 1] $pattern"
    if {[lsearch -exact $shown $pattern] < 0} {
      lappend shown $pattern
      puts [lindex $row 1]
    }
  }
  foreach start {any input} {
    set value [expr {$worst($start) eq "none" ? "none" : [format %.1f $worst($start)]}]
    set key [expr {$start eq "any" ? "macro_address_slack" : "macro_address_input_slack"}]
    puts "wry_result $key $value"
  }
}

report_macro_addresses $macros

# Worst path through each pin of WRY_THROUGH, from any startpoint and from
# flops and macros only. Input ports carry the full input budget, which a
# register in another unit would not use. A pin that is missing or has no
# constrained path is reported as none, which synth.sh rejects.
proc report_through {name key from} {
  set pins [get_pins -quiet $name]
  set path_end {}
  if {[llength $pins]} {
    set path_end [lindex [find_timing_paths -path_delay max {*}$from -through $pins \
      -sort_by_slack] 0]
  }
  puts ""
  if {$path_end eq ""} {
    puts "wry_result $key $name none"
    return
  }

  # The path end is freed by the next search, so it is read first.
  set slack [get_property $path_end slack]
  lassign [path_depth $path_end] levels fanout
  set by_unit [unit_levels $path_end]
  report_checks -path_delay max {*}$from -through $pins -fields {fanout cap slew}
  puts [format "%s %s: levels %d (%s), fanout %d" $key $name $levels $by_unit $fanout]
  puts [format "wry_result %s %s %.1f" $key $name $slack]
}

if {[info exists ::env(WRY_THROUGH)]} {
  foreach name $::env(WRY_THROUGH) {
    report_through $name through {}
    report_through $name through_reg [list -from $internal_from]
  }
}

puts ""
puts "wry_result async_pins [llength $async_pins]"
puts [format "wry_result setup_slack %.1f" [sta::worst_slack -max]]
puts [format "wry_result setup_tns %.1f" [sta::total_negative_slack -max]]
puts [format "wry_result hold_slack %.1f" [sta::worst_slack -min]]
puts [format "wry_result hold_tns %.1f" [sta::total_negative_slack -min]]
