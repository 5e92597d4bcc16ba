Synthesis and timing
====================

The block is synthesized with the stock OpenROAD flow scripts for ASAP7 and
timed with OpenSTA on the synthesized netlist, before placement, at the slow
corner (RVT, SS libraries) against the 480 MHz clock (2,083 ps with 50 ps of
uncertainty). Yosys reads the RTL through the slang frontend, the flow keeps
the unit hierarchy, and ABC maps each kept module on its own. The fourteen
``fakeram7_2048x39`` macros come from the platform as black boxes with their
Liberty timing.

Running it
----------

===================  ============================================================
Target               What it does
===================  ============================================================
``make synth-pe``    Synthesizes one ``lkb_mmpe`` with ``syn/constraint_pe.sdc``
                     and times it. About 6 to 9 minutes, nearly all of it ABC on
                     the partial-product tree.
``make synth``       Synthesizes ``lkb_top`` at full size (32 PEs, MAX_WORDS 128)
                     with ``syn/constraint.sdc`` and times it. About 22 minutes
                     of synthesis and 10 minutes of timing.
===================  ============================================================

Both targets need ``FLOW_HOME`` and write into ``build/syn/<design>/``. After
synthesis ``syn/sta.tcl`` writes ``timing.txt`` (worst and total negative
slack, endpoint counts, macro slacks), ``timing.txt.groups`` (the worst path
into every register group, with the bit index and the PE index folded, so
``out_acc_reg`` of all 32 PEs is one line) and ``timing.txt.paths`` (full
reports of the 40 worst groups, of the worst group of every unit, of the
macro paths and of the retirement modes described below).
``scripts/syn_report.py`` then prints the cells of every module and the worst
slack of every unit. A target fails if a report is missing, a line cannot be
parsed or the worst slack of the main run is negative.

Flow settings
-------------

The settings that differ from the flow defaults are in ``syn/config.mk``.

By default the slang frontend copies the body of a module for every instance,
so the 32 PEs became 32 modules for ABC to map one after another. At about 8
minutes per PE that would take more than four hours, and we stopped that run.
With ``--disable-instance-caching=false`` identical instances share one body,
and ``lkb_mmpe`` is mapped once and instantiated 32 times in the netlist. The
banks, the two ``lkb_fadd_lane`` copies and the residue streams share their
bodies the same way. ``SYNTH_KEEP_MODULES`` does not help here because it only
stops a module from being flattened.

``SYNTH_MEMORY_MAX_BITS`` is raised to 8,192 because two arrays are meant to
be flops. The sequencer microcode (128 x 52) is a constant table, and the
ring buffer of the array (75 x 67) is written and read in the same cycle.

Constraints
-----------

``syn/constraint.sdc`` constrains the top level. Inputs arrive at most 30%
and at least 5% into the cycle, and outputs must be stable 30% of the cycle
before the edge and held 5% after it.

``syn/constraint_pe.sdc`` constrains one PE as it sits in the ring. Every PE
input comes from a register of the upstream PE or of the array, so an input
gets 60 ps of clock-to-output delay (20 ps minimum), and every output goes to a
register, so it gets a 40 ps setup budget. The retirement bypass muxes between
PEs are timed only in the full design.

Before placement the reset net has no buffer tree, so ``syn/sta.tcl``
false-paths ``rst_n`` and times data pins only. This is the only timing
exception in the main run.

Results
-------

One PE (``make synth-pe``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =======  ======================================================
Part                   Cells    Contents
=====================  =======  ======================================================
lkb_mmpe, own logic    15,947   Control, resolve adders, residue check, registers
u_prod_tree            40,058   Both 32x32 partial-product arrays, 64-row 3:2 tree
u_acc_tree              1,642   Six-input accumulate tree
u_hi_tree               1,090   Five-input tree of the carried high part
Total                  58,737
=====================  =======  ======================================================

================  =====================================  =========  =====================================
Stage             Worst endpoint                         Slack ps   Start of the worst path
================  =====================================  =========  =====================================
Resolve           ``q_reg`` (``q_data``)                   +813.1   ``s_link_carry`` port
Product           ``prod_sum_reg``, ``prod_carry_reg``     +565.2   ``mode_reg``
Product           ``prod_par_reg``                         +189.3   ``mode_reg``
Accumulate        ``link_sum_reg``, ``link_carry_reg``     +932.5   ``words_reg``
Accumulate        ``hi_par_reg``                           +144.4   ``words_reg``
Checks            ``err_csa_reg``                           +38.7   ``words_reg``
Checks            ``out_acc_reg`` (per-pass residue)       +206.9   ``link_carry_reg``
================  =====================================  =========  =====================================

Every path of the PE alone meets 2,083 ps before placement, but only by
39 ps on the worst one. That is too little to survive placement and routing,
so the PE items under known issues should go in first.

Full design (``make synth``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full design has 2,063,412 cells and the fourteen SRAM macros. Synthesis
took 21.5 minutes, 16.5 of them in ABC and about 7 of those on the PE product
tree.

=====================  ===========  ========  ==============================================
Unit                   Cells        Slack ps  Worst path
=====================  ===========  ========  ==============================================
lkb_mmarray, own         46,046       +295.1  ``iter_reg`` to ``xq_count_reg``
lkb_mmpe (32)          1,891,424     -6505.0  ``retired_mask`` through the bypass of PEs 0
                                              to 30 into ``in_acc_reg`` of PE 31
lkb_resid                62,440       +245.2  ``wr2_row_reg`` to the tag store
lkb_fmgr                 13,419       +658.8  PE ``fix_mode`` to ``orig_pe_reg``
lkb_regs                 13,281       +594.5  ``cyc_reg`` of the array to the AXI4 window
lkb_seq                  13,033       +387.6  ``state_reg`` to ``ck_par_reg``
lkb_opmem                12,710       +604.1  ``cyc_reg`` of the array to ``check_reg``
lkb_fadd                 11,059       +443.8  ``vec_word`` to ``eq_acc_reg``
Top-level ports               0      +1008.9  AXI4 read data to ``s_axi_rresp``
=====================  ===========  ========  ==============================================

The lkb_mmarray cell count above excludes its PEs, and together they make up
1,937,470 cells. One PE maps to 59,107 cells in this run, a few hundred more
than in the run of the PE alone. Every unit other than the PEs meets timing.
Of 62,438 endpoints 12,760 fail, all of them PE registers reached through the
retirement bypass.

The SRAM macros have room. The worst path out of a macro (read data through
SECDED correction into ``rd_data`` of lkb_opmem) has 1,114.9 ps of slack, and
the worst path into one (``write_reg`` of a bank to the macro enable
``ce_in``) has 1,825.5 ps.

The bypass chain is longer than any that can occur, because lkb_fmgr retires
at most four PEs and changes ``retired_mask`` only while the array is idle.
``syn/sta.tcl`` therefore also times two retirement modes with the per-PE
``retired`` pins held constant. They are reported next to the plain run and
do not replace it.

==========================  ========  =============  =============================================
Mode                        Slack ps  Failing        Worst path
                                      endpoints
==========================  ========  =============  =============================================
No PE retired                 -470.6             76  ``retired_mask`` through the ring fall-through
                                                     into ``in_acc_reg`` of PE 0
PEs 8 to 11 retired           -509.3            162  ``link_carry_reg`` of PE 7 through four
                                                     bypasses into ``in_acc_reg`` of PE 12
==========================  ========  =============  =============================================

Known issues
------------

The design does not close timing at 480 MHz yet. The fixes below are in the
order we suggest taking them.

#. **Retirement bypass** (the ``m_link_*`` and ``m_op_*`` assignments at the
   end of ``lkb_mmpe.v``). A retired PE passes ``s_link_*`` and ``s_op_*`` to
   its outputs through a mux, so link and operand words can cross any number
   of PEs in one cycle. Each bypassed PE costs about 200 ps, because the mux
   sits behind the buffer tree that drives the PE's own use of ``s_link``.
   With four PEs retired the ring misses by 509 ps. We propose a registered
   bypass: a retired PE forwards the link and operand words through
   registers with a delay of one start spacing (two cycles), and lkb_mmarray
   counts it as an empty slot. A round then gets two cycles longer for each
   retired PE, and no path spans more than one PE. If the combinational
   bypass stays, its mux must be driven ahead of the PE's input buffering,
   and the layout constraints need the same retirement modes as
   ``syn/sta.tcl``.
#. **Ring fall-through and head** (``last_pe``, ``last_raw``, ``ring_out``
   and ``head_*`` in ``lkb_mmarray.v``). ``last_pe`` is a priority scan of
   ``retired_mask`` that selects ``last_raw`` from 32 link registers, and the
   result goes through the fall-through mux and the head gating into PE 0 in
   the same cycle. The scan takes about 700 ps. ``retired_mask`` changes only
   while the array is idle, so ``last_pe`` can be a register loaded from the
   mask, which takes the scan out of the path.
#. **Input residue of a pass** (``in_word_res``, ``in_acc_reg`` and
   ``in_snap_reg`` in ``lkb_mmpe.v``). ``in_word_res`` is formed from
   ``s_link_*`` and added into ``in_acc_reg`` in the cycle the word arrives,
   and ``res_cs`` with ``res_add`` chains four 16-bit end-around-carry
   additions. The wide AND/OR chain in the netlist is the end-around
   increment in ``res_add`` (``s[RW-1:0] + s[RW]``), whose carry is the AND of
   all 16 sum bits, four times over. Register the input word (or its residue)
   and add it one cycle later, as is already done for ``out_acc_reg``. Better
   still, keep both residue accumulators in carry-save form modulo 2^16-1
   (the carry out of bit 15 wraps into bit 0) and resolve them once, when
   the check is made.
#. **Accumulate control decode** (``link_use``, ``prod_on``, the ``t_sum``
   and ``t_carry`` muxes and ``fix_low_nz`` in ``lkb_mmpe.v``). ``link_use``
   and ``prod_on`` compare ``acc_j_reg`` with ``words_reg - 1`` and then steer
   38-bit muxes in front of the accumulate tree. About 550 ps of the
   ``err_csa_reg`` path (39 ps of slack in the PE alone) is this decode and
   its buffering. The rest is the accumulate tree, the 64-bit nonzero test
   ``fix_low_nz``, the high tree and its parity check. Compute ``link_use``,
   ``prod_on``, ``normal_last`` and ``in_last`` one cycle early into
   registers from ``acc_j_next`` and ``words_next``. If more margin is
   needed, register the three tree error flags before they are combined
   into ``err_csa_reg``.
#. **Checked quotient adder removed by synthesis** (``rs_dup`` and
   ``qadd_err`` in ``lkb_mmpe.v``). Yosys and ABC prove that ``rs_dup``
   equals ``rs_main``, the comparison folds away and ``err_qadd_reg`` is tied
   low in the netlist. PE_QADD can never fire in silicon, and a fault in the
   quotient adder is left to the per-pass residue. Put the second adder in a
   module of its own and keep that module as a separate hierarchy. The module
   is below the flow's keep threshold of 1,000 gate equivalents, so it must
   be listed in ``SYNTH_KEEP_MODULES`` under the name that slang gives it,
   which contains the instance path and so differs between ``make synth-pe``
   and ``make synth``. We tried this on a copy of the PE, and ``err_qadd_reg``
   was then driven by the comparison (219.9 ps of slack) while the PE still
   met timing. The same
   applies to any duplicated logic inside one module. The two
   ``lkb_fadd_lane`` copies survive today because each lane is above the
   threshold (1,021 cells after mapping), which is a thin margin to rely on.

Timing before placement has no wire delay and an ideal clock. Hold is not
checked yet, and ``make pnr`` has not been run on these results.
