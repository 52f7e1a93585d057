# Synthesis and timing on the ASAP7 slow corner
#
# Arguments: top module, file list, SDC, output folder, purpose, then the
# macros to define. The purpose is timing, where the run also fails if the
# estimate of the layout or the ideal clock misses the clock, layout, where
# it writes the stages that guide the equivalence proof and leaves timing to
# layout, or netlist, which only writes the netlist and its reports, without
# the stages, whose memory a whole block at the layout size did not fit in on
# a shared machine. The run fails if any report is missing or lacks its section.

lassign $argv top file_list sdc out_dir purpose
set defines [lrange $argv 5 end]
if {$purpose ni {timing layout netlist}} {
  puts "ERROR: the purpose must be timing, layout or netlist, not '$purpose'"
  exit 2
}
file mkdir $out_dir

# Expand a file list with -f, -F and +incdir+ into sources and include folders
proc expand_list {path relative sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [expr {$relative ? [file dirname $path] : "."}]
  set handle [open $path]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $handle] {}]
  close $handle
  set words [split [string trim [regsub -all {\s+} $words { }]] { }]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F { incr i; expand_list [file join $base [lindex $words $i]] 1 sources includes }
      -f { incr i; expand_list [lindex $words $i] 0 sources includes }
      +incdir+* {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} { lappend includes [file join $base $dir] }
        }
      }
      "" {}
      default { lappend sources [file join $base $word] }
    }
  }
}

set sources {}
set includes {}
expand_list $file_list 1 sources includes

# Cell libraries first, because the first sets the units, then the macros
if {![info exists ::env(FLOW_HOME)]} {
  puts "ERROR: FLOW_HOME must name the OpenROAD flow folder that holds platforms/asap7"
  exit 2
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64
               fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}

# Leave out the cells that the platform keeps out of its own flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_reset_inputs rst_ni

# Run on SYNTH_THREADS threads; the netlist is the same at any count
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Keep each register's stored value as the source has it, so that the
# equivalence proof of the layout pairs registers
if {$purpose ne "timing"} {
  set_design_rules -same_polarity
}

set options [list -top $top]
foreach dir $includes { lappend options -include $dir }
foreach name $defines { lappend options -define $name }
read_rtl {*}$options {*}$sources
read_sdc $sdc
if {$purpose eq "layout"} {
  synthesize -effort high -stages $out_dir/stages
} else {
  synthesize -effort high
}

report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_delay max -group_path_count 1000 -format end > $out_dir/worst_ends.rpt
report_checks -path_delay max -path_count 5 > $out_dir/worst_paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.rpt
write_netlist $out_dir/$top.v

# Check that every report holds its section
proc read_text {path} {
  if {![file exists $path]} { return "" }
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

set missing 0
foreach {name pattern} {
  results.rpt {worst slack -?[0-9]}
  area.rpt {area [0-9]}
  cells.rpt {[0-9]+ cells}
  memories.rpt {.}
  wns.rpt {wns -?[0-9]}
  tns.rpt {tns -?[0-9]}
  worst_ends.rpt {slack -?[0-9]}
  worst_paths.rpt {slack \(}
  estimate.rpt {slack -?[0-9]}
} {
  if {![regexp $pattern [read_text $out_dir/$name]]} {
    puts "ERROR: report $name is missing or has no section matching '$pattern'"
    incr missing
  }
}
if {$missing > 0} {
  exit 1
}

# Summarize, and fail if the estimate of the layout misses the clock
set results [read_text $out_dir/results.rpt]
regexp {cells ([0-9]+)} $results -> cells
regexp {registers ([0-9]+)} $results -> registers
regexp {area ([0-9.]+)} $results -> area
regexp {worst slack (-?[0-9.]+)} $results -> ideal_slack
set estimate_slack ""
foreach {match value} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $out_dir/estimate.rpt]] {
  if {$estimate_slack eq "" || $value < $estimate_slack} { set estimate_slack $value }
}
set macros 0
foreach {match count} [regexp -all -inline -line {^\s*([0-9]+)\s+[0-9.]+\s+fake(?:ram7|regfile)_} \
                         [read_text $out_dir/cells.rpt]] {
  incr macros $count
}
set summary [open $out_dir/summary.rpt w]
puts $summary "cells $cells"
puts $summary "registers $registers"
puts $summary "area_um2 $area"
puts $summary "macros $macros"
puts $summary "period_ps [get_property [get_clocks clk_i] period]"
puts $summary "slack_estimate_ps $estimate_slack"
puts $summary "slack_ideal_clock_ps $ideal_slack"
close $summary
puts [read_text $out_dir/summary.rpt]
if {$purpose eq "timing"} {
  set missed 0
  if {$estimate_slack < 0} {
    puts "ERROR: the clock is missed by [expr {-$estimate_slack}] ps by the estimate of the layout"
    set missed 1
  }
  if {$ideal_slack < 0} {
    puts "ERROR: the clock is missed by [expr {-$ideal_slack}] ps on an ideal clock"
    set missed 1
  }
  if {$missed} {
    exit 1
  }
}
