# ============================================================================
# synth.tcl
# gatesyn script: one build to a netlist with reports
# ============================================================================
#
# gatesyn tools/synth.tcl TOP LIST.f SDC OUT_DIR [DEFINE ...]
# Liberty files come from $SYNTH_LIBS, the standard cells first because the
# first library sets the time unit. $SYNTH_STAGES, if set, names the folder of
# the inner stages for the equivalence check, and $SYNTH_KEEP the modules that
# keep their ports.

lassign $argv top list sdc out_dir
set defines [lrange $argv 4 end]

if {$out_dir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP LIST.f SDC OUT_DIR \[DEFINE ...\]"
  exit 2
}

# ----------------------------------------------------------------------------
# File lists: -F, -f, +define+ and +incdir+, with // comments
# ----------------------------------------------------------------------------

proc read_file_list {path} {
  set dir [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F"} {
      incr i
      read_file_list [file join $dir [lindex $words $i]]
    } elseif {$word eq "-f"} {
      incr i
      read_file_list [lindex $words $i]
    } elseif {[string match {+define+*} $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          read_rtl -define $define
        }
      }
    } elseif {[string match {+incdir+*} $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {
          read_rtl -include [file join $dir $folder]
        }
      }
    } else {
      read_rtl [file join $dir $word]
    }
  }
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

file mkdir $out_dir
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
if {[info exists ::env(SYNTH_DONT_USE)]} {
  set_dont_use $::env(SYNTH_DONT_USE)
}

# Every module is kept for the hierarchy report, with logic still optimized
# across the borders, so the netlist is that of a flat synthesis.
set_keep_hierarchy -all -across

read_rtl -top $top
foreach define $defines {
  read_rtl -define $define
}
read_file_list $list

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

# Units named in $SYNTH_KEEP keep their ports, for proofs unit by unit
if {[info exists ::env(SYNTH_KEEP)]} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}

set_design_rules -same_polarity
read_sdc $sdc

# Inner stages guide the equivalence check and leave the netlist as it is
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)]} {
  set stage_options [list -stages $::env(SYNTH_STAGES)]
}
synthesize -effort medium {*}$stage_options

write_netlist $out_dir/$top.v
report_results                          > $out_dir/results.rpt
report_checks -path_count 20            > $out_dir/timing_setup.rpt
report_checks -path_delay min -path_count 20 > $out_dir/timing_hold.rpt
report_checks -path_count 5000 -slack_max 0 -format end > $out_dir/endpoints.rpt
report_wns                              > $out_dir/wns.rpt
report_tns                              > $out_dir/tns.rpt
report_cell_usage                       > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt
report_estimate                         > $out_dir/estimate.rpt
report_cell_usage                       > $out_dir/hierarchy.rpt
write_register_record -declared $out_dir/registers.txt

# ----------------------------------------------------------------------------
# Unit table from the hierarchy report
# ----------------------------------------------------------------------------

# Each module section gives its own cells with their areas and the modules
# kept below it. Flip-flops and latches count as registers.
proc read_hierarchy {path} {
  set channel [open $path r]
  set module ""
  while {[gets $channel line] >= 0} {
    if {[regexp {^=== (.+) ===$} $line -> module]} {
      if {$module eq "design hierarchy"} {
        break
      }
      set ::unit_cells($module)     0
      set ::unit_area($module)      0.0
      set ::unit_registers($module) 0
      set ::unit_macros($module)    0
      set ::unit_below($module)     {}
    } elseif {$module eq ""} {
      continue
    } elseif {[regexp {^\s+(\d+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
      set ::unit_cells($module) $count
      set ::unit_area($module)  $area
    } elseif {[regexp {^\s+(\d+)\s+[0-9.]+\s+(\S+)$} $line -> count cell]} {
      if {[regexp {^(DFF|SDF|DHL|DLL|ASYNC_DFF)} $cell]} {
        incr ::unit_registers($module) $count
      } elseif {[string match fake* $cell]} {
        incr ::unit_macros($module) $count
      }
    } elseif {[regexp {^\s+(\d+)\s+-\s{3}(\S+)$} $line -> count below]} {
      lappend ::unit_below($module) $below $count
    }
  }
  close $channel
}

proc unit_sum {module field} {
  set total [set ::unit_${field}($module)]
  foreach {below count} $::unit_below($module) {
    set total [expr {$total + $count * [unit_sum $below $field]}]
  }
  return $total
}

read_hierarchy $out_dir/hierarchy.rpt

# level variants are named after their instance in the netlist
set level_of [dict create]
set channel [open $out_dir/$top.v r]
set netlist [read $channel]
close $channel
foreach {-> module level} [regexp -all -inline -line {^ +(utm_level__\S+) .g_level\[(\d+)\]} $netlist] {
  dict set level_of $module $level
}
unset netlist

set rows {}
foreach {module count} $::unit_below($top) {
  set name $module
  if {[dict exists $level_of $module]} {
    set name "utm_level [dict get $level_of $module]"
  }
  lappend rows [list $name $count $module]
}
lappend rows [list "$top own logic" 1 {}]

set channel [open $out_dir/units.rpt w]
puts $channel [format "%-22s %9s %12s %10s %7s" unit cells "area (um2)" registers macros]
foreach row [lsort -index 0 $rows] {
  lassign $row name count module
  if {$module eq ""} {
    set values [list $::unit_cells($top) $::unit_area($top) $::unit_registers($top) $::unit_macros($top)]
  } else {
    set values {}
    foreach field {cells area registers macros} {
      lappend values [expr {$count * [unit_sum $module $field]}]
    }
  }
  puts $channel [format "%-22s %9d %12.1f %10d %7d" $name {*}$values]
}
puts $channel [format "%-22s %9d %12.1f %10d %7d" total [unit_sum $top cells] [unit_sum $top area] \
  [unit_sum $top registers] [unit_sum $top macros]]
close $channel

report_results
