lassign $argv top out_dir sdc file_list defines

# LIBRARIES
read_liberty {*}$::env(SYNTH_LIBS)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_thread_count $::env(SYNTH_THREADS)

# Registers keep their polarity, so the netlist can be proved against the RTL.
set_design_rules -same_polarity

# DESIGN
set channel [open $file_list]
set files [split [string trim [read $channel]] "\n"]
close $channel
set options [list -top $top -include rtl]
foreach name $defines {
  lappend options -define $name
}
read_rtl {*}$options {*}$files
link_design
read_sdc $sdc
synthesize -stages $out_dir/stages

# REPORTS
write_netlist $out_dir/$top.v
report_results > $out_dir/summary.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_checks -path_count 2000 -slack_max 0 -format end > $out_dir/endpoints.txt
report_memories > $out_dir/memories.txt
set channel [open $out_dir/worst_slack.txt w]
puts $channel [worst_slack]
close $channel
