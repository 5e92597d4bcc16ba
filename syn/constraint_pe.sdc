# One PE alone at 480 MHz. In the ring every PE input comes straight from a
# register of the upstream PE or the array, and every output goes straight into
# a register, so the ports get a clock-to-output and a setup budget only.
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 60 -clock core_clock $in_ports
set_input_delay -min 20 -clock core_clock $in_ports
set_output_delay -max 40 -clock core_clock [all_outputs]
set_output_delay -min -10 -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
