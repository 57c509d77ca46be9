# ============================================================================
# buffer_slow_nets.tcl
# Buffer drivers still past their slew or load limit
# ============================================================================

# A net whose driver is a logic constant gets no wire in the placement
# estimate, so placement can leave a weak driver (the inverted carry of a
# full adder) far from its load. repair_design does not buffer such a net
# after global routing either, so each driver still past its limit gets a
# buffer beside it.

set slow_buffer_cell BUFx4_ASAP7_75t_R

# ----------------------------------------------------------------------------
# Drivers past their limits
# ----------------------------------------------------------------------------

proc slow_drivers { } {
  sta::redirect_string_begin
  report_check_types -max_slew -max_capacitance -violators
  set report [sta::redirect_string_end]

  set drivers [dict create]
  foreach line [split $report "\n"] {
    if { ![regexp {^(\S+)\s+\S+\s+\S+\s+\S+\s+\(VIOLATED\)$} [string trim $line] -> name] } {
      continue
    }
    set pin [get_pins -quiet $name]
    if { $pin eq "" } {
      continue
    }
    set net [get_nets -of_objects $pin]
    set driver [get_pins -quiet -of_objects $net -filter "direction==output"]
    if { [llength $driver] == 1 } {
      dict set drivers [get_full_name $driver] [get_full_name $net]
    }
  }
  return $drivers
}

proc limit_violations { } {
  expr { [sta::max_slew_violation_count] + [sta::max_capacitance_violation_count] }
}

estimate_parasitics -global_routing
set slow_before [limit_violations]
set slow_nets [slow_drivers]
if { $slow_before > 0 && [dict size $slow_nets] == 0 } {
  error "buffer_slow_nets: $slow_before limit violations, but no driver was read from the report"
}

# ----------------------------------------------------------------------------
# One buffer beside each driver
# ----------------------------------------------------------------------------

if { [dict size $slow_nets] > 0 } {
  global_route -start_incremental

  set block [ord::get_db_block]
  dict for {driver net} $slow_nets {
    set instance [$block findInst [get_full_name [get_cells -of_objects [get_pins $driver]]]]
    set box [$instance getBBox]
    set x [expr { ([$box xMin] + [$box xMax]) / 2.0 / [$block getDbUnitsPerMicron] }]
    set y [expr { ([$box yMin] + [$box yMax]) / 2.0 / [$block getDbUnitsPerMicron] }]
    insert_buffer -buffer_cell $slow_buffer_cell -net [get_nets $net] -location [list $x $y] \
      -buffer_name slow_buffer -net_name slow_net
    puts "Buffered $net after $driver"
  }

  detailed_placement
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_post_slow_buffers.rpt
  write_guides $::env(RESULTS_DIR)/route.guide

  estimate_parasitics -global_routing
}

puts "Slow nets: [dict size $slow_nets] buffered, limit violations $slow_before before and\
  [limit_violations] after"
