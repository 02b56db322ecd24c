# Kinglet-DAQ timing constraints, picoseconds

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set input_delay_max [expr {0.4 * $clk_period}]
set input_delay_min 20
set output_delay_max [expr {0.4 * $clk_period}]
set output_delay_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs

# A negative minimum output delay stands for the hold time of the flop that
# receives the output.
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The chip rst_n is asynchronous to clk and reaches only kgl_reset_sync, whose
# flops retime its release, so we do not time it from the port. A unit's
# rst_n comes from that synchronizer and stays timed.
if {[current_design] eq "kgl_top"} {
  set_false_path -from [get_ports rst_n]
}
