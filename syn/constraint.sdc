# Chimbote-DAQ timing constraints (picoseconds)

set clk_period 2222
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Neighbour clock
# In the block, every register that drives or captures a unit port sits on the same clock tree as
# the unit, so we time the ports against a virtual clock that arrives as late as that tree. Its
# source latency stays when the flow propagates the clocks after CTS, while the ideal latency of
# core_clock gives way to the real tree. Without it every input that goes straight to a flop missed
# hold by the whole insertion delay and took a hold buffer chain.
# After CTS the ingress, our smallest tree (1,986 flops, four buffer levels), saw 125 to 161 ps at BC
# and 207 to 261 ps at WC with the wire estimate. We take 120 ps, below its BC minimum, because one
# value serves both corners. Extraction after routing puts trees earlier, down to 64 ps in decay, so
# a neighbour can launch an input up to 56 ps before this clock, and input hold must keep that much
# slack at BC.
set tree_latency_min 120
create_clock -name port_clock -period $clk_period
set_clock_latency -source $tree_latency_min [get_clocks port_clock]
set_clock_latency $tree_latency_min [get_clocks core_clock]

# Port budgets
# The neighbouring logic launches and captures on registers, so we give it 30% of the period for
# setup. The minimum input delay is its clock-to-output time, and the negative minimum output
# delay is the hold time of its capturing flop.
set io_delay_max [expr {round($clk_period * 0.3)}]
set input_delay_min 50
set output_delay_min -50

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay_max -clock port_clock $non_clock_inputs
set_input_delay -min $input_delay_min -clock port_clock $non_clock_inputs
set_output_delay -max $io_delay_max -clock port_clock [all_outputs]
set_output_delay -min $output_delay_min -clock port_clock [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 4 [all_outputs]
