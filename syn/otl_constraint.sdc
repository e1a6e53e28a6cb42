# The same constraints serve bdo_otl_top and each unit laid out as the flow's
# top, so the design is taken from the netlist rather than named here.
set design [current_design]

# ASAP7 timing is in picoseconds. The flow takes the synthesis delay target
# from the line that sets clk_period, so the name must stay.
set clk_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 20
set reset_delay_max 1000
set reset_delay_min 50

create_clock -name core_clock -period $clk_period [get_ports clk]

# REFERENCE REGISTER
# The registers of the neighbouring blocks hang on the same clock root as ours,
# with about the same insertion delay. Port delays therefore count from the
# clock as it reaches our registers, not from the clk port. Before clock-tree
# synthesis the two are the same. Each top names one register on the ungated
# clock, in the top the reset synchronizer's last stage.
set reference_registers {
  bdo_otl_top        {u_reset_sync.stages?1?*}
  bdo_otl_rx_timer   {period_tick?_DFF*}
  bdo_otl_rx_lane    {lof?_DFF*}
  bdo_otl_rx_reorder {map_valid?_DFF*}
  bdo_otl_rx_deskew  {read_valid?_DFF*}
  bdo_otl_tx         {lane_valid_q?_DFF*}
  bdo_otl_regs       {irq?_DFF*}
}
if {![dict exists $reference_registers $design]} {
  error "no reference register for $design"
}
set register_clock [get_pins [dict get $reference_registers $design]/CLK]
if {[llength $register_clock] != 1} {
  error "no single clock pin on the reference register of $design"
}

# PORT DELAYS
set reset_input [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $input_delay_max -clock core_clock -reference_pin $register_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock -reference_pin $register_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock -reference_pin $register_clock \
  [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock -reference_pin $register_clock \
  [all_outputs]

# ASYNCHRONOUS RESET
# Inside the block every unit takes its reset from the top's synchronizer, so a
# unit times its rst_n input with recovery and removal checks after clock-tree
# synthesis. The maximum delay leaves room for the top's share of the reset
# tree, and the minimum is the synchronizer's clock-to-output delay alone.
set_input_delay -max $reset_delay_max -clock core_clock -reference_pin $register_clock $reset_input
set_input_delay -min $reset_delay_min -clock core_clock -reference_pin $register_clock $reset_input

# The block's own rst_n is asynchronous and is released through the two-stage
# reset synchronizer, so timing starts at the synchronizer.
if {$design eq "bdo_otl_top"} {
  set_false_path -from $reset_input
}
