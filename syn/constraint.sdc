set clk_period 1667
set in_max 333
set out_max 333

# One hold budget serves both ends of a leaf boundary. An output must not
# change before min_delay after the clock, which is what the receiving leaf
# assumes of its inputs, because no run checks hold between leaves.
set min_delay 50

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]

# Port delays are taken from the clock pin of one of the unit's own flops, not
# from the ideal edge. In the parent the flop at the other end of a port sits
# at the same insertion delay as the unit's flops, and measured from the ideal
# edge the propagated clock after CTS (about 425 ps WC, 290 ps BC) would turn
# into hold violations on every input.
set reference {}
set flops [get_cells -quiet -filter "ref_name !~ fake*" [all_registers -edge_triggered]]
if { [llength $flops] > 0 } {
  set reference [list -reference_pin \
    [get_pins -of_objects [lindex $flops 0] -filter "direction == input && is_clock"]]
}

set_input_delay -clock core_clock {*}$reference -max $in_max $data_inputs
set_input_delay -clock core_clock {*}$reference -min -add_delay $min_delay $data_inputs
set_output_delay -clock core_clock {*}$reference -max $out_max [all_outputs]
set_output_delay -clock core_clock {*}$reference -min -add_delay -$min_delay [all_outputs]

# A boundary model keeps the input slew of its own run, so drive the inputs
# as a parent's flop would.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
