# Slow-corner timing of a synthesized netlist

# Load the design
suppress_msg 1212
foreach lib $::env(SK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SK_NETLIST)
link_design $::env(SK_TOP)
read_sdc $::env(SK_SDC)

# Leave the reset out before placement
# The reset net is unbuffered until the layout flow builds its tree, so its
# fan-out to every control flop gives a meaningless slew here. The layout
# flow times it from the same constraints.
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

set reports $::env(SK_REPORTS)

# Report the worst setup paths
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} \
  -digits 1 > $reports/setup.rpt
report_checks -path_delay min -group_path_count 1 -digits 1 > $reports/hold.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $reports/drv.rpt

# Count the cells on the worst path
set path_ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if { [llength $path_ends] == 0 } {
  puts stderr "sta: no constrained path in $::env(SK_TOP)"
  exit 1
}
set worst [lindex $path_ends 0]
set path [$worst path]
set start_pin [[$path start_path] pin]
set end_pin [$worst pin]
set instances {}
foreach pin [$path pins] {
  if { ![$pin is_top_level_port] } {
    set name [get_full_name [$pin instance]]
    if { [lsearch -exact $instances $name] < 0 } {
      lappend instances $name
    }
  }
}

# Leave out the launching and the capturing element
set levels [llength $instances]
foreach pin [list $start_pin $end_pin] {
  if { ![$pin is_top_level_port] } {
    incr levels -1
  }
}

# Write the figures for the summary
set out [open $reports/timing.txt w]
puts $out "slack [format %.1f [worst_slack -max]]"
puts $out "tns [format %.1f [total_negative_slack -max]]"
puts $out "hold_slack [format %.1f [worst_slack -min]]"
puts $out "start [get_full_name $start_pin]"
puts $out "end [get_full_name $end_pin]"
puts $out "levels $levels"
close $out
