lassign $argv top out_dir sdc file_list defines parameters blocks

# LIBRARIES
read_liberty {*}$::env(SYNTH_LIBS)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_thread_count $::env(SYNTH_THREADS)

# Registers keep their polarity, so the netlist can be proved against the RTL.
set_design_rules -same_polarity

# BLOCKS
# Each block named is built apart, once for each set of its parameters, and kept in the netlist.
# Built flat, the whole large build grows past the machine's memory in the bit-blasting step.
if {[llength $blocks] > 0} {
  set_keep_hierarchy -ports {*}$blocks
}

# DESIGN
set channel [open $file_list]
set files [split [string trim [read $channel]] "\n"]
close $channel
set options [list -top $top -include rtl]
foreach name $defines {
  lappend options -define $name
}
foreach setting $parameters {
  lappend options -parameter $setting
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
report_checks -path_count 20000 -slack_max 0 > $out_dir/failing_paths.txt
report_memories > $out_dir/memories.txt
set channel [open $out_dir/worst_slack.txt w]
puts $channel [worst_slack]
close $channel

# PATH GROUPS
# One line per start and end register group, with instance and bit indices folded, from a
# full path report: every failing endpoint into failing_groups.txt, and the 2,000 worst
# endpoints, whatever their slack, into worst_groups.txt, so a run that meets the clock still
# shows its closest groups. Levels of kept blocks are joined with a dot, as in a flat netlist.
proc register_group {pin} {
  if {[string first {$} $pin] >= 0} {
    set name [regsub {\$.*} $pin ""]
  } else {
    set name [regsub {/[^/]*$} $pin ""]
  }
  set name [string map {/ .} $name]
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return [string trimright $name ,]
}

proc write_groups {paths_file groups_file} {
  set channel [open $paths_file]
  set report [read $channel]
  close $channel
  array set worst {}
  array set count {}
  array set levels {}
  foreach block [lrange [split [string map [list "\nEndpoint " \x01] "\n$report"] \x01] 1 end] {
    if {![regexp {^(\S+), slack (\S+)} $block -> end_pin slack]} continue
    if {![regexp {Startpoint (\S+)} $block -> start_pin]} continue
    set key [list [register_group $start_pin] [register_group $end_pin]]
    set depth [expr {[regexp -all { -> } $block] - 1}]
    if {![info exists count($key)]} {
      set count($key) 0
      set worst($key) $slack
      set levels($key) $depth
    }
    incr count($key)
    if {$slack < $worst($key)} {
      set worst($key) $slack
    }
    if {$depth > $levels($key)} {
      set levels($key) $depth
    }
  }
  set rows {}
  foreach key [array names count] {
    lappend rows [list $worst($key) $count($key) $levels($key) {*}$key]
  }
  set channel [open $groups_file w]
  puts $channel [format "%10s %9s %6s  %s" slack endpoints levels "start -> end"]
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack endpoints depth start end
    puts $channel [format "%10.1f %9d %6d  %s -> %s" $slack $endpoints $depth $start $end]
  }
  close $channel
}

write_groups $out_dir/failing_paths.txt $out_dir/failing_groups.txt
report_checks -path_count 2000 > $out_dir/worst_paths.txt
write_groups $out_dir/worst_paths.txt $out_dir/worst_groups.txt
