# =============================================================================
# pnr_macro_hold.tcl : macro hold uncertainty for the routing repair
# =============================================================================

# Sourced before and after global routing. The first call raises the hold
# uncertainty of every macro clock pin for the repair, the second takes it off
# again, so the SDC written for detailed routing and sign-off keeps the 50 ps
# of the constraints.
if {![info exists ::wry_macro_clock_pins]} {
  set ::wry_macro_clock_pins {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    foreach pin [get_pins -of_objects [get_cells [$inst getName]]] {
      if {[get_property $pin is_clock]} {
        lappend ::wry_macro_clock_pins $pin
      }
    }
  }
  if {[llength $::wry_macro_clock_pins]} {
    set_clock_uncertainty -hold $::env(WRY_MACRO_HOLD_UNCERTAINTY) $::wry_macro_clock_pins
  }
  puts "wry: hold uncertainty $::env(WRY_MACRO_HOLD_UNCERTAINTY) ps on\
    [llength $::wry_macro_clock_pins] macro clock pins"

  # Buffer cap of the repair after global routing
  if {[info exists ::env(WRY_HOLD_MAX_BUFFER_PERCENT)] && $::env(WRY_HOLD_MAX_BUFFER_PERCENT) ne ""
      && [info commands wry_repair_timing] eq ""} {
    rename repair_timing wry_repair_timing
    # The repair raises RSZ-0060 once the cap is reached, with its buffers
    # already in place, so that error alone is taken as the end of the repair.
    proc repair_timing {args} {
      if {[catch {wry_repair_timing -max_buffer_percent $::env(WRY_HOLD_MAX_BUFFER_PERCENT) {*}$args} message]} {
        if {![string match "*RSZ-0060*" $message]} {
          error $message
        }
        puts "wry: hold repair ended at its buffer cap"
      }
    }
    puts "wry: hold repair capped at $::env(WRY_HOLD_MAX_BUFFER_PERCENT) % of the instances in buffers"
  }
} else {
  if {[info commands wry_repair_timing] ne ""} {
    rename repair_timing {}
    rename wry_repair_timing repair_timing
  }
  if {[llength $::wry_macro_clock_pins]} {
    unset_clock_uncertainty -hold $::wry_macro_clock_pins
  }
  unset ::wry_macro_clock_pins
  puts "wry: macro hold uncertainty taken off"
}
