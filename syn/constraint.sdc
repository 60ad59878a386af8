# Samarkand-PAE timing constraints

set sdc_version 2.0

# Define the core clock
# A combinational cell such as sk_fp8_to_bf16 has no clock port. It gets a
# virtual clock, so that its path is timed between the neighbours' registers.
set clk_period 2777
set clk_port [get_ports -quiet clk]
if { [llength $clk_port] > 0 } {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}

# Budget the ports
# Every interface output is registered at the sender, so an input arrives
# after a clock-to-Q and a wire. A fifth of the period is kept for that on
# each side of a port, which leaves the receiving logic 2221.6 ps.
set io_max_delay [expr {0.2 * $clk_period}]

# An input changes no earlier than the sending flop's fast-corner clock-to-Q,
# about 45 ps for the flops in these netlists, so 20 ps is a safe minimum. An
# output must be held through a receiving flop's hold window, at most 20 ps.
set input_min_delay 20
set output_min_delay -20

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $input_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# Drive inputs from a BUFx2 and load outputs with four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Group the paths for the reports
if { [llength [all_registers]] > 0 } {
  group_path -name in2reg -from $data_inputs -to [all_registers]
  group_path -name reg2out -from [all_registers] -to [all_outputs]
  group_path -name reg2reg -from [all_registers] -to [all_registers]
}
group_path -name in2out -from $data_inputs -to [all_outputs]
