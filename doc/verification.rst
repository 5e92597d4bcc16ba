Verification
============

Lakebed-PKA has one transaction-level reference model, in SystemVerilog
classes whose big-number arithmetic comes from OpenSSL's libcrypto over
DPI-C, and a top-level testbench built around it. The model and the top-level
tests were written from ``interface.rst`` and ``design.rst`` without reading
the RTL. The hardest units also have testbenches of their own. Every test is
self-checking, runs under Verilator 5.052 with assertions on and random
initial state, uses fixed seeds, and ends with a line ``N passed, M failed``.

What CI runs
------------

``make ci`` runs four targets in this order. ``.ci/run`` installs the packages
and then calls it.

==============  ==============================================================
Target          What it does
==============  ==============================================================
``lint``        Verilator ``-Wall`` and slang on the full, reduced and formal
                builds. There are no waivers.
``elab``        Yosys reads each build (the SRAM macro as a black box from its
                Liberty view) and fails on a latch, a logic loop, an undriven
                or a multiply driven net.
``test``        Every unit and top-level test target below.
``mutants``     The mutant rows of the units whose own tests pass.
==============  ==============================================================

Test targets
------------

=========================  ====================================================
Target                     Contents
=========================  ====================================================
``test-opmem``             lkb_opmem against a memory model with its own SECDED:
                           every single and double flip, random traffic on all
                           ports, ECC alarms and counters, sweep, slot clear,
                           host priority, reset in mid-traffic, access in the
                           first cycle after reset and after the sweep, and the
                           bank-budget assertion firing on a deliberate collision.
``test-regs``              lkb_regs with AXI4-Lite and AXI4 agents under random
                           backpressure, a register and window model written from
                           ``interface.rst``, queue overflow and refusal, the full
                           job queue with no completion read, interrupt rules,
                           every window rule, reset in mid-traffic. Three seeds.
``test-fmgr``              lkb_fmgr against a model of the recovery policy: retry,
                           retirement, limits, VERIFY, lock, zeroize, error log.
                           NUM_PE 32 and 2.
``test-seq``               lkb_seq against a behavioural datapath: MONTMUL, MODEXP
                           and RSA_CRT at one to eight words, checked against
                           Python's ``pow`` (``dv/unit/seq/gen_cases.py``), with
                           retry, abort, stop, invalid descriptors and injected
                           upsets of the duplicated state.
``test-fadd-smoke``,       Every lkb_fadd opcode and the lkb_resid tag and
``test-resid-smoke``       end checks on directed and random cases.
``mmarray_smoke``          lkb_mmarray alone at the reduced and formal sizes:
                           MM, PROD, PRODNT, pass schedule, fault probes.
``test-datapath-reduced``, lkb_mmarray, lkb_fadd and lkb_resid together against
``test-datapath-full``     a model of the algorithm: MM at s = 1 to 128 with all,
                           all but one and two active PEs, long A, product mode,
                           both chains, every vector opcode, cycle budgets, the
                           four-cycle quotient loop, and one forced fault per
                           check domain.
``test-top``               lkb_top in the reduced build (4 PEs, 16 words): register
                           rules, RSA_CRT with plain and blinded exponents, all
                           lengths, corner cases, random jobs, queue, zeroize,
                           reset, interrupt, window, aborts and lock. In the full
                           build: the 2,048-bit multiplication target, RSA-1024
                           and RSA-2048 signatures.
``test-top-fault``         Fault injection at the top level through hierarchical
                           force and deposit.
``test-top-perf``          Outside CI: RSA-2048 on both keys, RSA-4096, 1,024-,
                           1,056- and 2,080-bit CRT keys, full-size corners and
                           the longest MODEXP.
=========================  ====================================================

Measured results
----------------

=========================================  =============  ==========  =================
Figure                                     Measured       Limit       Make target
=========================================  =============  ==========  =================
2,048-bit multiplication, issue to commit  228 cycles     260         ``test-top``
1,024-bit multiplication                   126 cycles                 ``test-top``
4,096-bit multiplication                   682 cycles                 ``test-top``
2,048-bit multiplication, one PE retired   232 cycles     520         ``test-datapath-full``
RSA-2048 CRT signature, verified,          384,493        360,000     ``test-top``
dp and dq blinded by 64 bits               cycles
RSA-4096 CRT signature                     not measured   1,450,000   ``test-top-perf``
One PE alone, worst slack at 480 MHz       +39 ps                     ``synth-pe``
Whole design, worst slack at 480 MHz       -6,505 ps                  ``synth``
=========================================  =============  ==========  =================

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn with ``shuf`` across
the seven units, 15 of them in control logic, each with the fault picked from
a fixed list of operators by ``scripts/mutants.py``. These are deliberate test
bugs: each is applied to a copy of ``rtl/`` and run against its unit's test. A
mutant counts as killed only when the testbench reports a failure, a bound
assertion stops the run or the cycle watchdog fires. A build error or a
wall-clock time-out is an error, and an error fails ``make mutants``.

The shares of lkb_opmem, lkb_regs, lkb_fmgr and lkb_seq run in CI. Of their
17 rows, 16 are killed and one (row 29) survives and is waived with its
reason in the table. A row whose line has moved is found again by its text. The rows of lkb_mmarray, lkb_fadd and lkb_resid have not been run,
because their own test (``test-datapath``) still has known failures.

Known issues
------------

Each line is a test that fails, a target that is missed, a feature that is
not built yet, or a weakness found by a probe or by reasoning.

- RSA-2048 CRT takes 384,493 cycles against the limit of 360,000
  (``test-top`` reports it as a known issue). The array accepts one
  multiplication at a time, so the p and q chains do not overlap, and the
  datapath test ``inflight`` (full size) fails for the same reason: an s = 32
  pair takes 246 cycles against about 214.
- RSA-4096 and the one-PE-retired job targets have not been measured.
- Timing is not closed. The whole design misses 480 MHz by 6,505 ps because
  the retirement bypass is a plain multiplexer, so words can cross many
  retired PEs in one cycle, and by 470 ps with no PE retired. Some of the
  fixes in ``doc/synthesis.rst`` are in the RTL now (registered ring ends,
  registered PE controls and input residue, a kept duplicate quotient adder
  in ``lkb_mmqadd``) and synthesis has not been run again since.
- One PE synthesizes to about 59,000 cells, so the 32 PEs are about 1.9
  million cells against the architecture's estimate of about 300,000 for the
  whole array.
- The ring buffer is sized for at most four retired PEs, so the datapath test
  ``mmfew`` (two active PEs at full size and s = 127) overflows it and stops
  on a bound assertion.
- A fault on the fix bus raises FIXBUS together with a PE_CSA alarm that names
  the PE doing the fix pass, and the array reports one alarm per cycle with
  the PE sources first. That PE is spared only because the word index differs
  between the tries; if it matched, a healthy PE would be retired.
- Some single flips always end in an abort rather than a recovery: a flip of
  a job length register (the rollback does not restore it) and a flip on the
  write path during exponentiation (the value is committed, and the retries
  of the next operation read the same bad data).
- lkb_mmarray does not range-check len_b of an MM.
- lkb_fadd has no check on the control registers that both lanes share, and
  vector operations have no residue prediction, so their result tags are
  taken on trust.
- The PE's pass counters are not duplicated, and the fix pass has no
  per-pass residue check (the end check in lkb_resid covers it).
- lkb_seq takes one extra cycle on its control steps and up to 11 cycles to
  read an exponent row, beyond the two-cycle issue rule, and it sets up the N
  context of RSA_CRT in full instead of from the p and q contexts.
- The slot-tag valid bits have no ECC.
- Mutant row 29 survives and is waived with its reason in the table; it has
  not been shown equivalent with eqy. The mutant rows of lkb_mmarray,
  lkb_fadd and lkb_resid have not been run.
- Not built yet: SymbiYosys proofs, line and branch coverage, the kyupy
  detection-coverage measurement, the 2,000-flip recovery campaign with
  snapshots, the layout (``make pnr``) and the gate-level check from X.
- CI takes about 15 minutes on eight cores against its ten-minute aim. Verilator emits a
  separate copy of the PE for each of the 32 instances, so the full-size
  models take several minutes to build.
