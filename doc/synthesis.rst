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
                          and times it. About 4 minutes of synthesis, nearly all of
                          it ABC on the partial-product tree.
``make synth-reduced``    Synthesizes ``lkb_top`` of the reduced build (4 PEs,
                          MAX_WORDS 16) with ``syn/constraint.sdc`` and times it.
                          About 9 minutes. It has every unit, so it is the quick
                          way to run the netlist check on the whole hierarchy.
``make synth``            Synthesizes ``lkb_top`` at full size (32 PEs, MAX_WORDS
                          128) with ``syn/constraint.sdc`` and times it. On the
                          previous RTL it took 22 minutes of synthesis and
                          10 minutes of timing.
========================  ==========================================================

The targets need ``FLOW_HOME``. They write into ``build/syn/<design>/`` (the
reduced build into ``build/syn-reduced/lkb_top/``) and clear that folder first,
because the flow does not notice a changed keep list. After synthesis
``syn/sta.tcl`` writes ``timing.txt`` (worst and total negative slack,
endpoint counts, macro slacks), ``timing.txt.failing`` (every failing
endpoint), ``timing.txt.groups`` (the worst path into every register group,
with the bit index and the PE index folded, so ``out_acc_reg`` of all PEs is
one line) and ``timing.txt.paths`` (full reports of the 40 worst groups, of
the worst group of every unit, of the macro paths and of the retirement
modes). ``scripts/syn_report.py`` then prints the cells of every module and,
for every unit, its cells, worst slack, failing endpoints and worst path.
Last, ``scripts/syn_check.py`` runs the netlist check. A target fails if a
report is missing, a line cannot be parsed, the worst slack is negative or
the netlist check fails. The netlist check runs even when timing has failed.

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
must survive therefore either sits in a module of its own that the flow keeps
(``lkb_mmqadd``, the second ``lkb_fadd_lane``), or it is encoded differently
from its twin (the complemented copies ``pc_b_reg`` and ``nbits_b_reg`` of
``lkb_seq`` and ``lkb_seq_len``). A counter copy that counts from its own
value (``iter_dup_reg`` of ``lkb_mmarray``) survives as well, because no pass
proves two registers equal by induction. Two copies of the same combinational
function inside one module never survive.

The keep list is the ``keep`` rows of ``syn/redundancy.txt``. The flow's own
``SYNTH_KEEP_MODULES`` needs the exact module name, and with instance caching
slang names a module after the first instance it elaborates, for example
``lkb_mmqadd$lkb_top.u_mmarray.g_pe[0].u_pe.u_qadd_dup`` in ``make synth`` and
``lkb_mmqadd$lkb_mmpe.u_qadd_dup`` in ``make synth-pe``. So ``syn/keep.tcl``
runs at the canonicalize step instead. It marks every module whose name is the
RTL name or starts with the RTL name and a ``$``, which also covers a module
elaborated with several parameter sets, and it prints how many it found. The
units themselves are in the list too, although they are far above the flow's
keep threshold of 1,000 gate equivalents, because the netlist check looks at
their ports.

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
state     module, register, width            the register has exactly ``width`` flops
========  =================================  ==================================================

An output is driven by logic when it can be traced back to an input of its
module through cells, flops (not their clock pins) and kept submodules. An
output whose every path ends at a tie cell, a constant or an undriven net
fails, and so does ``err_qadd`` when ``lkb_mmqadd`` is not kept: its flop is
still there, with its D pin on the tie-low net. Flops are counted by name. A
register that drives an output port directly takes the port's name in the
netlist (``nbits_reg`` of ``lkb_seq_len`` becomes ``nbits``), and the table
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
combinational logic of one module, such as the equivalence testers of
``lkb_mmcsa``, which are listed under known issues.

Constraints
-----------

``syn/constraint.sdc`` constrains the top level with the 480 MHz clock and
separate maximum and minimum delays on every port. Inputs arrive at most 30%
and at least 5% into the cycle, and outputs must be stable 30% of the cycle
before the edge and held 5% after it.

``syn/constraint_pe.sdc`` constrains one PE as it sits in the ring. Every PE
input comes from a register of the upstream PE or of the array, so an input
gets 60 ps of clock-to-output delay (20 ps minimum), and every output goes to a
register, so it gets a 40 ps setup budget. The bypass around a retired PE is
timed only in the designs that contain the array.

There is one timing exception. Before placement the reset net has no buffer
tree, so ``syn/sta.tcl`` false-paths ``rst_n`` and times data pins only.

``syn/sta.tcl`` also reports two retirement modes, with the ``retired`` pins
of the PEs held constant: no PE retired, and PEs 8 to 11 retired, the longest
chain that lkb_fmgr can make. They are a report and not part of the sign-off.
With the combinational bypass they showed the chains that can really occur.
With the registered bypass no path crosses a PE, and the plain run is the
sign-off. Only the worst path of each mode is searched, so they cost little.

Results
-------

Timing before placement has no wire delay and an ideal clock, and hold is not
checked.

One PE (``make synth-pe``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

This PE drives its link and operand outputs from its own registers and has
the fix-bus check (``err_fix``).

=====================  =======  ======================================================
Part                   Cells    Contents
=====================  =======  ======================================================
lkb_mmpe, own logic    15,005   Control, resolve adder, residue check, registers
u_prod_tree            39,949   Both 32x32 partial-product arrays, 64-row 3:2 tree
u_acc_tree              1,601   Six-input accumulate tree
u_hi_tree               1,087   Five-input tree of the carried high part
u_qadd_dup                532   Second quotient adder
Total                  58,174
=====================  =======  ======================================================

===================  ======================  =========  ================================
Stage                Worst endpoint          Slack ps   Start of the worst path
===================  ======================  =========  ================================
Checks               ``err_word``              -195.1   ``mode_reg``
Checks               ``err_csa``               +136.1   ``mode_reg``
Checks               ``err_qadd``              +150.7   ``fix_f_reg``
Product              ``prod_par_reg``          +164.4   ``mode_reg``
Accumulate           ``out_acc_reg``           +335.4   ``m_link_carry``
Product              ``prod_sum_reg``          +520.3   ``mode_reg``
Resolve              ``q_data``                +537.2   ``fix_f_reg``
Accumulate           ``m_link_sum``           +1046.8   ``fix_f_reg``
===================  ======================  =========  ================================

Eight of 1,664 endpoints fail, all of them bits of ``err_word``. All 10 rows
of the netlist check that apply to the PE pass. The PE as it was before,
with the bypass multiplexers and no ``err_fix``, gave 58,775 cells and the
same ``err_word`` path at -201.4 ps with the keep list. Synthesized without
the keep list it fails the netlist check on two rows: ``lkb_mmqadd`` is
flattened and ``err_qadd`` is tied low.

Reduced top level (``make synth-reduced``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This run has the PE as it was before, with the bypass multiplexers.

=====================  ===========  ========  ===========  =====================================
Unit                   Cells        Slack ps  Failing      Worst path
                                              endpoints
=====================  ===========  ========  ===========  =====================================
lkb_mmpe (4)               236,316    -706.1          215  ``passes_reg`` of the array into
                                                           ``err_word`` of a PE
lkb_mmarray, own            17,569    +747.1            0  PE ``fix_on_reg`` to ``period_reg``
lkb_resid                   57,301    +525.1            0  ``wr2_row_reg`` to the tag store
lkb_opmem                   13,445    +672.7            0  ``cyc_reg`` of the array to
                                                           ``row_reg`` of HB
lkb_regs                    13,207    +619.2            0  ``cyc_reg`` of the array to the
                                                           AXI4 window
lkb_fmgr                    12,584    +950.1            0  ``state_reg`` of lkb_seq to
                                                           ``event_pe_reg``
lkb_seq                     11,713    +501.2            0  ``state_reg`` to ``ck_par_reg``
lkb_fadd                    11,331    +491.1            0  ``state_reg`` to ``eq_acc_reg``
Top-level ports                  0   +1008.9            0  AXI4 read data to ``s_axi_rresp``
Total                      373,466    -706.1          215
=====================  ===========  ========  ===========  =====================================

Of 21,327 endpoints 215 fail, all of them PE registers, and the total negative
slack is 61,389 ps. The worst path starts at the array's ``passes_reg``,
enters PE 0 through the ring head, crosses the retirement bypass of PEs 0, 1
and 2 (about 140 ps each) and ends in the accumulate and high trees of PE 3
and their alarm into ``err_word``. The SRAM macros have room: 1,126.8 ps on
the worst path out of a macro and 1,825.5 ps on the worst path into one.
Every row of the netlist check that applies to this RTL passes (46 of 47, all
but ``err_fix``), including the state register of lkb_seq with its 7 bits and
all 15 register pairs of lkb_seq and lkb_seq_len.

Full design (``make synth``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` has not been run on the current RTL. On the previous RTL,
which had the combinational retirement bypass and no keep list, it gave
2,063,412 cells and a worst slack of -6,505 ps, with 12,760 of 62,438
endpoints failing, all through the bypass.

Known issues
------------

#. **err_word of the PE** (``err_word_reg`` in ``lkb_mmpe.v``) misses by
   195 ps in ``make synth-pe``. The word index is chosen by the combinational
   ``error`` outputs of the carry-save trees in the same cycle, so the path
   runs through the whole partial-product tree and on through the alarm
   priority logic. Registering the tree errors before they select the word
   takes the trees out of the path.
#. **Retirement bypass.** With the bypass multiplexers, a retired PE passes
   its link and operand inputs straight to its outputs, so in
   ``make synth-reduced`` a path crosses three PEs in one cycle and misses by
   706 ps, with 215 PE endpoints failing. The registered bypass, in which no
   path crosses a PE, removes these paths, and ``make synth-reduced`` and
   ``make synth`` have to be run again with it.
#. **Equivalence testers of lkb_mmcsa.** The tester ``eqt`` of every 3:2 group
   equals the majority XOR the sum bit for bit, so ABC is free to build it
   from the adder cells that it is meant to check, and the carry-parity check
   then cannot see a fault in a majority gate. The netlist check cannot tell
   whether that happened. The testers need a module of their own with a
   ``keep`` row.
#. The PE is about 59,000 cells, so the 32 PEs of the full design are about
   1.9 million cells.
#. Hold is not checked, and ``make pnr`` has not been run on these results.
