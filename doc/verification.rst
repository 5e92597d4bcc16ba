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

Formal
------

``make formal`` runs SymbiYosys on two harnesses under ``dv/formal/`` and
prints one line per property with its result and its depth, or "unbounded"
for a full proof. It fails when any property fails or is left undecided, and
it is not part of CI yet. Each harness keeps its unit whole and drives every
port from free inputs, constrained only by the handshake the neighbouring
unit follows. The properties live in a module bound into the unit, with the
history registers they need, so every property is one expression. With
``FORMAL`` undefined the same module states them as concurrent SVA, and
``make formal-sva`` binds it into the ``test-regs`` and ``test-seq``
testbenches under Verilator, where both pass on seed 1 (30,142 checks and 70
cases).

lkb_regs is proved with the AXI4-Lite and AXI4 ports entirely free and an
abstract sequencer in place of lkb_seq. The abstract sequencer takes a job
only when idle, is busy from the next cycle until its completion, and pushes
exactly one record per job at a time it chooses. Sweep, lock and cancel are
free inputs. For ordering we use a tracked job: the harness picks one
accepted submission at a free moment, remembers the descriptor the host
wrote and the number of jobs ahead of it, and checks the descriptor when that
count runs out. Because the pick is free, the proof covers every job, so each
accepted job leaves exactly once, in order and unchanged. The completion
queue is proved the same way with a tracked record read back at CQ_HEAD0 and
CQ_HEAD1. The two tracked proofs go through by k-induction once the harness
also asserts what the queues hold (the tracked slot, the pointers and the
levels), and those helper assertions are proved in the same run.

lkb_seq is checked in the formal build (``LKB_NUM_PE=2``,
``LKB_MAX_WORDS=2``) with the datapath, lkb_fmgr and the slot clear replaced
by free inputs. The harness only requires that a vector operation reports
``fadd_done`` once before its commit, that no commit arrives with nothing in
flight, after a retry, abort or stop, or between a sequencer alarm and its
retry or abort, and that ``clr_busy`` rises in the cycle after ``clr_req``.
The compare that gates release is the last operation committed before
``slot_open``, and the harness counts commits on its own. An ending by
``stop`` (zeroize or lock) is excluded from the clear property, because the
sweep that follows clears every bank.

=================  ===========  ============  =======  ==================================================
Property           Engine       Depth         Result   Meaning
=================  ===========  ============  =======  ==================================================
``jq_level``       abc pdr      unbounded     proved   The job queue level follows accepted submissions,
                                                       takes and cancels
``jq_response``    abc pdr      unbounded     proved   A submission is answered OKAY exactly when the
                                                       queue has room, no sweep runs, the engine is not
                                                       locked and no cancel is present, and a refused one
                                                       changes nothing
``jq_order``       k-induction  unbounded     proved   The tracked job reaches lkb_seq at its turn with
                                                       the descriptor the host wrote
``jq_stays``       abc pdr      unbounded     proved   The tracked job stays queued until its turn or a
                                                       cancel
``jq_no_phantom``  abc pdr      unbounded     proved   No job is offered from an empty queue
``cq_level``       abc pdr      unbounded     proved   The completion queue level follows completions and
                                                       accepted CQ_POP writes
``cq_start_room``  abc pdr      unbounded     proved   A job starts only with a free completion entry
``cq_no_loss``     abc pdr      unbounded     proved   No completion meets a full queue
``cq_order``       k-induction  unbounded     proved   The tracked record reads back at CQ_HEAD0 and
                                                       CQ_HEAD1 at its turn, unchanged
``open_gated``     abc bmc3     40 cycles     fails    ``slot_open`` only after a committed CMP that
                                                       compared equal, with the count of commits equal to
                                                       the expected count from lkb_seq_len
``fail_cleared``   abc bmc3     40 cycles     fails    A completion other than OK follows a finished slot
                                                       clear of this job and no opening
``ok_opened``      abc bmc3     40 cycles     holds    A completion with OK follows an opening and no
                                                       clear
``reach_open``     abc bmc3     reachability  step 37  ``slot_open`` can be reached
``reach_fail``     abc bmc3     reachability  step 10  A cleared ending can be reached
=================  ===========  ============  =======  ==================================================

All the lkb_regs properties are proved. The lkb_seq properties are checked
for the first 40 cycles after reset and not beyond. The quickest release, a
one-word MONTMUL with no retry or stall, opens its slot at step 37, so the
bound covers that job and its ending but no MODEXP or RSA_CRT release, whose
programs run well past it even in the formal build. The search for
``reach_open`` runs without retries, aborts, stops and stalls to keep it
short. Reachability is written as an assertion that is expected to fail,
because this version of yosys-witness cannot turn abc's counterexample into a
trace (``aigsmt none``), so a failing lkb_seq property has no trace file.

``open_gated`` fails at step 38. The case: a one-word MONTMUL reaches its
release compare, lkb_fadd reports ``flag_eq`` low, the CMP commits and
lkb_seq raises VERIFY and halts. lkb_fmgr then answers with ``op_retry``
instead of ``op_abort``. We expect the slot to stay closed. What we see is that
the rollback returns to the last commit, which is the failed CMP itself,
clears the verification failure, and the program finishes with the expected
count, so ``slot_open`` rises without a successful compare. Two reruns of the
same check to 39 cycles pin this down: with ``op_retry`` never asserted the
property holds, and with ``op_retry`` barred only while the verification
failure is held it holds too. lkb_fmgr aborts on VERIFY by its policy, so the
release depends on lkb_fmgr, and on the alarm source that reaches it, being
right.

``fail_cleared`` fails at step 39, and we have no trace of it yet. By reading
lkb_seq we suspect the case where ``op_retry`` and ``op_abort`` arrive in the
same cycle in S_HALT. The abort sets the FAULT or VERIFY status, the rollback
wins the next state, and the job then runs to its release, opens the slot and
completes with the abort status. The harness allows both pulses together,
while lkb_fmgr sends one or the other. This has not been confirmed by a run.

Planted faults show that the checks can fail. On a copy of lkb_seq that
asserts ``slot_open`` in S_ISSUE, ``open_gated`` fails at step 8. On a copy of
lkb_regs without the full check on submission, ``jq_response`` fails, and with
the FIFO head read one entry late ``jq_order`` and ``cq_order`` are left
undecided, which ``make formal`` reports as a failure.
