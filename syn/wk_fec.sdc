# Timing constraints of the block and of its units run alone, in picoseconds

set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -50
set port_load 2.0

create_clock -name clk -period $clock_period [get_ports clk]

# The port delays are given against a virtual clock that stands for the
# registers of the logic around the block. Layout gives it the latency of
# our own clock tree, as a parent with balanced trees would see, so that a
# 50 ps hold at an input is not charged the whole insertion delay.
create_clock -name clk_ports -period $clock_period

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_delay_max -clock clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock clk_ports $data_inputs
set_output_delay -max $output_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock clk_ports [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# Until placement buffers it, the reset net is one unbuffered wire to every
# register, so before placement we time data pins only and leave the reset
# out. Placement and every later step time it with its port delays.
if {[info exists ::pre_placement] && $::pre_placement} {
  set_false_path -from [get_ports rst_n]
}
