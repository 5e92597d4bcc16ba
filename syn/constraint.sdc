# 480 MHz core clock, ASAP7 units are picoseconds
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets: inputs arrive 30% into the cycle at most and 5% at least,
# outputs must be stable 30% before the edge and held 5% after it
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $in_ports
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $in_ports
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {-$clk_period * 0.05}] -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
