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

# The registers at the far end of a port are clocked by a tree like this
# block's own, so the port delays count from the clock edge as it reaches a
# flop of this block, not from the ideal edge at the clk pin. Before clock
# tree synthesis the two are the same; after it, the reference pin carries the
# insertion delay of the corner being timed, so neither hold repair nor setup
# sees the whole tree as extra margin or as extra delay on the ports.
set ref_pairs {}
foreach pin [all_registers -clock_pins] {
  lappend ref_pairs [list [get_full_name $pin] $pin]
}
set ref_pin [lindex [lsort -index 0 $ref_pairs] 0 1]

set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_to_q_max + $wire_max}] -clock core_clock \
  -reference_pin $ref_pin $in_ports
set_input_delay -min $clk_to_q_min -clock core_clock \
  -reference_pin $ref_pin $in_ports
set_output_delay -max [expr {$wire_max + $setup_far}] -clock core_clock \
  -reference_pin $ref_pin [all_outputs]
set_output_delay -min [expr {-$hold_far}] -clock core_clock \
  -reference_pin $ref_pin [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
