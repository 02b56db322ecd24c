# Kinglet-DAQ timing constraints, picoseconds

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set input_delay_max [expr {0.4 * $clk_period}]
set input_delay_min 20
set output_delay_max [expr {0.4 * $clk_period}]
set output_delay_min -20

# Port delays count from the clock pin of one of our own flops, because the
# neighbour's flops hang on the same clock tree and see about the same
# insertion delay. Counted from the ideal edge, every port to register path
# would need hold buffers worth the whole insertion delay once the tree is
# built. While the clock is ideal the reference changes nothing. We skip the
# RAM macros, whose clock pins can sit at another latency. We take the flop
# with the lowest name, without escapes, so that the flow and the sign-off
# run on the flat routed netlist pick the same one.
set reference ""
set reference_name ""
foreach pin [all_registers -clock_pins] {
  if {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  set name [string map {\\ ""} [get_full_name $pin]]
  if {$reference eq "" || [string compare $name $reference_name] < 0} {
    set reference $pin
    set reference_name $name
  }
}
if {$reference eq ""} {
  error "constraint.sdc: no flop to count port delays from"
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -max $input_delay_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_delay_min $data_inputs

# A negative minimum output delay stands for the hold time of the flop that
# receives the output.
set_output_delay -clock clk -reference_pin $reference -max $output_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_delay_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The chip rst_n is asynchronous to clk and reaches only kgl_reset_sync, whose
# flops retime its release, so we do not time it from the port. A unit's
# rst_n comes from that synchronizer and stays timed.
if {[current_design] eq "kgl_top"} {
  set_false_path -from [get_ports rst_n]
}
