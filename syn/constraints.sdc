set clk_period 2222
set clk_port [get_ports i_clk]

create_clock -name core_clock -period $clk_period $clk_port

# Ports are timed against the neighbouring units' registers, which sit behind clock trees of
# their own. Their clock is the virtual io_clock, ideal until layout builds this unit's tree and
# syn/io_latency.tcl gives it the neighbours' insertion delay.
create_clock -name io_clock -period $clk_period
set clk_uncertainty 50
set_clock_uncertainty $clk_uncertainty [get_clocks {core_clock io_clock}]

# The minimum delays add up to the uncertainty, so that the hold slacks of two joined units add.
# An output must hold until the io_clock edge, and an input is taken to change no earlier than
# that edge.
set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {0.30 * $clk_period}] -clock io_clock $data_inputs
set_input_delay -min 0 -clock io_clock $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock io_clock [all_outputs]
set_output_delay -min $clk_uncertainty -clock io_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
# hold is checked with no load on the outputs, the fastest case for the neighbour's input
set_load -max 2.0 [all_outputs]
set_load -min 0 [all_outputs]

# Until placement the reset is one unbuffered net on every flop, so its delay means nothing.
# Reset paths are left out here, and the floorplan hook removes this exception before placement.
set_false_path -from [get_ports i_rst_n]
