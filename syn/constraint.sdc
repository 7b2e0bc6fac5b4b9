set clk_period 1667
set in_max 333
set in_min 50
set out_max 333
set out_min 0

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clock -max $in_max $data_inputs
set_input_delay -clock core_clock -min $in_min $data_inputs
set_output_delay -clock core_clock -max $out_max [all_outputs]
set_output_delay -clock core_clock -min $out_min [all_outputs]

# A boundary model keeps the input slew of its own run, so drive the inputs
# as a parent's flop would.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
