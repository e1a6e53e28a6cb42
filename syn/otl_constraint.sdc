current_design bdo_otl_top

# ASAP7 timing is in picoseconds. The flow takes the synthesis delay target
# from the line that sets clk_period, so the name must stay.
set clk_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 20

create_clock -name core_clock -period $clk_period [get_ports clk]

# PORT DELAYS
# The registers of the neighbouring blocks hang on the same clock root as ours,
# with about the same insertion delay. Port delays therefore count from the
# clock as it reaches our registers (the reset synchronizer's last stage), not
# from the clk port. Before clock-tree synthesis the two are the same.
set register_clock [get_pins {u_reset_sync.stages?1?*/CLK}]
if {[llength $register_clock] != 1} {
  error "no single clock pin on the last reset synchronizer stage"
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock -reference_pin $register_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock -reference_pin $register_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock -reference_pin $register_clock \
  [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock -reference_pin $register_clock \
  [all_outputs]

# ASYNCHRONOUS RESET
# rst_n is released through the two-stage reset synchronizer, so timing starts
# at the synchronizer. Its recovery and removal checks are timed after
# clock-tree synthesis.
set_false_path -from [get_ports rst_n]
