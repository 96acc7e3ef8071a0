# Synthesis of one build
# gatesyn tools/gmb_synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS UNITS LIBERTY...
# UNITS is one word of module names that keep their ports, so that each can
# be laid out alone and counted apart. The standard-cell Liberty comes first
# because it sets the units.

lassign $argv top file_list sdc_file out_dir threads units
set liberty_files [lrange $argv 6 end]

# Source files of a list, with nested lists expanded
# Lists take one word a line, comments, and -F (relative to the list) or -f.
proc list_sources {list_file} {
  set sources {}
  set list_dir [file dirname $list_file]
  set handle [open $list_file r]
  set words [regsub -all -line {//.*$} [read $handle] {}]
  close $handle
  set nested ""
  foreach word $words {
    if {$nested eq "-F"} {
      lappend sources {*}[list_sources [file join $list_dir $word]]
      set nested ""
    } elseif {$nested eq "-f"} {
      lappend sources {*}[list_sources $word]
      set nested ""
    } elseif {$word in {-F -f}} {
      set nested $word
    } else {
      lappend sources [file join $list_dir $word]
    }
  }
  return $sources
}

foreach liberty $liberty_files {
  read_liberty $liberty
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_keep_hierarchy -ports {*}$units
read_rtl -top $top {*}[list_sources $file_list]
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc_file

synthesize -stages $out_dir/stages

report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_wns > $out_dir/timing.rpt
report_tns >> $out_dir/timing.rpt
report_checks -path_count 20 -format end >> $out_dir/timing.rpt
report_checks -path_count 5 > $out_dir/paths.rpt
report_estimate -path_count 10 > $out_dir/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/limits.rpt

write_netlist $out_dir/$top.v
