# One PE laid out as a block at 480 MHz. Every input comes from a register of
# the upstream PE or of the array and every output goes into one, across a
# ring link wire. Each side of a port budgets that wire in full (150 ps), so
# two neighbouring PEs may be placed apart without a new timing run.
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set clk_to_q_max 50
set clk_to_q_min 20
set wire_max 150
set setup_far 40
set hold_far 10

set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_to_q_max + $wire_max}] -clock core_clock $in_ports
set_input_delay -min $clk_to_q_min -clock core_clock $in_ports
set_output_delay -max [expr {$wire_max + $setup_far}] -clock core_clock [all_outputs]
set_output_delay -min [expr {-$hold_far}] -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
