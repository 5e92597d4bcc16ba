# One PE alone at 480 MHz. In the ring every PE input comes straight from a
# register of the upstream PE or the array, and every output goes straight into
# a register, so the ports get a clock-to-output and a setup budget only.
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set reset_port [get_ports rst_n]
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set data_ports [delete_from_list $in_ports $reset_port]
set_input_delay -max 60 -clock core_clock $data_ports
set_input_delay -min 20 -clock core_clock $data_ports
set_output_delay -max 40 -clock core_clock [all_outputs]
set_output_delay -min -10 -clock core_clock [all_outputs]

# Reset budget
# rst_n is not a ring input. It reaches the PE through the reset tree of the
# top level, so it gets the top level's budget at the leaves of that tree
# (125 ps at the port plus 500 ps of tree, 20 ps at least) on an ideal net.
set_input_delay -max 625 -clock core_clock $reset_port
set_input_delay -min 20 -clock core_clock $reset_port
set_input_transition 50 $reset_port

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_ports
