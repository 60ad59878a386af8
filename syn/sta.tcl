# Two-corner timing of a synthesized netlist

# Load both corners
suppress_msg 1212
define_corners WC BC
foreach lib $::env(SK_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SK_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(SK_NETLIST)
link_design $::env(SK_TOP)
read_sdc $::env(SK_SDC)

# Leave the reset out before placement
# The reset net is unbuffered until the layout flow builds its tree, so its
# fan-out to every control flop gives a meaningless slew here. Layout times it
# from the same constraint file.
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

# Count flops and macros by library cell
set flops 0
set macros [dict create]
set leaves 0
foreach instance [get_cells -hierarchical *] {
  if { ![$instance is_leaf] } {
    continue
  }
  incr leaves
  set name [get_property $instance ref_name]
  if { [regexp {^fake} $name] } {
    dict incr macros $name
  } elseif { [regexp {^(ASYNC_)?S?DFF|^DHL|^DLL} $name] } {
    incr flops
  }
}

# Count the cells between launch and capture
proc path_levels { path_end } {
  set path [$path_end path]
  set instances {}
  foreach pin [$path pins] {
    if { ![$pin is_top_level_port] } {
      set name [get_full_name [$pin instance]]
      if { [lsearch -exact $instances $name] < 0 } {
        lappend instances $name
      }
    }
  }
  set levels [llength $instances]
  foreach pin [list [[$path start_path] pin] [$path_end pin]] {
    if { ![$pin is_top_level_port] } {
      incr levels -1
    }
  }
  return $levels
}

# Take the figures from each search before the next one runs
proc slack_ps { path_end } {
  return [format %.1f [sta::time_sta_ui [$path_end slack]]]
}

# Find the three worst setup paths at the slow corner
set setup_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 3 \
  -endpoint_path_count 1 -sort_by_slack]
if { [llength $setup_ends] == 0 } {
  puts stderr "sta: no constrained setup path in $::env(SK_TOP)"
  exit 1
}
set setup_slack [slack_ps [lindex $setup_ends 0]]
set setup_paths {}
foreach path_end [lrange $setup_ends 0 2] {
  set path [$path_end path]
  lappend setup_paths "path [slack_ps $path_end] [path_levels $path_end]\
    [get_full_name [[$path start_path] pin]] [get_full_name [$path_end pin]]"
}
set tns [format %.1f [total_negative_slack -max]]

# Find the worst hold path at the fast corner
set hold_ends [find_timing_paths -path_delay min -scenes BC -group_path_count 1 \
  -endpoint_path_count 1 -sort_by_slack]
if { [llength $hold_ends] == 0 } {
  puts stderr "sta: no constrained hold path in $::env(SK_TOP)"
  exit 1
}
set hold_slack [slack_ps [lindex $hold_ends 0]]

# Write the figures for the summary
set out [open $::env(SK_REPORTS)/timing.txt w]
puts $out "slack $setup_slack"
puts $out "tns $tns"
puts $out "hold_slack $hold_slack"
puts $out "leaves $leaves"
puts $out "flops $flops"
dict for {name count} $macros {
  puts $out "macro $name $count"
}
foreach line $setup_paths {
  puts $out $line
}
close $out
puts "sta: setup $setup_slack ps at WC, hold $hold_slack ps at BC, $flops flops"

# Write the full reports
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout capacitance slew} \
  -digits 1 > $::env(SK_REPORTS)/setup.rpt
report_checks -path_delay min -scenes BC -group_path_count 3 -digits 1 > $::env(SK_REPORTS)/hold.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $::env(SK_REPORTS)/drv.rpt
