# 480 MHz core clock, ASAP7 units are picoseconds
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set reset_port [get_ports rst_n]
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set data_ports [delete_from_list $in_ports $reset_port]

# Port budgets: inputs arrive 30% into the cycle at most and 5% at least,
# outputs must be stable 30% before the edge and held 5% after it
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $data_ports
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $data_ports
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {-$clk_period * 0.05}] -clock core_clock [all_outputs]

# Reset budget
# rst_n comes from the integrator's synchronizer flop at the port, at most
# 125 ps and at least 20 ps after the edge. The reset tree is built only at
# placement and this netlist is never placed, so the port stands for the
# leaves of the tree: the maximum adds 500 ps for the tree, the minimum
# credits none, and the net is ideal (syn/sta.tcl carries that through the
# buffers that synthesis put on it).
set reset_port_max 125
set reset_port_min 20
set reset_tree_max 500
set reset_slew 50
set_input_delay -max [expr {$reset_port_max + $reset_tree_max}] -clock core_clock $reset_port
set_input_delay -min $reset_port_min -clock core_clock $reset_port
set_input_transition $reset_slew $reset_port

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_ports
