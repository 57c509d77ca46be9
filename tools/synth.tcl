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
report_results
