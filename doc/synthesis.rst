Synthesis and timing
====================

The block is synthesized with the stock OpenROAD flow scripts for ASAP7 and
timed with OpenSTA on the synthesized netlist, before placement, at the slow
corner (RVT, SS libraries) against the 480 MHz clock (2,083 ps with 50 ps of
uncertainty). Yosys reads the RTL through the slang frontend, the flow keeps
the unit hierarchy, and ABC maps each kept module on its own. The fourteen
``fakeram7_2048x39`` macros come from the platform as black boxes with their
Liberty timing. After timing, a netlist check makes sure that the duplicated
logic and the alarm outputs that fault detection relies on are still in the
netlist.

Running it
----------

========================  ==========================================================
Target                    What it does
========================  ==========================================================
``make synth-pe``         Synthesizes one ``lkb_mmpe`` with ``syn/constraint_pe.sdc``
                          and times it. About 4 to 6 minutes of synthesis, nearly
                          all of it ABC on the partial-product tree.
``make synth-fadd``       Synthesizes ``lkb_fadd`` alone with ``syn/constraint.sdc``
                          and times it. About 2 minutes.
``make synth-reduced``    Synthesizes ``lkb_top`` of the reduced build (4 PEs,
                          MAX_WORDS 16) with ``syn/constraint.sdc`` and times it.
                          About 9 to 16 minutes. It has every unit, so it is the
                          quick way to run the netlist check on the whole
                          hierarchy.
``make synth``            Synthesizes ``lkb_top`` at full size (32 PEs, MAX_WORDS
                          128) with ``syn/constraint.sdc`` and times it. About
                          17 to 22 minutes of synthesis and 10 of timing.
========================  ==========================================================

The targets need ``FLOW_HOME``. They write into ``build/syn/<design>/`` (the
reduced build into ``build/syn-reduced/lkb_top/``) and clear that folder first,
because the flow does not notice a changed keep list. After synthesis
``syn/sta.tcl`` writes ``timing.txt`` (worst and total negative slack,
endpoint counts, macro slacks, and the endpoints behind ``rst_n`` with the
worst of them and the worst into an output), ``timing.txt.failing`` (every
failing endpoint), ``timing.txt.groups`` (the worst path into every register
group, with the bit index and the PE index folded, so ``out_acc_reg`` of all
PEs is one line) and ``timing.txt.paths`` (full reports of the 40 worst
groups, of the worst group of every unit, of the macro paths, of the two
reset paths and of the retirement modes). ``scripts/syn_report.py`` then
prints the cells of every module and, for every unit, its cells, worst slack,
failing endpoints and worst path, and then the reset figures. Last,
``scripts/syn_check.py`` runs the netlist check. A target fails if a report
is missing, a line cannot be parsed, no path from ``rst_n`` is timed (for
``lkb_top``, also none into an output), the worst slack is negative or the
netlist check fails. The netlist check runs even when timing has failed.

Flow settings
-------------

The settings that differ from the flow defaults are in ``syn/config.mk``.

By default the slang frontend copies the body of a module for every instance,
so the 32 PEs became 32 modules for ABC to map one after another. At about 8
minutes per PE that would take more than four hours. With
``--disable-instance-caching=false`` identical instances share one body, and
``lkb_mmpe`` is mapped once and instantiated 32 times in the netlist. The
banks, the two ``lkb_fadd_lane`` copies and the residue streams share their
bodies the same way.

``SYNTH_MEMORY_MAX_BITS`` is raised to 8,192 because two arrays are meant to
be flops. The sequencer microcode (128 x 52) is a constant table, and the
ring buffer of the array (75 x 67) is written and read in the same cycle.

Keeping the checks
------------------

Synthesis removes redundancy wherever it can prove it, and much of our fault
detection is redundancy. Three passes do it:

- ``opt_merge`` merges two cells or flops of one module that have the same
  type and the same inputs. Two registers loaded from the same source become
  one, and the compare between them becomes a constant.
- ABC proves equal cones equal inside a module. The PE's second quotient adder
  was merged with the first this way, and ``err_qadd`` was tied low.
- The FSM pass re-encodes a state register as one-hot or binary and keeps only
  the reachable states, so distance-3 codes and the alarm for an illegal code
  disappear.

None of these passes looks across a kept module boundary. A duplicate that
must survive therefore either sits in a module of its own that the flow keeps,
or it is encoded differently from its twin. The kept modules are:

- ``lkb_mmqadd``, the second quotient adder of the PE.
- ``lkb_mmpe_csa_chk``, the parity checker of a carry-save tree. It takes the
  adder outputs as they are, because the parity of the sum outputs equals the
  parity of the inputs and every equivalence tester equals the majority XOR
  the sum bit for bit, so a checker that recomputed them would be folded away.
- ``lkb_mmpe_ctl_dup``, the complemented copy of the PE pass counters.
- ``lkb_seq_twin``, the second copy of the sequencer's step counters, held
  inverted and counted the other way, with its own microcode port.
- ``lkb_seq_win``, one window decoder with its own copy of the exponent rows
  (there are two).
- ``lkb_fadd_guard``, the control guard of the vector unit, and the second
  ``lkb_fadd_lane`` and ``lkb_fadd_ninv``.
- ``lkb_mask_copy``, the copy of the retirement mask at the array and at
  lkb_regs with its complemented twin and their compare. The pair row of the
  netlist check takes ``=`` as its width there, because the width is NUM_PE,
  and passes when both registers have the same number of flops, at least one.
- ``lkb_mmring``, the feed, fix bus and ring buffer of the array. Its head
  flops are loaded with the same values as flops of the schedules and are
  compared with them, so outside their own module they would be merged.

The complemented copies inside one module are the counters ``iter_inv_reg``
and ``res_count_inv_reg`` of ``lkb_mmsched``. A counter copy that counts from
its own value survives even uncomplemented, because no pass proves two
registers equal by induction. Two copies of the same combinational function
inside one module cannot be relied on to survive.

The keep list is the ``keep`` rows of ``syn/redundancy.txt``. The flow's own
``SYNTH_KEEP_MODULES`` needs the exact module name, and with instance caching
slang names a module after the first instance it elaborates, for example
``lkb_mmqadd$lkb_top.u_mmarray.g_pe[0].u_pe.u_qadd_dup`` in ``make synth`` and
``lkb_mmqadd$lkb_mmpe.u_qadd_dup`` in ``make synth-pe``. So ``syn/keep.tcl``
runs at the canonicalize step instead. It marks every module whose name is the
RTL name or starts with the RTL name and a ``$``, which also covers a module
elaborated with several parameter sets, and it prints how many it found. The
units would stay anyway, being far above the flow's keep threshold of 1,000
gate equivalents, but every module whose ports the netlist check reads is
listed, so that it stays whatever its size.

``syn/keep.tcl`` also gives every register the attribute ``fsm_encoding =
"none"``, which ``fsm_detect`` leaves alone, so the FSM pass touches no state
register anywhere. The designers can still mark their own state registers the
same way. Note that this does not protect a code whose columns repeat. If two
bits of a state register have the same value in every state, their next-state
logic is identical and ``opt_merge`` makes them one flop, which lowers the
distance of the code. The netlist check counts the bits for that reason.

Netlist check
-------------

``scripts/syn_check.py`` reads the hierarchical netlist
(``results/asap7/<design>/base/1_2_yosys.v``) with the Liberty pin directions
and checks every row of ``syn/redundancy.txt``:

========  =================================  ==================================================
Row       Fields                             Passes when
========  =================================  ==================================================
keep      module                             the module is in the netlist as its own module
alarm     module, output                     every bit of the output is driven by logic
pair      module, two registers, width       both registers are in the netlist with exactly
                                             ``width`` flops each
pair      module, two instances, ``-``       both instances are in the netlist
pair      module, two registers, ``=``       both registers have the same number of
                                             flops, at least one
inst      module, instance                   the instance is in the netlist
state     module, register, width            the register has exactly ``width`` flops
========  =================================  ==================================================

An output is driven by logic when it can be traced back to an input of its
module through cells, flops (not their clock pins) and kept submodules. An
output whose every path ends at a tie cell, a constant or an undriven net
fails, and so does ``err_qadd`` when ``lkb_mmqadd`` is not kept: its flop is
still there, with its D pin on the tie-low net. Flops are counted by name. A
register that drives an output port directly takes the port's name in the
netlist (``iter_reg`` of ``lkb_mmsched`` becomes ``start_iter``), and the table
uses that name.

The check prints one line per row, PASS or FAIL, and a row that it cannot
parse, or whose module is in the RTL but not in the netlist, fails. In
``make synth-pe`` the rows of the other units are not part of the design and
are counted in one line. For ``lkb_top`` every row must name a module of the
RTL, so a renamed unit fails the check instead of dropping out of it.

The check has limits. It takes the inputs of a module as live, so a constant
that a parent feeds into a kept module is not seen. It shows that both copies
exist, not that their compare reads them, although an alarm row on the output
of the compare covers most of that. It cannot see redundancy inside
the combinational logic of one module, which is why such logic is given a
module of its own.

Gate-level simulation
---------------------

``make gate`` also simulates the netlists of ``make synth-pe`` and ``make
synth-reduced`` (``1_2_yosys.v``) in Icarus Verilog, from X and without
timing, with the platform's cell models (``verification.rst``, Gate-level
check, which gives the runs and the RTL of each). The mapped PE gives the
RTL's outputs on its recorded traffic, and reset leaves its control registers
known. The mapped reduced top level leaves reset with every output and
control register known and runs a MONTMUL and a MODEXP to the results of the
reference model. The full-size netlist is not simulated.

Constraints
-----------

``syn/constraint.sdc`` constrains the top level with the 480 MHz clock and
separate maximum and minimum delays on every port. Inputs arrive at most 30%
and at least 5% into the cycle, and outputs must be stable 30% of the cycle
before the edge and held 5% after it.

``rst_n`` has a budget of its own. It comes from the integrator's reset
synchronizer, a flop on ``clk`` next to the port, and reaches the port between
20 ps and 125 ps after the edge (``doc/interface.rst``, Reset). Inside the
block it reaches 20,862 endpoints in the reduced build, the synchronous reset
of nearly every register among them. The tree that will drive them is built at
placement, and the top level is not placed, so we time the net as ideal and
give it its arrival at the leaves of that tree. The maximum is 125 ps plus
500 ps for the tree, 625 ps in all, which is the 30% of the cycle that every
other input gets. The minimum is the 20 ps at the port, because a tree only makes
the reset later. The 500 ps is our allowance for a tree across the whole die
at the slow corner, where the clock tree of one PE alone takes 251 to 320 ps
(Layout of one PE, below). Nothing checks it until the top level is laid out.

OpenSTA accepts ``set_ideal_network`` but ignores it, so the SDC gives
``rst_n`` a 50 ps input transition instead of a driving cell, and
``syn/sta.tcl`` gives the buffers and inverters that synthesis put on the net
(1,286 in the reduced build) zero delay and the same slew. Timing then starts
at the first gate that does logic, and every path from ``rst_n`` is timed as a
real path: into the reset of every register, through the AND gates into the
READY and VALID outputs of both ports and ``irq`` against the output budget,
and through the window's grants and the job queue's ``job_valid`` into
lkb_opmem and lkb_seq. There is no timing exception.

``syn/constraint_pe.sdc`` constrains one PE as it sits in the ring. Every PE
data input comes from a register of the upstream PE or of the array, so it
gets 60 ps of clock-to-output delay (20 ps minimum), and every output goes to
a register, so it gets a 40 ps setup budget. ``rst_n`` reaches a PE through
the top-level reset tree, so it gets the top level's 625 ps and 20 ps on the
same ideal net. The bypass around a retired PE is timed only in the designs
that contain the array.

``syn/sta.tcl`` also reports the worst path of two retirement modes, with
the ``retired`` pins of the PEs held constant by case analysis: no PE retired,
and PEs 8 to 11 retired. They are a report and not part of the sign-off. They
were needed while a retired PE passed words straight through, because the
plain run then timed chains through more PEs than lkb_fmgr can retire. With
the registered bypass no path crosses a PE, and the plain run is the
sign-off. Only the worst path of each mode is searched, so they cost little.

Results
-------

Every run below is of the current RTL, with ``rst_n`` timed as above. Timing
before placement has no wire delay, an ideal clock and an ideal reset tree,
and hold is not checked. The machine was shared with other long runs, so the
run times are longer than on an idle machine.

One PE (``make synth-pe``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =======  ======================================================
Part                   Cells    Contents
=====================  =======  ======================================================
lkb_mmpe, own logic    17,605   Registers, resolve adder, pass control, accumulate
                                stage, residue checks, register parities
u_prod_tree            40,699   Both 32x32 partial-product arrays and their 64-row
                                3:2 tree (12,675), and its checker (28,024)
u_acc.u_acc_tree        1,581   Six-input accumulate tree (529) and its checker
u_acc.u_hi_tree         1,102   Five-input tree of the carried high part (376) and
                                its checker
u_qadd_dup                591   Second quotient adder
u_ctl_dup                 324   Complemented copy of the pass counters and word
                                counts, and the valid flag predictions
Total                  61,902
=====================  =======  ======================================================

===================  ==============================  =========  ============================
Stage                Worst endpoint                  Slack ps   Start of the worst path
===================  ==============================  =========  ============================
Product              ``prod_par_reg``                  +263.4   ``fix_on`` of the control
Checks               ``group_err_reg`` of the          +334.9   ``fix_on`` of the control
                     product tree
Checks               ``err_qadd``                      +466.3   ``fix_resolve_qf1``
Residue              ``u_res.delta_reg``               +524.0   ``u_res.mul_a_reg``
Accumulate           ``hi_par_reg``                    +548.0   ``fix_acc_t``
Resolve              ``a_par_reg``                     +561.7   ``fix_resolve_qf0``
Reset                ``u_acc.delay_reg``              +1111.0   ``rst_n``
===================  ==============================  =========  ============================

All 1,991 endpoints meet 2,083 ps, the worst by 263.4 ps, on the path from
``fix_on`` through the operand select and the product tree into the parity
register of the product stage. ``rst_n`` reaches 1,324 of the endpoints
through 28 buffers and inverters, which are timed as ideal, and its worst
path has 1,111.0 ps to spare. All 21 rows of the netlist check that apply to
the PE pass. The run is of the current RTL and took 8 minutes 31 seconds of
wall time on a loaded machine (5 minutes of CPU time, 0.45 GB). The PE's
slack moves by about 200 ps between runs of nearly the same RTL, because
Yosys's generated names change and the PE then maps differently, so the
order of the stages above can change from run to run.

The keep list matters here. The same PE synthesized with an empty keep list
(``make synth-pe SYN_KEEP=``) loses ``lkb_mmqadd`` and ``lkb_mmpe_ctl_dup``
into the PE, and ``err_qadd`` is tied low again, so four rows of the netlist
check fail.

lkb_fadd alone (``make synth-fadd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

lkb_fadd is synthesized alone with ``syn/constraint.sdc``. It has 25,592
cells: 12,337 in each copy of ``lkb_fadd_core`` and 918 in lkb_fadd itself
(the copy compare, the phase vote and the held write). All 3,356 endpoints
meet timing, the worst by 280.4 ps, from the ``res_first`` input into the
output parity register of both copies, and all 18 rows of the netlist check
that apply to lkb_fadd pass. ``rst_n`` reaches 3,090 endpoints through
209 buffers and inverters, and its worst path (into an alarm flag of the
checking copy's output stage) has +1,035.3 ps. The run took 1 minute 28
seconds (78 s of CPU time).

Reduced top level (``make synth-reduced``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ===========  ========  ===========  =====================================
Unit                   Cells        Slack ps  Failing      Worst path
                                              endpoints
=====================  ===========  ========  ===========  =====================================
lkb_mmpe (4)               249,096    +199.1            0  ``mask_reg`` of the array into
                                                           ``prod_par_reg`` of PE 2
lkb_mmarray, own            30,620    +757.4            0  ``again_sel_reg`` of lkb_seq into
                                                           a schedule's ``period_reg``
lkb_resid                   59,747    +423.5            0  ``opc_reg`` of lkb_fadd to the
                                                           vector residue prediction
lkb_fadd (two copies)       25,445    +388.3            0  ``state_reg`` to the output parity
                                                           of the checking copy
lkb_seq                     16,879    +129.8            0  held loop count to ``ck0_par_reg``
lkb_opmem                   14,801    +551.3            0  a schedule's latency count to a
                                                           bank's code register
lkb_regs                    13,462    +401.5            0  a schedule's latency count to the
                                                           read count of the AXI4 window
lkb_fmgr                    13,483    +574.0            0  ``rst_n`` to ``oldest_reg``
lkb_mask_copy (2)               46   +1350.7            0  ``rst_n`` to the twin register
Top-level ports                 53    +671.5            0  ``rst_n`` to ``s_axi_arready``
Total                      423,632    +129.8            0
=====================  ===========  ========  ===========  =====================================

All 27,441 endpoints meet timing, and all 88 rows of the netlist check pass.
The worst path runs inside lkb_seq, from the SECDED-held loop count through
its decoder, the window decoder and the next step state into the parity of
checkpoint 0. ``rst_n`` reaches 20,862 endpoints through 1,286 buffers and
inverters. Its worst path has +182.9 ps: from the reset gate of the job
queue's ``job_valid`` in lkb_regs through the start decision of lkb_seq into
the SECDED encoder of the held job word (``u_hold_job``). Its worst path into
an output, through the AND gate into ``s_axi_arready``, has +671.5 ps. Both
retirement modes give the plain run's worst slack. The SRAM macros have
room: 1,044.9 ps on the worst path out of a macro and 1,825.5 ps on the
worst path into one. The run took 20 minutes of wall time (19 minutes of CPU
time, 1.5 GB).

Full design (``make synth``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ===========  ========  ===========  =====================================
Unit                   Cells        Slack ps  Failing      Worst path
                                              endpoints
=====================  ===========  ========  ===========  =====================================
lkb_mmpe (32)            1,970,848    +129.1            0  fix-bus word of the ring into
                                                           ``prod_par_reg`` of PE 0
lkb_mmarray, own            87,998    +248.2            0  word count of schedule 0 into the
                                                           second alarm record
lkb_resid                   60,071    +409.2            0  ``opc_reg`` of lkb_fadd to the
                                                           vector residue prediction
lkb_fadd (two copies)       25,525    +364.3            0  ``state_reg`` to the output parity
                                                           of the checking copy
lkb_seq                     16,685    +187.6            0  ``rst_n`` through ``job_valid`` to
                                                           the held job word
lkb_opmem                   14,521    +441.0            0  the array's mask copy to a bank's
                                                           row register
lkb_regs                    13,499    +354.4            0  the array's mask copy to the read
                                                           count of the AXI4 window
lkb_fmgr                    13,111    +472.2            0  ``rst_n`` to ``orig_pe_reg``
lkb_mask_copy (2)              350   +1340.8            0  ``rst_n`` to the compare flag
Top-level ports                 53    +671.5            0  ``rst_n`` to ``s_axi_arready``
Total                    2,202,661    +129.1            0
=====================  ===========  ========  ===========  =====================================

All 86,747 endpoints meet 480 MHz at the slow corner before placement, and
all 88 rows of the netlist check pass. The run is of the current RTL. It took
33 minutes 43 seconds of wall time on a loaded machine (33 minutes of CPU
time, 17 of them in Yosys), and OpenSTA peaked at 7.2 GB.

The worst path starts at a fix-bus word of the ring, which drives 225 pins
across the 32 PEs with no buffer before placement (516 ps of slew, 333 ps
from the clock to its output), and runs through PE 0's operand select and
product tree into the parity register of the product stage. ``rst_n``
reaches 66,056 endpoints through 2,080 buffers and inverters. Its worst path
has +187.6 ps, the same path as in the reduced build (the reset gate of
``job_valid`` in lkb_regs, the start decision of lkb_seq and the SECDED
encoder of the held job word), and its worst path into an output has
+671.5 ps. The worst path outside the PEs that does not start at ``rst_n``
is lkb_seq's, from the held loop count to ``desc_bad_reg`` (+198.9 ps), and
the worst in the array's own logic runs from a schedule's word count into
the second alarm record (+248.2 ps). Both retirement modes give the plain
run's worst slack. The SRAM macros have room: 1,077.6 ps on the worst path
out of a macro and 1,825.5 ps on the worst path into one.

Layout of one PE (``make pnr``)
-------------------------------

The full design is about 2.2 million cells, far more than one layout can
route on a machine with 24 GB of memory (about 60,000 cells already take
18 GB on ASAP7). The PE is the block that is repeated 32 times and holds the
worst paths, so it is laid out alone as a block, and the top level is not
laid out. The paths outside the PE are timed only before placement
(``make synth``).

``make pnr`` runs the stock flow on ``lkb_mmpe`` with ``syn/pnr_pe.mk``, which
takes the synthesis settings of ``syn/config.mk`` and adds the floorplan
(40% core utilization, placement density 0.58) and a repair margin of 20 ps
for setup and 15 ps for hold, and with ``syn/constraint_pnr_pe.sdc``. Setup is
timed at the slow corner (WC) and hold at the fast corner (BC), and the
report gives both checks at both corners. The SDC puts the ring link wire
between two PEs into the port budgets on both sides: an input arrives 50 ps
of clock-to-output plus 150 ps of wire after the edge at most and 20 ps at
least, and an output must reach the pins 150 ps of wire plus 40 ps of setup
before the edge, and be held 10 ps after it. ``rst_n`` is timed there like
every other input, at most 200 ps and at least 20 ps after the edge, with a
BUFx2 driving the port. The flow buffers the net inside the PE like any
other, and those buffers are timed as real cells. This differs from the top
level's reset budget (Constraints, above), which lets ``rst_n`` reach the
leaves up to 625 ps after the edge, so the layout checks the PE's reset paths
against an earlier arrival than the top level allows (``verification.rst``,
Known issues). The edge these delays count from is the clock
at a flop of the block (``-reference_pin`` on the clock pin of the first
register by name), not the ideal edge at the ``clk`` port. In the ring the
neighbouring PE launches and captures through a clock tree like this one, so
after clock tree synthesis the port budgets move with the insertion delay of
the corner being timed, and before it the two edges are the same.
After the flow, ``syn/pnr_corners.tcl`` times the routed block with the
extracted parasitics and writes worst and total negative slack, failing
endpoints and power per corner, cell area against the core and the count of
unrouted nets, and ``scripts/pnr_report.py`` prints them with the router's
last violation count and fails if a figure is missing or cannot be parsed, if
a slack is negative, or if a net is unrouted or a violation is left. The run
takes hours, so it runs outside CI, and ``PNR_CORES`` sets its threads.

Two runs have been made, and neither has a routed result. Both were stopped
in detailed routing, which needs about 17 GB with six threads and would have
run on for hours more. So there is no corner report from the routed block
and no DRC count. The figures below come from the flow's own reports after
each stage, with parasitics estimated from placement and global routing.

The first run laid out the PE as it was before its local checks, with the
port delays counted from the ideal clock. After global routing setup missed
by 193.3 ps (total -454.2 ps). Hold repair at the fast corner had padded the
inputs with up to 500 ps of buffers, because every flop of the block sees the
clock about 250 ps after the ideal edge, and the inputs that feed the product
stage directly (``s_op_nt`` through the operand select and the product tree
into ``prod_par_reg``) then missed setup. Detailed routing left 11,144
violations after its first iteration (iteration 0) and was stopped in the
second.

The second run, on the PE with its local checks but before the reset of
``n_acc_reg``, with the port delays counted from a flop's clock pin and the
looser floorplan, took 2 hours 30 minutes up to the end of the first
detailed routing iteration on a machine whose load stood at 20 to 30 on
eight cores, and was stopped there to leave memory for the CI check.

=======================  ==========================================  ==========================================
Stage                    First run (PE before its local checks)      Second run
=======================  ==========================================  ==========================================
Placement                71,626 instances, 8,142.6 um2, 47.6% of     8,213 um2, 42% of the core
                         the core
Clock tree               78,181 instances, worst setup slack         worst setup slack +27.6 ps at WC, no
                         +25.9 ps at WC, no failing endpoint,        failing endpoint, latency 258 to 320 ps
                         latency 251 to 300 ps                       at WC, 2,083 hold buffers (worst hold
                                                                     -50.9 ps with the 15 ps margin)
Global route             worst setup slack -193.3 ps, total          8,446 um2 (44%), no overflow on any
                         -454.2 ps                                   layer, worst setup slack -8.1 ps at WC
                                                                     on one endpoint (total -8.1 ps), worst
                                                                     hold slack +14.6 ps at BC, minimum
                                                                     period 2,091 ps (478.2 MHz), 97 mW at WC
Detailed route           11,144 violations after iteration 0,        74,713 instances, 9,541 violations after
                         stopped in iteration 1                      iteration 0 (34 minutes, 16.5 GB),
                                                                     stopped at the start of iteration 1
=======================  ==========================================  ==========================================

The one failing path of the second run is again an input: ``s_op_nt[30]``
arrives 200 ps after the reference flop's clock, goes through two hold
buffers (54 ps) and the operand select into the product tree and ends at
``prod_par_reg[1]``, 8.1 ps late at WC. The hold buffers are there because
the input registers (``op1_b_reg``, ``op1_nt_reg``) sit up to about 50 ps
later in the clock tree than the reference flop, while the input's minimum
delay is only the 20 ps of clock-to-output. The same input net also feeds
the product tree directly, so the hold buffers placed for the input register
sit on the product path as well.
Buffering only the register's branch, or timing the product stage from the
input register at the cost of a cycle, would remove them. Detailed routing
usually moves such a figure by a few picoseconds either way, so the PE ends
close to 480 MHz (478 MHz by this estimate), but that is not a routed
result.

Known issues
------------

#. **Margin outside the PE.** ``make synth`` meets 480 MHz with 129.1 ps to
   spare before placement, on the fix-bus path into PE 0. Outside the PEs,
   lkb_seq has 187.6 ps on its reset path and 198.9 ps on its worst data
   path, and the array's second alarm record has 248.2 ps. The PE layout
   shows what wires, the clock tree and hold repair cost: the PE had
   +259.1 ps at its floorplan and -8.1 ps after global routing, about 267 ps
   between the two (on different paths). Those two groups have less margin
   than that, so the aim of giving every path outside the PE at least what
   the layout costs is not met, and the top level is not laid out to show
   what its own wires cost.
#. The PE is about 61,900 cells, so the 32 PEs of the full design are about
   2 million cells. The checker of the product tree (28,024 cells) is now
   larger than the tree it checks.
#. ``make pnr`` has not produced a routed PE (Layout of one PE, above).
   After two runs, the best figure is from the second, after global routing:
   setup at WC misses 480 MHz by 8.1 ps on one input path into the product
   stage (478 MHz), hold at BC has +14.6 ps, and detailed routing was stopped
   after its first iteration with 9,541 violations. Setup and hold after
   routing are not checked, and the top level is not laid out.
