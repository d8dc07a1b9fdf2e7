# Chimbote-DAQ timing constraints (picoseconds)

set clk_period 2222
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Port budgets
# The neighbouring logic launches and captures on registers, so we give it 30% of the period for
# setup. The minimum input delay is its clock-to-output time, and the negative minimum output
# delay is the hold time of its capturing flop.
set io_delay_max [expr {round($clk_period * 0.3)}]
set input_delay_min 50
set output_delay_min -50

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay_max -clock core_clock $non_clock_inputs
set_input_delay -min $input_delay_min -clock core_clock $non_clock_inputs
set_output_delay -max $io_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 4 [all_outputs]
