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

``.ci/run`` installs the packages, checks that the tools of the machine image
are there and calls ``make ci``, which runs the targets below side by side
under ``make -j``. A fragment that adds a target to CI appends it to
``CI_TARGETS`` with one line, and ``CI_FIRST`` names the builds that start
first.

Every test of ``make test`` runs exactly once in CI. The unit tests and the
reduced top-level runs (the reduced runs of ``test-top``, ``test-top-fault``
and ``test-top-retry``) run on the coverage models of ``coverage-ci``, and
``ci-test`` runs the rest of ``make test`` on the usual models: the
full-size runs of ``test-top``, ``campaign-recovery-sample`` and
``detect-sample``. A coverage model is the usual model with Verilator's line
and user coverage and the passive coverage monitor added (see Coverage), so
a test checks the same things on it and a failure fails ``coverage-ci`` just
as it fails ``make test``, known issues included. Under ``make ci`` the
coverage run takes all three seeds of the datapath tests, because it stands
in for ``test-datapath-reduced``, where ``make coverage-ci`` alone takes one.
A test added to ``make test`` lands in ``ci-test`` unless ``coverage-ci``
already runs it.

================  ==============================================================
Target            What it does
================  ==============================================================
``lint``          Verilator ``-Wall`` and slang on the full, reduced and formal
                  builds. There are no waivers.
``elab``          Yosys reads each build (the SRAM macro as a black box from its
                  Liberty view) and fails on a latch, a logic loop, an undriven
                  or a multiply driven net.
``coverage-ci``   The unit tests and the reduced top-level runs of ``make test``
                  on coverage models, then the coverage report (see Coverage).
``ci-test``       The other targets of ``make test``: the full-size runs of
                  ``test-top``, ``campaign-recovery-sample`` and
                  ``detect-sample``.
``mutants``       The drawn mutant rows, every unit's share (see Mutants).
``formal-ci``     The six release-gating proofs of lkb_seq (``open_verified``,
                  ``open_no_fail``, ``open_count``, ``fail_status``,
                  ``fail_cleared``, ``ok_opened``) and the 16 checker lemmas of
                  the trees, the adders and lkb_resid (``layer_*``, ``acc_*``,
                  ``delay_quiet``, ``qadd_agree``, ``res_*``).
================  ==============================================================

The longest chains start first: the two syntheses of the detection sample,
``formal-ci``, the full-size and campaign models, and the top-level coverage
model (``ci-cov-top``, which ``coverage-ci`` waits for). Under ``make ci`` a
mutant row does not wait for its unit's test on the usual model, which CI
does not build. A unit test that fails on the unchanged RTL fails
``coverage-ci`` instead, so CI still fails.

Longer items stay outside CI, each under a make target of its own.
``test-datapath-full`` and ``test-top-perf`` give the figures that name them
in the README's table of measured results and under Measured results.
``campaign-recovery``, ``detect``, ``mutants-checkers`` and the tasks of
``make formal`` that ``formal-ci`` leaves out (lkb_regs, the reachability of
lkb_seq, the PE residue lemmas and ``seq_eqv``) have their last results in
their own sections below, with run times for the campaign, the detection runs
and the proofs. ``make coverage`` at full size has not been run, and
``mmarray_smoke_full`` (lkb_mmarray alone at full size) has no recorded
result.

CI time
~~~~~~~

A cold run is one from a clean clone with an empty HOME. The ccache of the
flow lives under ``build/``, so it starts empty as well. ``.ci/run`` on a
clean clone of the current RTL, with an empty HOME and no other work on the
machine's eight cores, passed in 13 minutes 30 seconds of wall time. The
CPU time (user plus system) of ``make -j8 ci`` and everything it started,
taken with ``/usr/bin/time`` and including the package checks, was
102 minutes (6,115 s).

On two cores we expect about 51 minutes, half the CPU time, because
``make ci`` and the coverage sub-make each run two jobs at a time there. No
run on two cores has been timed.

The table gives the CPU times (user plus system) of the largest single
items, each timed alone or beside one other with a private, empty ccache.
They were taken on an earlier RTL (before the current lkb_seq, lkb_fadd,
lkb_regs and AXI4 window), before the grouping of the C++ below, and on a
machine shared with other builds and a layout (load average 20 to 33 on
eight cores). They are therefore high, and they add up to more than the
whole cold run.

===================================================  ============  ==================================
Item                                                 CPU time      Note
===================================================  ============  ==================================
Synthesis of one PE (``synth-pe``)                   415 s         Yosys and ABC 369 s on one core
Synthesis of lkb_fadd and its checking units         427 s         Yosys and ABC 379 s on one core
(``synth-fadd-detect``)
Detection sample of the PE, 300 faults               209 s         with flattening
Detection sample of lkb_fadd, 300 faults             386 s         with flattening
Both detection traces                                16 s
Full-size PE library and top-level model             351 s         62 and 289 s
Reduced datapath model (``test-datapath-reduced``)   184 s         19.4 MB of C++
Its 66 runs (22 tests, three seeds)                  141 s
One datapath mutant row (row 13)                     132 s         build and runs, with the
                                                                   unchanged objects in the cache
The same row with the model's fast code at -O0       104 s         not adopted (below)
Rows 31, 23 and 2, as under ``make ci``              50, 56, 71 s  lighter load (14 to 21)
``formal-ci``, 22 proofs                             366 s
Reduced top-level model, usual                       390 s         not built by CI
Its 72 runs (``coverage-ci``'s top-level set)        1,608 s       not run by CI
``coverage-ci``, whole, with one datapath seed       4,628 s       1,813 s of it the 72 top-level
                                                                   runs (sampled per run)
===================================================  ============  ==================================

Of the 184 s of the datapath model, the fast code (the evaluation functions)
takes 91 s at Verilator's default ``-Os``, 79 s at ``-O1`` and 35 s at
``-O0``, the two precompiled headers 11 s, the slow code (construction and
initial values) 18 s, Verilator's runtime 20 s and the verilation itself
13 s. A mutant row changes one line. In row 13 that changed all three
fast-code files, and the precompiled headers, the slow code and the runtime
came from the cache (11 of its 15 compiler calls). Rows 31, 23 and 2, run as
``make ci`` runs them (under ``make -j``, with the grouping below and the
cache filled by other builds of the same model), missed the cache in only one
or two of their 15 calls. Under ``make ci`` the other rows of a test therefore
wait for its first row, which fills the cache for them. The fast code at
``-O0`` saves 28 s on row 13. Its simulations run slower, though, and a row
that is killed late (by the cycle watchdog, for example) would lose more
than it saves, so the rows keep ``-Os``.

How the C++ is split matters as well. Run alone, a build passes ``-j`` to
Verilator, which then concatenates the model's files into one per job. Under
``make -j`` a build passes only ``--verilate-jobs``, and Verilator would then
compile each of its files on its own, loading the precompiled header (86 MB
for the datapath model) into each. That makes 74 compiler calls for the
datapath coverage model and 169 for the top-level one. The datapath model
took 204 s that way and 164 s with ``--output-groups`` set to ``JOBS``, so
every build under ``make -j`` groups its files (``VL_JOBS`` in the
Makefile).

The syntheses are single processes: ABC maps one module at a time, and we
found no setting that makes them faster without changing the netlist that the
product uses. The chain of lkb_fadd's synthesis and its sample (about 13.5
minutes of one core in the timings above) is the longest, so it starts first, with the PE's
synthesis (about 10.5 minutes with its sample) and ``formal-ci``.

Sharing the coverage models saves the usual builds and runs of the unit tests
and the reduced top-level tests, which CI would otherwise run in addition to
``coverage-ci``: the reduced datapath model and its runs (325 s above), the
reduced top-level model and its 72 runs (1,998 s), and the eight smaller unit
models.

The coverage models cost little at run time. The 72 top-level runs took
1,813 s on the coverage model against 1,608 s on the usual one (``corners``
122 s against 108 s, ``crt_blind`` 90 against 88, ``retry_soak_a`` 87
against 90), and a datapath run took about 1.3 times as long. Their builds
cost more. About 2,700 s of the 4,628 s of ``coverage-ci`` in the table went
to the ten coverage models and the report, built with one compiler call per
file.

Test targets
------------

=============================  ====================================================
Target                         Contents
=============================  ====================================================
``test-opmem``                 lkb_opmem against a memory model with its own SECDED:
                               every single and double flip, random traffic on all
                               ports, ECC alarms and counters, sweep, slot clear,
                               host priority, reset in mid-traffic, access in the
                               first cycle after reset and after the sweep, and the
                               bank-budget assertion firing on a deliberate collision.
``test-regs``                  lkb_regs with AXI4-Lite and AXI4 agents under random
                               backpressure, a register and window model written from
                               ``interface.rst``, queue overflow and refusal, the full
                               job queue with no completion read, interrupt rules,
                               every window rule, reset in mid-traffic. Three seeds.
``test-fmgr``                  lkb_fmgr against a model of the recovery policy: retry,
                               retirement, limits, VERIFY, lock, zeroize, error log.
                               A job stalled to the progress limit is aborted with
                               its ABORT entry, and one with slower operations is not.
                               NUM_PE 32 and 2.
``test-seq``                   lkb_seq against a behavioural datapath: MONTMUL, MODEXP
                               and RSA_CRT at one to eight words, checked against
                               Python's ``pow`` (``dv/unit/seq/gen_cases.py``), with
                               retry, retry of one chain of a pair, abort, stop,
                               invalid descriptors and injected upsets of the
                               duplicated state, the flight records and HALT at a
                               retry and at an abort. Every issued operation is
                               checked against the working-slot rule of
                               ``design.rst``. Cases of a known issue are
                               reported and not counted while their job ends
                               with FAULT or VERIFY and no output.
``test-fadd-smoke``,           Every lkb_fadd opcode and the lkb_resid tag and
``test-resid-smoke``           end checks on directed and random cases, stuck bits
                               in one copy of lkb_fadd and a flip of its phase bit.
``mmarray_smoke``              lkb_mmarray alone at the reduced and formal sizes:
                               MM, PROD, PRODNT, pass schedule, fault probes
                               (fix bus stuck at the array register and at the PE
                               inputs, a fault only in fix passes, counter copies,
                               bypass parity, MM len_b, and the PE's fix-pass
                               quotient, link word 0, valid flags and word counts).
``test-datapath-reduced``,     lkb_mmarray, lkb_fadd and lkb_resid together against
``test-datapath-full``         a model of the algorithm: MM at s = 1 to 128 with all,
                               all but one and two active PEs, long A, product mode,
                               two multiplications in flight in both chain orders
                               (with retired PEs, beside a product, and flushed in
                               mid-pair), every vector opcode, cycle budgets, the
                               four-cycle quotient loop, length checks, corrected
                               and uncorrectable slot tags, one forced fault
                               per check domain, and the retry of one chain of a
                               pair with the real lkb_fmgr (``chainretry``), whose
                               cost is checked against the limit. The full build
                               runs outside CI.
``test-top``                   lkb_top in the reduced build (4 PEs, 16 words): register
                               rules, RSA_CRT with plain and blinded exponents, all
                               lengths, corner cases, random jobs, queue, zeroize,
                               reset, interrupt, window, aborts and lock, accesses
                               held across the end of a zeroize and a lock sweep
                               (``first_access``). Window bursts whose remaining
                               beats meet a zeroize or a lock sweep
                               (``sweep_write_zeroize``, ``sweep_write_lock``,
                               ``sweep_read``), a zeroize stepped one cycle at a
                               time across the end of an OK and of a FAULT job,
                               with the record, FLUSH.RUNNING and ABORT_COUNT
                               compared (``flush_job_end``, ``flush_abort_end``),
                               the FLUSH of a lock after an abort
                               (``flush_abort``), the record of the job that
                               locks within two cycles of LOCKED
                               (``lock_order``), and a reset of
                               one cycle from power-up and in mid-traffic
                               followed by jobs against the model
                               (``short_reset``, ``short_reset_busy``). In the full
                               build: the 2,048-bit multiplication target, RSA-1024
                               and RSA-2048 signatures.
``test-top-fault``             Fault injection at the top level through hierarchical
                               force and deposit, in the reduced build: transient
                               faults in every domain, retirement, a permanent
                               fix-bus fault, a fault only in fix passes, flips of
                               selects, lengths, tag valid bits, the write path,
                               vector results and lkb_fadd's shared control, an
                               MM with len_b out of range, flips of the lkb_seq
                               step frame, job word, prepared descriptor and state
                               code, the row of e in both window decoders, the
                               retry of one chain of an RSA_CRT pair
                               after a PE, ring buffer, feed, fix bus, result word,
                               tag or ECC alarm, flips of both retirement mask
                               copies between and during jobs, flips of a PE's
                               fix-pass quotient,
                               link word 0, valid flags and word counts, aborts and
                               lock, and a flip in every checked carry-save layer
                               of a PE, which must raise the carry-save alarm
                               first. The reset sweep in mid-job is run after a
                               reset of four cycles and of one (``reset_sweep``,
                               ``reset_sweep_short``).
``test-top-retry``             The retry of one chain at the top level, written
                               from the specification: a sequencer alarm around
                               the retry, PE errors of both chains in one cycle
                               and their two log entries, second and third
                               failures in the retry, two transients in one PE
                               at different words, permanent
                               PE faults with both chains in flight, failures in
                               the last multiplication of a chain and in the
                               verification, destination bank flips in setup
                               doublings of RSA_CRT and MODEXP that must recover,
                               and 140 soak runs with one random flip or stuck bit
                               each on fixed seeds, every run ending correct or
                               in FAULT or VERIFY with nothing released.
``test-regmap``                ``sw/lkb_pka_regs.h`` against the register tables,
                               the error log, status, source, action and opcode
                               codes and the host bank map of ``interface.rst``
                               and against ``rtl/lkb_defs.vh``, both ways
                               (``scripts/regmap_check.py``, which evaluates the
                               header by compiling a program against it). Then
                               the top-level test ``regmap`` takes the header's
                               offsets and masks from that script and checks
                               through the AXI4-Lite agent, in the reduced build:
                               every reset value during and after the sweep,
                               SLVERR at all 256 byte offsets outside the map,
                               every read-only register refusing a write, zero
                               from every write-only register, every bit of
                               every read-write register and partial strobes,
                               and the fields of CQ_HEAD0, STATUS, INT_STATUS,
                               CTRL, FLUSH and the error log as an invalid job
                               completes and a zeroize runs.
``test-review``                Every name in the last column of
                               ``design_review.rst`` is a make target, a test of
                               the target named before it, or a checker or
                               assertion, and every row without a test is in
                               the known issues (``scripts/review_check.py``).
``campaign-recovery-sample``   The recovery campaign's CI sample: 40 flips, 10 per
                               group, in one 512-bit RSA_CRT job of the reduced
                               build, each run forked from the fault-free job at
                               its flip.
``detect-sample``              The detection-coverage flow on a seeded sample of 300
                               faults of each unit (one PE and lkb_fadd), with the
                               syntheses and traces it needs.
``test-top-perf``              Outside CI, on a flat full-size model with the fault
                               injector: RSA-2048 and RSA-4096 with blinded
                               exponents, both again after a permanent fault has
                               retired one PE, the 2,048-bit multiplication with
                               one PE retired, 1,024-, 1,056- and 2,080-bit CRT
                               keys, full-size corners and the longest MODEXP.
``campaign-recovery``          Outside CI: the 2,000-flip recovery campaign on a
                               flat full-size model (below).
``detect``                     Outside CI: detection coverage of the whole fault
                               list of one PE and of lkb_fadd (below).
                               ``detect-pe`` and ``detect-fadd`` run one unit.
``mutants-checkers``           Outside CI: the mutant rows that silence one alarm
                               source each, against their fault tests (below).
``gate``                       Outside CI: the netlists of one PE and of the reduced
                               top level simulated from X in Icarus (below).
                               ``gate-pe`` and ``gate-top`` run one of them.
=============================  ====================================================

Measured results
----------------

The README's table of measured results is the one place for every figure
that the specification limits. It names the make target and the RTL of each
figure, and says where a figure has not been measured on the current RTL.
The sections below describe the runs. The top-level tests also print these
figures, which have no limit of their own:

=====================================  ==========  =================  ========================
Figure                                 Measured    Make target        Measured on
=====================================  ==========  =================  ========================
1,024-bit multiplication               127 cycles  ``test-top``       current RTL
4,096-bit multiplication               683 cycles  ``test-top``       current RTL
p and q multiplication pair, RSA-2048  214 cycles  ``test-top-perf``  RTL before the held write
p and q multiplication pair, RSA-4096  418 cycles  ``test-top-perf``  RTL before the held write
=====================================  ==========  =================  ========================

The pair figures are the median distance between the issues of successive
p and q multiplication pairs, and the architecture's estimates are 214 and
418 cycles. The limit of a retry is the specification's one multiplication
plus 100 cycles, with the multiplication as the same run measures it. A
retry's cost is the number of cycles the pair needs to commit beyond the same
pair without the fault, at the worst fault point: ``chainretry`` and
``chainsrc`` sweep the fault every 8 cycles through both multiplications of a
pair, on both chains. In the run of ``test-datapath-full`` that gives the
README's retry figures, the best fault point of a ring buffer, feed, fix bus,
result word, tag or ECC alarm cost 115 cycles at s = 32 and 209 at s = 64.
An alarm that names one chain retries that chain alone. Any other alarm
flushes both and issues both again, and the two overlap as they did before,
so a full flush costs about the same as the retry of one chain. At s = 32 the
ring buffer holds no word, so it has no fault point there.

Recovery campaign
-----------------

``make campaign-recovery`` flips 2,000 single bits of lkb_top state during
RSA-2048 CRT jobs and checks that the jobs finish correctly by retry. Each
flipped run starts from a snapshot of the fault-free simulation at its flip
cycle, never from reset. We take the snapshot with ``fork()`` from a DPI-C
call, so the child is an exact copy of the model, the testbench objects and
their coroutines, and only the child gets the flip. Verilator's ``--savable``
could not be used, because it refuses ``--timing`` and models with class
objects.

The flip targets are every state bit of four groups, listed from the
elaborated design by ``dv/campaign/gen_state.py`` at build time:

===============  ==========  ================================================
Group            Bits        Registers
===============  ==========  ================================================
array            38,340      lkb_mmarray except the two groups below
accumulator      21,760      each PE's product register, carried high part
                             and lkb_mmpe_acc
residue          15,640      lkb_resid and the PE residue checks
sequencer        1,484       lkb_seq
===============  ==========  ================================================

Each group gets 500 flips, uniform over its bits and over the cycles of the
job, spread evenly over four jobs: keys ``2048_a`` and ``2048_b``, each with
two blinded exponents and messages. A fault-free run of each job first
records a digest of the design state at every commit. The digest covers
every SRAM row, lkb_seq except its cycle counters, lkb_opmem except its ECC
counters, lkb_fmgr except the error log, the alarm and retry bookkeeping and
the abort counter, and the slot tags, context residues, phase bits and
retirement state. Two groups of registers count only while they can be read.
lkb_fmgr reads the dropped chain, end flag and wait count of a chain flush in
``ST_CHAIN`` alone and sets them when it enters that state, and the exponent
reader of lkb_seq reads its kind, row, issue count and return pipeline only
while it is busy, and its next start writes them all.

A flipped run has converged when its digests at two successive commits equal
the fault-free digests at two successive commits, with the same shift in
time, and every operation issued before the flip had committed at the first
of them. The second commit is that of the operation that was in flight
beside the first. The digest holds lkb_seq's count of committed operations,
so it names the fault-free commit it equals, and the monitor looks it up
among all fault-free digests instead of counting commits itself. This
matters after a rollback, where a commit pulse that the rollback takes back
would leave the monitor's own count one ahead for the rest of the job, and
such a run would never converge (a retry of one chain, for example, would
never match again). The shift is the cost of the retry. The phase bits stay in
the digest, so a run shifted by an odd number of cycles does not converge,
and it runs to the end.

A run that does not converge runs to the end of its job, where the
scoreboard classifies it: correct result, FAULT or VERIFY with the output
slot closed, wrong release, or hang (no completion within 1.5 times the
fault-free length). The plan also marks 2.5% of the flips, drawn with a
seed of their own, to be carried on after they converge. Such a run must then
match every later fault-free commit in order, with the same shift, and end
correctly, or it counts as a disagreement and the campaign fails. With
``CAMP_ARGS=+CAMP_SKEW=1`` every carried run counts its commits one off after
converging, and the sample then fails with every carried run reported as a
disagreement, which shows that the check can fail.

Every job runs at once. ``CAMP_PARALLEL`` simulations run at a time over all
of them, each holding an flock on one of as many slot files, and a parent
gives its slot up while it waits for a child to end. A child gives its slot
up every 100 commits after its flip and asks again after a pause longer than
the polling interval of the runs that wait, so that short runs go ahead of
the long ones and a stopped campaign has classified as many flips as it
could. Each job keeps at most ``CAMP_MAX`` children, running or waiting for
a slot, because a waiting child holds its own snapshot. ``CAMP_ONLY`` names a
file of flip numbers, and the run then keeps those flips of the plan alone,
for example the flips that a stopped run left unclassified. ``CAMP_RUN``
names the run's folder, so that two parts of one campaign can run side by
side on the same fault-free runs and slots.

The last run was on the current RTL, with the default
``CAMP_PARALLEL_full=6``. It classified every one of the 2,000 flips in
80 minutes of wall time (4,821 s, the fault-free runs included, and 19,785 s
of processor time in the forked runs) on eight cores that it shared with two
detection runs. Building its model took 12 minutes more.

===========  ======  =====  =========  =========  =====  =====  ====
Group        Bits    Flips  No effect  Recovered  Fault  Wrong  Hang
===========  ======  =====  =========  =========  =====  =====  ====
array        38,340  500    390        110        0      0      0
accumulator  21,760  500    436        64         0      0      0
residue      15,640  500    461        39         0      0      0
sequencer    1,484   500    356        144        0      0      0
All          77,224  2,000  1,643      357        0      0      0
===========  ======  =====  =========  =========  =====  =====  ====

Every one of the 357 runs that raised an alarm recovered (100%, target 95%),
and no run ended in FAULT, released a wrong output or hung. 1,927 runs
converged early, and 49 of them were carried to the end, where each repeated
every later fault-free commit and ended correctly. The retry cost had a
median of 128 cycles and a maximum of 144 over the 337 recovered runs that
converged, within the limit of 227 cycles.

CI runs ``make campaign-recovery-sample``: one 512-bit job of the reduced
build with 10 flips per group, four of them carried to the end after they
converge. It fails on a wrong release, a hang, a run that cannot be
classified or a carried run that leaves the fault-free commits. It takes
about 30 s of processor time and 33 to 49 s of wall time with four
simulations at a time.

Detection coverage
------------------

``make detect`` measures which share of the single stuck-at faults of one
synthesized PE and of lkb_fadd raise an alarm before the result they corrupt
is consumed. The unit is synthesized (``make synth-pe``,
``make synth-fadd-detect``), its netlist is flattened by Yosys with no
optimisation pass, and its ports are recorded cycle by cycle in a full-size
top-level run with random operands. Flattening leaves chains of assignments
between port aliases, and kyupy drops the links of a chain longer than two,
so ``opt_clean -purge`` joins them with every cell kept, and a net that is
read but not driven fails the run. ``scripts/detect.py`` builds a kyupy
technology library from the ASAP7 Liberty functions and simulates every
fault against the trace, thousands of faulty machines side by side in one
kyupy circuit, each with its own injection gate. Machine 0 carries no fault
and must reproduce the recorded outputs in every cycle, or the run fails.
The faults are stuck-at 0 and 1 on every cell pin except clocks, and a net
with one reader counts once. Every flop starts at 0, and reset is held for
the first cycles of the trace. The propagation loop is our own numba loop
over 64-bit words on kyupy's operation list, because kyupy's kernel was too
slow for the whole fault list; 100 cycles of every batch also run through
kyupy's kernel and must agree.

A fault corrupts a result when a result port differs from the fault-free
machine in a cycle where the result is valid. It is detected when an alarm,
or a parity check of the unit that takes the word, fires early enough to
stop the commit of the operation that consumes the result
(``dv/detect/pe.json`` and ``fadd.json`` list the ports, checks and
consumers). A machine is no longer watched once its first alarm takes effect,
so a fault that alarms before it corrupts anything counts as "alarm only"
and not as detected. That makes the figure a lower bound.

The PE is PE 16 of the full-size array, recorded in test ``detect`` (six
MONTMUL jobs at random lengths, two of them putting the fix pass in PE 16,
and one MODEXP, 18,068 cycles).

``make detect-pe`` with ``DETECT_JOBS=2`` was run on the whole list of the
current RTL's netlist (397,510 faults, 311,276 after collapsing) in 10,350 s
on eight cores shared with other long runs. It gives 99.94%, above the 99%
target: 70,908 detected, 40 missed, 85,209 with no effect and 155,119 alarm
only. Every miss raised no alarm in time. By the first result they corrupt,
18 lose the valid flag of the fix-pass quotient (``qf_valid``), 11 corrupt
``m_link_sum``, 4 ``m_op_valid``, 3 ``emit_word``, 2 ``q_valid`` and 2
``qf_data``. By place, most lie on the start and word count of the fix pass
(``u_ctl.words_emit`` 7, ``u_res.fix_acc_reg`` 5,
``u_ctl_dup.fix_f_inv_reg`` 4, ``u_ctl.words`` 2, ``emit_valid`` 2), the
mode and link selection of a pass start (``u_ctl.mode`` 3,
``u_ctl.link_use`` 2, ``u_ctl.acc_j`` 2), single bits of the operand
registers (``a_reg``, ``a_par_reg``, ``op1_b_reg``, 2 each), ``emit_word``
(3), ``qf_data`` (2) and ``u_res.n_acc_reg`` (2). The report prints each miss
with its cell, pin, stuck value and cycles.

``make detect-pe`` prints the report with every miss and writes it to
``build/detect/pe.report``. A stopped run resumes from
``build/detect/pe.results``, and ``scripts/detect.py`` with
``--report-only`` and the same arguments writes the report of the faults
done so far, marked as incomplete.

lkb_fadd is measured together with the units that check its results.
The wrapper's own timing report is not a figure of the design, because the
wrapper's ports carry the top level's input delays, and it fails at 480 MHz
on paths from them.
``dv/detect/lkb_fadd_detect.v`` holds lkb_fadd, lkb_opmem and lkb_resid,
connected as in lkb_top, and ``make synth-fadd-detect`` synthesizes it with
the keep list of every synthesis, so lkb_fadd stays a hierarchy of its own
and only its cells get faults. Every input that does not come from lkb_fadd
is replayed from test ``detect_fadd`` (MONTMULs on random moduli and an
RSA_CRT job, 10,847 cycles covering every opcode that jobs issue). The
fourteen SRAM macros are cut out of the netlist, and ``scripts/detect.py``
models them for every machine: it rebuilds the fault-free contents from the
recorded writes, which begin with the sweep, and checks every fault-free read
against the trace. A machine that reads another row or bank than the
fault-free one gets what that row holds, so a read of a wrong address reaches
the slot tags of lkb_resid. lkb_opmem's read-data and sideband registers have
no reset, so they are compared with the trace from their first load.

Here a fault corrupts a result when something that leaves the three units
differs from the fault-free machine: a bank write, the flags and done chain
to lkb_seq, ``op_end`` to lkb_fmgr, the rows returned to the array or
lkb_seq, the tag residues to the array, or the host port. It is detected
when ``alarm_valid`` of lkb_fadd, lkb_resid or lkb_opmem rises no later than
lkb_fmgr's next commit decision. An alarm that names one chain while the
other chain has an operation in flight is not credited, because lkb_fmgr
then lets the other chain commit. The report gives the alarm sources of each
detected fault, with a count per source.

lkb_fadd runs as two copies in lockstep (``design.rst``). On the current RTL
the netlist has 168,212 faults in lkb_fadd, 135,060 after collapsing.
``make detect-fadd`` with ``DETECT_JOBS=3`` simulated the whole list in
8,484 s on eight cores shared with other long runs. It gives 99.12%, above
the 99% target: 2,133 detected (2,104 by lkb_fadd's own alarms and 29 by
lkb_resid), 19 missed, 45,756 with no effect and 87,152 alarm only. Every
miss lies after the copies' compare, on the registers that leave lkb_fadd
unchecked: ``done_chain`` (8) and ``done`` (5), which signal the end of an
operation, and the compare alarm register and
the held write request (4 and 2), whose stuck values drop a bank write
(``bank1_word0_ce`` or ``bank5_word0_ce``) with no alarm. The report prints
each miss with its cell, pin, stuck value and cycles.

The second copy is what makes lkb_fadd's own checks count. A single copy of
lkb_fadd was measured once, on an earlier RTL, on a random sample of 24,570
collapsed faults. It reached 39.63% with the checks of all three units
(1,325 of its 1,375 detections by lkb_resid) and 19.47% with its own alarms
alone.

CI runs ``make detect-sample``, 300 faults of each unit drawn with a fixed
seed, and fails if either misses the target or its fault-free machine does
not reproduce the trace. Both traces are recorded by the full-size top-level
model of ``test-top``, whose recorders write nothing unless a run names a
trace file. On the current RTL the PE sample has 61 faults that corrupt a
result and the lkb_fadd sample 6, and all of them are detected (the
``make ci`` run of "CI time").

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` across
the seven units by ``scripts/mutants.py``, each with its fault picked from a
fixed list of operators. The first draw took 30 lines, half of them in control
logic. These are deliberate test bugs: each is applied to a copy of ``rtl/``
and run against the test named in its row. A mutant counts as killed only
when the testbench reports a failure, a bound assertion stops the run or the
cycle watchdog fires. A build error or a wall-clock time-out is an error, and
an error fails ``make mutants``.

A row finds its line by its text wherever the line has moved. Some texts
occur more than once in a file (row 24's ``if (!rst_n || flush) begin``
heads five pipeline stages of lkb_res_stream), so every row also records the
nearest code line above and below its own, and of several lines with its
text the one with those neighbours is taken. A row that no single line
matches, or whose line is gone, fails ``make mutants-locate``, which every
mutant run waits for, so a row is never dropped or run on the wrong line
without notice. A row leaves the table only if it does not build or its line
is gone, and ``make mutants-draw`` then draws new rows until every unit has
its share again. Ids are never reused: the table keeps the next one in a
comment. The table holds 31 rows, 16 of them in control logic. Every unit
has its share (five rows each for lkb_regs and lkb_mmarray, four for the
others), and lkb_resid has one row more.

Every unit's share runs in CI. ``make mutants`` on the current RTL kills 30
of the 31 rows, each by a testbench check, a bound assertion or the cycle
watchdog, and row 29 survives and is waived, one of the two waivers that the
specification allows. That run, with the unit tests that the rows wait for,
took 37 minutes on three jobs of a shared machine and 48 minutes of CPU time.

Row 29's mutant makes step 83 name its result as the accumulator of its chain.
Step 84 does not read the accumulator and step 85 sets it as the product
does, so no output of lkb_seq_step changes. ``make formal`` proves this from
reset by k-induction with a stated invariant, in the formal build and at full
size (``dv/formal/seq_eqv.sby``, on a mutant copy that ``scripts/mutants.py
copy`` writes under ``build/``), but that proof is not part of CI. Its
negative control, a copy whose step 83 names TMP0 instead of TMP1, differs at
the ports within a few cycles of reset, and ``make formal`` fails if it ever
stops failing. eqy does not prove the row (``python3 scripts/mutants.py eqy
--ids 29``), because it partitions the design at the microcode word, which
differs.

Row 24 takes the flush away from the end stage of a read stream's tag check
in lkb_res_stream, so that a row in that stage would still deliver its end
result, and its RES_TAG alarm if it fails, after the flush.
``test-resid-smoke`` sends one row on ARR_B with its slot's words and one on
FADD_A with a wrong bit, flushes 0 to 8 cycles after each row, and checks
that no stream end result reaches the end check and no alarm comes out after
the clock edge that takes the flush. The wrong row must have raised RES_TAG
before the last flush, so the offsets cover every stage. The flush two
cycles after the row kills the mutant.

Checker mutants
~~~~~~~~~~~~~~~

``dv/mutants/checkers.tsv`` holds a second group of rows, of class
``checker``, which silence one alarm source each, so that every check is seen
to fail a test when it is gone. These rows are written by hand rather than
drawn, and their ids (c36 to c71) start with c, so that they can never meet
those of the drawn rows. ``scripts/mutants.py`` refuses either table if an id
occurs twice, takes the other group's form or names a row of the other class.
The checker rows are deliberate test bugs like the others, applied to a copy
of ``rtl/``, and they find their lines in the same way. They are not part of
the drawn rows or their shares, and ``make mutants-checkers`` runs them,
outside CI. A silenced check seldom lets a fault through, because a later
check usually catches it (the end check behind the PE checks, for example),
so a row's test must look at the alarm itself and not only at the result, and
most of them check which source raised the first alarm. Row c69 changes the
bound checker of lkb_opmem, whose bank-budget assertion ``test-opmem``
provokes on purpose.

A row's test is either a unit target whose fault probes check the alarm
source, or one test of a larger target, written as the target and the test.
``test-top-fault:csa_layers`` builds the reduced top-level model on the
mutant copy and runs that one test, and ``test-datapath-reduced:fault_tag``
runs one datapath test on its three seeds. Such a run is killed when the
verdict of any of its runs is a failure.

The carry-save trees of a PE have 15 checked layers: nine in the product tree,
whose last layer passes predicted parities to the register behind it, and
three each in the accumulate and high-part trees. Each of rows c36 to c50
turns off the group alarms of one layer of one tree. The top-level fault test
``csa_layers`` flips one sum bit of the first full-adder group of each of
these layers in PE 1 during a MODEXP. The next layer takes its input parity
from the flipped outputs, so only the layer's own check can name the fault.
Without it the per-pass residue catches the fault a few cycles later in the
product and accumulate trees, while in the high-part tree the faulted job
raises no other alarm and still ends with the correct result (below). The test
requires a retry, the correct result and a carry-save alarm of PE 1 as the
oldest entry of the error log.

=====  =================================================  ====================================  ==================================
Row    Alarm source                                       Test                                  Result
=====  =================================================  ====================================  ==================================
c36    Parity of product tree layer 0                     ``test-top-fault:csa_layers``         killed by testbench
c37    Parity of product tree layer 1                     ``test-top-fault:csa_layers``         killed by testbench
c38    Parity of product tree layer 2                     ``test-top-fault:csa_layers``         killed by testbench
c39    Parity of product tree layer 3                     ``test-top-fault:csa_layers``         killed by testbench
c40    Parity of product tree layer 4                     ``test-top-fault:csa_layers``         killed by testbench
c41    Parity of product tree layer 5                     ``test-top-fault:csa_layers``         killed by testbench
c42    Parity of product tree layer 6                     ``test-top-fault:csa_layers``         killed by testbench
c43    Parity of product tree layer 7                     ``test-top-fault:csa_layers``         killed by testbench
c44    Parity of product tree layer 8                     ``test-top-fault:csa_layers``         killed by testbench
c45    Parity of accumulate tree layer 0                  ``test-top-fault:csa_layers``         killed by testbench
c46    Parity of accumulate tree layer 1                  ``test-top-fault:csa_layers``         killed by testbench
c47    Parity of accumulate tree layer 2                  ``test-top-fault:csa_layers``         killed by testbench
c48    Parity of high-part tree layer 0                   ``test-top-fault:csa_layers``         killed by testbench
c49    Parity of high-part tree layer 1                   ``test-top-fault:csa_layers``         killed by testbench
c50    Parity of high-part tree layer 2                   ``test-top-fault:csa_layers``         killed by testbench
c51    Per-pass residue of the PE                         ``mmarray_smoke-reduced``             killed by testbench
c52    Fix-pass residue of the PE                         ``test-top-fault:fixpass_pe``         killed by testbench
c53    Duplicate of the quotient adder                    ``mmarray_smoke-reduced``             killed by testbench
c54    End check of a multiplication (A*B + Q*N = T*R)    ``test-resid-smoke``                  killed by testbench
c55    Residue prediction of a vector result              ``test-resid-smoke``                  killed by testbench
c56    Residue of a written word at the encoder           ``test-resid-smoke``                  killed by testbench
c57    Slot tag check of a read stream                    ``test-datapath-reduced:fault_tag``   killed by testbench
c58    Lockstep compare of lkb_fadd                       ``test-fadd-smoke``                   killed by assertion
c59    lkb_seq count of operations in flight, copy        ``test-seq``                          killed by testbench
c60    lkb_seq verification flags and their copies        ``test-top-fault:seq_issue``          killed by testbench
c61    lkb_seq flight records and their mirror            ``test-seq``                          killed by testbench
c62    lkb_seq prepared descriptor and step state         ``test-top-fault:seq_issue``          killed by assertion
c63    lkb_seq step counters and their copies             ``test-seq``                          killed by testbench
c64    lkb_seq microcode word and its twin                ``test-seq``                          killed by testbench
c65    lkb_seq step frame and its mirror                  ``test-top-fault:seq_frame``          killed by testbench
c66    lkb_seq exponent window decoders                   ``test-seq``                          killed by testbench
c67    SECDED of the lkb_seq job word                     ``test-seq``                          killed by testbench
c68    SECDED of the operand memory                       ``test-opmem``                        killed by testbench
c69    Bank budget of the operand memory (assertion)      ``test-opmem``                        killed by testbench
c70    Parity of the ring buffer                          ``mmarray_smoke-reduced``             killed by testbench
c71    Ring buffer control and its copies                 ``mmarray_smoke-reduced``             killed by testbench
=====  =================================================  ====================================  ==================================

``make mutants-checkers`` on the current RTL kills all 36 rows. It took 1 hour
22 minutes on three jobs of a shared machine (161 minutes of CPU time),
because nearly every row builds a reduced top-level or datapath model of its
own. On the RTL itself every test that the rows name passes: the four fault
tests (``make top-fault-run-csa_layers top-fault-run-seq_issue
top-fault-run-seq_frame top-fault-run-fixpass_pe``), ``mmarray_smoke-reduced``
and the unit tests that ``make mutants`` runs first.

Rows c37 to c43 and c45 to c47 fail ``csa_layers`` on its check of the oldest
error log entry, because without the layer's own check the first alarm of PE 1
comes from its per-pass residue (PE_PASS). Rows c48 to c50 fail it on a missing
error log entry. Without the layer check, the flip in each of the three
high-part layers raises no alarm at all, and the job still ends with the
correct result. We have not traced where the flipped bit is lost, so these
three rows show that the layer check fires, but not that a fault it alone
catches would corrupt a result. Row c56 fails the write path flip of
``test-resid-smoke``, which then sees no write alarm, and row c66 fails the
``upset-win`` case of ``test-seq``, which then sees no alarm at all. Row c58
is stopped by the bound assertion ``a_drop_alarms`` of lkb_fadd's hold
checker, because a write on which the two copies disagree is then held back
without a FADD alarm.

Rows c60 and c65 are killed at the top level. The upsets of ``test-seq`` do
not reach the verification flags of an operation in flight (row c60), and
every case of it passes with the frame alarm off (row c65, cause not
traced). ``test-top-fault:seq_issue`` flips the verification flag of a
multiplication in flight and kills row c60, because the job then ends in
VERIFY instead of being retried. ``test-top-fault:seq_frame`` flips each
frame register, expects the frame alarm and kills row c65.

Row c62 is killed by ``seq_issue`` as well, whose three flips of the
prepared descriptor each expect SEQ reason 10 in the error log. No case of
``test-seq`` flips the prepared descriptor. On row c62's copy the first two
flips leave no such entry, and the job of the destination flip ends with
FAULT. The third flips an opcode bit, so a NOP issues and lkb_seq's bound
assertion ``a_no_nop`` stops the run, which ``scripts/mutants.py`` records
as the kill.

Rows c63 and c64 are killed by eight cases of ``test-seq``. Without the
counter compare, the one step counter flip of its other cases (the doubling
counter's copy, ``upset-dbl``) is still caught later by the microcode
compare, and that case checks only the alarm source. The five ``flip-count``
cases flip one bit of the program counter, the doubling counter and the
window counter of the main copy, and of the table counter and the program
counter of the twin. The
three ``flip-ucode`` cases hold one bit of a microcode output wrong for one
cycle: the destination and the length of A at the twin's port, and the
destination at the main port. Each case waits for a cycle in which lkb_seq
runs and neither issues nor commits (see the known issues for why), and
expects exactly one SEQ alarm, with reason 1 for a counter and reason 8 for a
microcode word, followed by the rollback and the result that ``gen_cases.py``
computed with Python's ``pow``. On row c63's copy the microcode compare names
four of the counter flips instead, two of those jobs then end with FAULT, and
the flip of the twin's table counter raises no alarm at all. On row c64's copy
the two faults at the twin's port raise no alarm, and the descriptor compare
(reason 10) names the fault at the main port.

Coverage
--------

``make coverage`` runs the tests of ``make test``, ``make test-top-fault``
and ``make test-top-retry`` and every unit test again on coverage models, and
merges what they reached. ``make coverage-ci`` is its reduced form for CI: it
leaves out the full-size models (the top level of ``test-top``'s full-size
runs and ``test-datapath-full``) and runs one seed of the datapath tests. The
coverage models are built by the ordinary make rules in build folders of
their own (``build/cov-ci`` and ``build/cov-full``), so they never replace or
slow the ordinary models. ``dv/cov/coverage.mk`` puts ``dv/cov/bin/verilator``
first on ``PATH`` for a sub-make with ``BUILD`` set to that folder. The script
adds ``--coverage-line --coverage-user`` and the define ``LKB_COVERAGE`` to
every Verilator build, including the unit makefiles that call ``verilator``
by name, and wraps every built binary so that each run writes its own
database, ``covdata/<binary>-<test>-<pid>-<time>.dat`` next to the binary.
``scripts/cov_report.py`` merges all of them with ``verilator_coverage
--write`` and writes ``lines.txt``, ``bins.txt`` and the tables below into
the build folder's ``report``.

The report fails when there is no database at all, when a line of one cannot
be parsed, when the top-level runs wrote no bins, and whenever a hole has no
current reason: an uncovered point with no reason in ``dv/cov/lines.tsv``, a
reason there whose point is now covered or gone, a functional hole that no
line of ``dv/cov/bins.tsv`` explains, or a line of ``bins.tsv`` that explains
no hole. A change to the RTL that moves a point therefore fails the report
until its reason is moved as well. A reason that holds for one of the two
targets only starts with ``ci:`` or ``full:`` and is read by that target
alone. A single run that leaves no database is not detected, and its
coverage is simply missing from the merge.

Some unit testbenches end with ``exit()``, which skips the coverage write at
the end of Verilator's ``main``. In coverage builds their exit functions
(``lkb_dp_exit``, ``lkb_opmem_exit``, and libc's ``exit`` where a testbench
imports it) are replaced by ``dv/cov/lkb_cov_exit.cpp``, which writes the
database first. The top-level testbench exits that way only on a failure, so
a failing run adds nothing to the merge.

The figures below come from the run of ``make coverage-ci`` inside the cold
``make ci`` of "CI time", on the current RTL, with every unit test and every
top-level run passing (``seq_ckpt`` and ``sched_state`` included). The reasons of
``dv/cov/lines.tsv`` were checked against that run. ``make coverage`` at
full size was not run (see Run time).

Line coverage
~~~~~~~~~~~~~

Verilator places a line coverage point on every procedural block and on
every branch arm (each ``if``, ``else`` and case item, ``default``
included), and records the source lines that each point covers. Continuous
assignments and instances carry no point, so a module built only from them
(lkb_top, lkb_mmqadd, lkb_mmpe_csa_chk, lkb_res_add, lkb_ram_2048x39) has no
lines to cover. The report merges the points of every instance and every run
at one place, counts a source line as hit when a point that holds it ran,
and lists every point that never ran with its reason from
``dv/cov/lines.tsv``.

Over every module with lines, 1,410 of 1,462 lines (96.4%) and 697 of 713
points were hit. Three modules stay under the aim of 90%: lkb_mmcsa,
lkb_secded_enc and lkb_secded_dec lose only constant functions, which run at
elaboration and never in simulation. lkb_seq has 78 of its 81 lines (96.3%).
The arm it misses is the rollback with a failed verification held, which
cannot happen (below). Its microcode copy compare is reached by the
``flip-ucode`` cases of ``test-seq``, and the rollback with a lost checkpoint
by ``seq_ckpt``.

====================  =========  =====  =======  ==========  ======
Module                Lines hit  Lines  Percent  Points hit  Points
====================  =========  =====  =======  ==========  ======
lkb_axi_window.v      22         22     100.0%   10          10
lkb_axil_slave.v      7          7      100.0%   3           3
lkb_bank.v            9          9      100.0%   2           2
lkb_elog.v            31         31     100.0%   11          11
lkb_fadd.v            7          7      100.0%   6           6
lkb_fadd_core.v       38         38     100.0%   18          18
lkb_fadd_decode.v     63         63     100.0%   19          19
lkb_fadd_flags.v      20         20     100.0%   8           8
lkb_fadd_guard.v      17         17     100.0%   11          11
lkb_fadd_lane.v       23         23     100.0%   16          16
lkb_fadd_ninv.v       11         11     100.0%   3           3
lkb_fadd_out.v        46         46     100.0%   11          11
lkb_fadd_pend.v       11         11     100.0%   6           6
lkb_fadd_read.v       6          6      100.0%   2           2
lkb_fifo.v            9          9      100.0%   6           6
lkb_fmgr.v            105        105    100.0%   22          22
lkb_mask_copy.v       1          1      100.0%   1           1
lkb_mmalarm.v         34         34     100.0%   13          13
lkb_mmarray.v         15         15     100.0%   11          11
lkb_mmbypass.v        2          2      100.0%   2           2
lkb_mmcsa.v           1          25     4.0%     1           7
lkb_mmpe.v            46         46     100.0%   21          21
lkb_mmpe_acc.v        14         14     100.0%   6           6
lkb_mmpe_ctl.v        10         10     100.0%   2           2
lkb_mmpe_ctl_dup.v    10         10     100.0%   6           6
lkb_mmpe_res.v        43         43     100.0%   16          16
lkb_mmring.v          5          5      100.0%   5           5
lkb_mmsched.v         54         55     98.2%    29          30
lkb_mmstream.v        12         12     100.0%   3           3
lkb_opmem.v           75         75     100.0%   27          27
lkb_regs.v            67         67     100.0%   45          45
lkb_res_check.v       32         32     100.0%   14          14
lkb_res_secded_dec.v  11         11     100.0%   4           4
lkb_res_secded_enc.v  7          7      100.0%   4           4
lkb_res_stream.v      8          8      100.0%   6           6
lkb_res_tags.v        31         31     100.0%   13          13
lkb_res_vec.v         47         47     100.0%   20          20
lkb_resid.v           55         55     100.0%   24          24
lkb_secded_dec.v      0          7      0.0%     0           2
lkb_secded_enc.v      0          15     0.0%     0           4
lkb_seq.v             78         81     96.3%    35          36
lkb_seq_desc.v        77         78     98.7%    58          59
lkb_seq_exp.v         1          1      100.0%   1           1
lkb_seq_hold.v        1          1      100.0%   1           1
lkb_seq_len.v         8          8      100.0%   7           7
lkb_seq_mirror.v      2          2      100.0%   2           2
lkb_seq_step.v        70         70     100.0%   21          21
lkb_seq_twin.v        22         23     95.7%    14          15
lkb_seq_ucode.v       117        117    100.0%   116         116
lkb_seq_win.v         8          8      100.0%   8           8
lkb_sweep.v           21         21     100.0%   7           7
====================  =========  =====  =======  ==========  ======

The uncovered points and their reasons:

- ``lkb_mmcsa.v:27`` (block, lines 27-37): Constant function, called only for
  localparams at elaboration, so it never runs in simulation.
- ``lkb_mmcsa.v:34`` (block, line 34): Loop of the same constant function
  (count_at).
- ``lkb_mmcsa.v:41`` (block, lines 41-52): Constant function, called only for
  localparams at elaboration, so it never runs in simulation.
- ``lkb_mmcsa.v:48`` (block, lines 48-50): Loop of the same constant function
  (layers_for).
- ``lkb_mmcsa.v:57`` (block, lines 57-65): Constant function, called only for
  localparams at elaboration, so it never runs in simulation.
- ``lkb_mmcsa.v:64`` (block, line 64): Loop of the same constant function
  (groups_before).
- ``lkb_mmsched.v:649`` (case, line 649): Default arm of the complemented
  state copy, reached only by a flip of the copy itself to code 3, which no
  test makes (sched_state flips the state, not its copy).
- ``lkb_secded_dec.v:17`` (block, lines 17-24): Constant function, called only
  for localparams at elaboration, so it never runs in simulation.
- ``lkb_secded_dec.v:24`` (block, line 24): Loop of the same constant function
  (data_position).
- ``lkb_secded_enc.v:18`` (block, lines 18-25): Constant function, called only
  for the localparam masks at elaboration, so it never runs in simulation.
- ``lkb_secded_enc.v:25`` (block, line 25): Loop of the same constant function
  (data_position).
- ``lkb_secded_enc.v:34`` (block, lines 34-40): Constant function, called only
  for the localparam masks at elaboration, so it never runs in simulation.
- ``lkb_secded_enc.v:40`` (block, lines 40-42): Loop of the same constant
  function (check_mask).
- ``lkb_seq.v:600`` (elsif, lines 600-602): Unreachable by design (by
  reasoning, no probe): the failed verification is set only by the commit of
  the compare, which raises VERIFY in the same cycle, and lkb_fmgr aborts
  every event that holds a VERIFY, so no rollback follows it. The arm guards
  against a rollback asked for in error.
- ``lkb_seq_desc.v:130`` (case, line 130): Unreachable by design: slot ids
  stop at 62 (the K1 slot of q), and no operand code resolves to 63.
- ``lkb_seq_twin.v:140`` (case, line 140): Empty default arm: it holds no
  statement, and every control step code that reaches the case has an arm of
  its own.

Functional coverage
~~~~~~~~~~~~~~~~~~~

The covergroups are in ``dv/tb/lkb_coverage.svh``, compiled into coverage
builds only. The scoreboard samples the job bins at every completion with
status OK. A monitor (``dv/tb/lkb_cov_monitor.svh``, included in
``lkb_tb_top`` by coverage builds) samples the rest. It watches the two bus
ports and the unit interfaces that ``design.rst`` describes: ``job_start``,
``job_end``, ``op_issue`` with ``op_desc``, ``op_commit``, ``op_retry`` with
``retry_one``, ``dp_flush``, ``op_abort``, ``sweep_busy``, the lock and the
zeroize command, ``retired_mask``, the SEQ_E read port and the alarm inputs
of lkb_fmgr. Every cross is a plain cross. ``get_coverage()`` returns 0 under
Verilator and ``binsof`` is ignored, so the report reads the hits of every
bin from the merged database, and a bin with no hit is printed as a hole.

==================  ===========================================================
Covergroup          Bins
==================  ===========================================================
``cg_job``          Operation by length class (s = 1, 32, 33, 64, 127 and 128
                    words, other odd s, other even s), by whether NBITS fills
                    the top word, and by input A (0, 1, N-1, not below N in its
                    low s words, any other)
``cg_crt``          p below q, p above q
``cg_exp``          Operation by exponent length: EBITS against NBITS for
                    MODEXP, DBITS against PBITS for RSA_CRT, shorter, equal, 1
                    to 63 bits past, 64 past, more than 64 past (possible when
                    NBITS is not a multiple of 32, because the limit is 32·s +
                    64)
``cg_alarm``        Alarm source by job phase by multiplications in flight
                    (one or none, two)
``cg_retired``      Retired PEs at every job end, 0 to 4
``cg_queue``        Every JOB_SUBMIT response: accepted into an empty queue,
                    into a partly filled one, into its eighth entry, refused
                    while full, during the sweep, while locked
``cg_event``        Zeroize, lock and reset, idle or during a job
``cg_first``        An access (AWVALID, WVALID or ARVALID) on either port in
                    the first cycle after reset, after the reset sweep, after a
                    zeroize command, after the zeroize sweep, in the first
                    locked cycle and after the lock sweep
==================  ===========================================================

The monitor takes the phase of the running job from its operations. A job
starts in precompute. The window loop of MODEXP and RSA_CRT starts with the
first exponent row returned after the job's first MM, because RSA_CRT reads
the row of e at its start, before any MM. Garner starts with the first
operation of RSA_CRT after the loop that is not an MM, and the verification
with the first MM after Garner's PROD. From ``op_retry`` until the retried
operation commits, an alarm counts as one in a retry, whatever the phase.
MONTMUL's alarms all count as precompute, because its one MM is not told
apart from the MMs of its setup. The queue level is counted by the monitor
from accepted submissions and job starts, and it is zero during a sweep.

The hits of ``make coverage-ci``, summed over every run, follow. In the
alarm table each cell gives the hits with one or no multiplication in
flight, then with two. A zero is a hole, and every hole is listed with its
reason below. The locks seen count as during a job: lkb_top raises
``locked`` before the ``job_end`` of the aborted job, and the completion
record still carries the abort status.

==========  =======  ======  =======
Length      montmul  modexp  rsa_crt
==========  =======  ======  =======
words_1     4        7       4
words_32    0        0       0
words_33    0        0       0
words_64    0        0       0
words_127   0        0       0
words_128   0        0       0
other_odd   9        35      63
other_even  40       165     224
==========  =======  ======  =======

===========  =======  ======  =======
Input        montmul  modexp  rsa_crt
===========  =======  ======  =======
zero         5        1       3
one          2        2       4
n_minus_1    4        2       5
not_below_n  0        90      6
other        42       112     273
===========  =======  ======  =======

============  ======  =======
Exponent      modexp  rsa_crt
============  ======  =======
shorter       198     2
same          2       257
past_1_to_63  1       3
past_64       3       29
past_over_64  3       0
============  ======  =======

=======  ==========  ==============  ======  ============  =====
Source   precompute  exponentiation  garner  verification  retry
=======  ==========  ==============  ======  ============  =====
pe_csa   17/0        1/26            0/0     3/0           0/7
pe_reg   21/0        25/62           2/0     13/0          26/57
pe_qadd  0/0         0/0             0/0     0/0           0/0
pe_pass  4/0         1/34            0/0     0/0           1/14
ring     0/0         0/2             0/0     0/0           0/0
feed     0/0         0/2             0/0     0/0           0/0
fixbus   3/3         1/5             0/0     0/0           4/4
fadd     329/0       28/4            54/0    11/0          595/4
res_mul  2/0         1/33            0/0     1/0           0/11
res_tag  4/0         8/9             0/0     3/0           30/10
res_ctx  0/0         0/0             0/0     0/0           0/0
seq      13/2        21/8            2/0     12/0          14/2
ecc      0/0         0/2             0/0     0/0           0/0
arr_ctl  2/0         15/2            0/0     2/0           0/0
verify   0/0         0/0             0/0     6/0           0/0
=======  ==========  ==============  ======  ============  =====

==============================================  ====
Bin                                             Hits
==============================================  ====
cg_crt.cp_pq.p_above_q                          231
cg_crt.cp_pq.p_below_q                          60
cg_event.cp_during.idle                         330
cg_event.cp_during.in_job                       149
cg_event.cp_kind.lock                           51
cg_event.cp_kind.reset                          251
cg_event.cp_kind.zeroize                        177
cg_event.x_kind_during.lock_x_idle              0
cg_event.x_kind_during.lock_x_in_job            51
cg_event.x_kind_during.reset_x_idle             244
cg_event.x_kind_during.reset_x_in_job           7
cg_event.x_kind_during.zeroize_x_idle           86
cg_event.x_kind_during.zeroize_x_in_job         91
cg_first.cp_after.lock                          32
cg_first.cp_after.lock_sweep_end                41
cg_first.cp_after.reset_release                 159
cg_first.cp_after.reset_sweep_end               132
cg_first.cp_after.zeroize_command               2
cg_first.cp_after.zeroize_sweep_end             57
cg_first.cp_port.axi                            90
cg_first.cp_port.axil                           333
cg_first.x_after_port.lock_sweep_end_x_axi      38
cg_first.x_after_port.lock_sweep_end_x_axil     3
cg_first.x_after_port.lock_x_axi                2
cg_first.x_after_port.lock_x_axil               30
cg_first.x_after_port.reset_release_x_axi       6
cg_first.x_after_port.reset_release_x_axil      153
cg_first.x_after_port.reset_sweep_end_x_axi     5
cg_first.x_after_port.reset_sweep_end_x_axil    127
cg_first.x_after_port.zeroize_command_x_axi     1
cg_first.x_after_port.zeroize_command_x_axil    1
cg_first.x_after_port.zeroize_sweep_end_x_axi   38
cg_first.x_after_port.zeroize_sweep_end_x_axil  19
cg_queue.cp_submit.fills_last                   2
cg_queue.cp_submit.refused_full                 3
cg_queue.cp_submit.refused_locked               5
cg_queue.cp_submit.refused_sweep                686
cg_queue.cp_submit.to_empty                     751
cg_queue.cp_submit.to_partial                   41
cg_retired.cp_retired.none                      730
cg_retired.cp_retired.pe_1                      35
cg_retired.cp_retired.pe_2                      3
cg_retired.cp_retired.pe_3                      3
cg_retired.cp_retired.pe_4                      0
==============================================  ====

The reduced build has MAX_WORDS 16 and 4 PEs, so ``make coverage-ci``
reaches the length classes of 1 word and the other odd and even lengths up
to 16 words, and no class from 32 words up. Those holes carry a ``ci:``
reason, which ``make coverage`` does not read. Of its full-size runs,
``mul_target`` runs MONTMUL at 32, 64 and 128 words, ``rsa1024`` RSA_CRT at
32 words and ``rsa2048`` RSA_CRT at 64 words, and the classes of 33 and 127
words, MODEXP from 32 words up and RSA_CRT at 128 words are run only by
``test-top-perf``, which ``make coverage`` does not run. Because
``make coverage`` has not been run, its report and the reasons of its holes
are not written yet, and it fails until they are. The alarm, retirement and
first-cycle bins are reached by the fault and retry tests, which run in the
reduced build only.

The holes, grouped by reason (alarm bins as source/phase/flight):

- Missing test: the quotient adder check of a PE watches a combinational
  adder, and the fault injector flips registers only. Not written. (1):
  ``cg_alarm.cp_source.pe_qadd``
- Unreachable by design: no unit raises RES_CTX. The source code is defined in
  lkb_defs.vh and never driven. (1): ``cg_alarm.cp_source.res_ctx``
- Missing test: no fault test raises this source in this phase with this
  number of multiplications in flight. Not written. (40):
  ``arr_ctl/garner/one``, ``arr_ctl/precompute/two``, ``arr_ctl/retry/one``,
  ``arr_ctl/retry/two``, ``ecc/exponentiation/one``, ``ecc/garner/one``,
  ``ecc/precompute/one``, ``ecc/precompute/two``, ``ecc/retry/one``,
  ``ecc/retry/two``, ``ecc/verification/one``, ``fadd/precompute/two``,
  ``feed/exponentiation/one``, ``feed/garner/one``, ``feed/precompute/one``,
  ``feed/precompute/two``, ``feed/retry/one``, ``feed/retry/two``,
  ``feed/verification/one``, ``fixbus/garner/one``,
  ``fixbus/verification/one``, ``pe_csa/garner/one``,
  ``pe_csa/precompute/two``, ``pe_csa/retry/one``, ``pe_pass/garner/one``,
  ``pe_pass/precompute/two``, ``pe_pass/verification/one``,
  ``pe_reg/precompute/two``, ``res_mul/garner/one``,
  ``res_mul/precompute/two``, ``res_mul/retry/one``, ``res_tag/garner/one``,
  ``res_tag/precompute/two``, ``ring/exponentiation/one``,
  ``ring/garner/one``, ``ring/precompute/one``, ``ring/precompute/two``,
  ``ring/retry/one``, ``ring/retry/two``, ``ring/verification/one``
- Unreachable by design: Garner issues its vector operations and PROD with
  nothing in flight, and its one MM has no partner. (13):
  ``arr_ctl/garner/two``, ``ecc/garner/two``, ``fadd/garner/two``,
  ``feed/garner/two``, ``fixbus/garner/two``, ``pe_csa/garner/two``,
  ``pe_pass/garner/two``, ``pe_qadd/garner/two``, ``pe_reg/garner/two``,
  ``res_mul/garner/two``, ``res_tag/garner/two``, ``ring/garner/two``,
  ``seq/garner/two``
- Unreachable by design: the verification is one exponentiation in context N
  on chain 0, so one MM at most is in flight. (13):
  ``arr_ctl/verification/two``, ``ecc/verification/two``,
  ``fadd/verification/two``, ``feed/verification/two``,
  ``fixbus/verification/two``, ``pe_csa/verification/two``,
  ``pe_pass/verification/two``, ``pe_qadd/verification/two``,
  ``pe_reg/verification/two``, ``res_mul/verification/two``,
  ``res_tag/verification/two``, ``ring/verification/two``,
  ``seq/verification/two``
- Missing test: no test raises PE_QADD (see cg_alarm.cp_source.pe_qadd). Not
  written. (8): ``pe_qadd/exponentiation/one``,
  ``pe_qadd/exponentiation/two``, ``pe_qadd/garner/one``,
  ``pe_qadd/precompute/one``, ``pe_qadd/precompute/two``,
  ``pe_qadd/retry/one``, ``pe_qadd/retry/two``, ``pe_qadd/verification/one``
- Unreachable by design: no unit raises RES_CTX. (10):
  ``res_ctx/exponentiation/one``, ``res_ctx/exponentiation/two``,
  ``res_ctx/garner/one``, ``res_ctx/garner/two``, ``res_ctx/precompute/one``,
  ``res_ctx/precompute/two``, ``res_ctx/retry/one``, ``res_ctx/retry/two``,
  ``res_ctx/verification/one``, ``res_ctx/verification/two``
- Unreachable by design: VERIFY comes only from the compare at the end of the
  verification, a vector operation that issues with nothing else in flight and
  is never retried. (9): ``verify/exponentiation/one``,
  ``verify/exponentiation/two``, ``verify/garner/one``, ``verify/garner/two``,
  ``verify/precompute/one``, ``verify/precompute/two``, ``verify/retry/one``,
  ``verify/retry/two``, ``verify/verification/two``
- Unreachable by design: the only lock comes from an abort at the threshold,
  and lkb_top raises locked while the aborted job still runs, before its
  job_end. The completion record still carries the abort status. (1):
  ``cg_event.x_kind_during.lock/idle``
- Unreachable by specification: DBITS is at most PBITS + 64. (1):
  ``cg_exp.x_op_elen.rsa_crt/past_over_64``
- Full size only: the reduced build has MAX_WORDS 16. (20):
  ``cg_job.cp_len.words_127``, ``cg_job.cp_len.words_128``,
  ``cg_job.cp_len.words_32``, ``cg_job.cp_len.words_33``,
  ``cg_job.cp_len.words_64``, ``cg_job.x_op_len.modexp/words_127``,
  ``cg_job.x_op_len.modexp/words_128``, ``cg_job.x_op_len.modexp/words_32``,
  ``cg_job.x_op_len.modexp/words_33``, ``cg_job.x_op_len.modexp/words_64``,
  ``cg_job.x_op_len.montmul/words_127``,
  ``cg_job.x_op_len.montmul/words_128``, ``cg_job.x_op_len.montmul/words_32``,
  ``cg_job.x_op_len.montmul/words_33``, ``cg_job.x_op_len.montmul/words_64``,
  ``cg_job.x_op_len.rsa_crt/words_127``,
  ``cg_job.x_op_len.rsa_crt/words_128``, ``cg_job.x_op_len.rsa_crt/words_32``,
  ``cg_job.x_op_len.rsa_crt/words_33``, ``cg_job.x_op_len.rsa_crt/words_64``
- Unreachable by specification: MONTMUL takes A and B below N. (1):
  ``cg_job.x_op_input.montmul/not_below_n``
- Unreachable in the reduced build: lkb_fmgr retires at most NUM_PE - 1 PEs,
  three there, and a fourth failing PE aborts the job. The full-size model,
  where four can go, has no fault injector. (1):
  ``cg_retired.cp_retired.pe_4``

Tests written for the holes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests close holes of the report. Their expected
values come from the reference model, and each runs in the reduced build.

===================================  ==============================================
Test                                 What it does, and the holes it closes
===================================  ==============================================
``test-top`` ``exp_lengths``         MODEXP with EBITS equal to NBITS (160 and 97
                                     bits), RSA_CRT with DBITS set to the length of
                                     the longer of dp and dq of key 0064_a (30 bits,
                                     below PBITS = 32), and RSA_CRT blinded by 17
                                     and 63 bits (``modexp/same``,
                                     ``rsa_crt/shorter``, ``rsa_crt/past_1_to_63``)
``test-top`` ``first_cycle``         A zeroize command with a register read and a
                                     window read presented 0 to 5 cycles after the
                                     command's write, then eight rounds in which an
                                     abort at a threshold of one locks the engine
                                     while both ports run back to back. Every
                                     register read must be OKAY, every window read
                                     must return the words written before or zero,
                                     and the input words must be zero after each
                                     sweep (``zeroize_command`` on both ports,
                                     ``lock`` on the window port)
``test-top-fault`` ``retire_third``  Stuck operand bits in PEs 1, 2 and 3 in turn.
                                     Each is retired, every job ends OK, and jobs
                                     then run on PE 0 alone (``cg_retired`` with
                                     three PEs)
``test-top-fault`` ``seq_ckpt``      A carry-save flip in PE 1, and the oldest
                                     checkpoint of lkb_seq flipped (its parity, then
                                     a bit) while lkb_fmgr flushes for it. The job
                                     must end in FAULT with a SEQ entry of the
                                     checkpoint reason. It does so only at the
                                     progress limit (known issue)
``test-top-fault`` ``sched_state``   Chain 0's array scheduler flipped from its run
                                     state to the unused code 3, and then to idle,
                                     during an exponentiation multiplication. An
                                     ARR_CTL alarm must be logged and the job must
                                     end OK or in FAULT
===================================  ==============================================

The fault injector has two new targets for them, ``FI_SEQ_CKPT`` and
``FI_SCHED_STATE``. Both tests give up after 20,000 polls of ``CQ_HEAD0``
instead of waiting for the watchdog, so a job that never completes fails
them in about a minute. In ``first_cycle`` the window reads alone never met the first
locked cycle, in any of the eight rounds, and the window writes beside them
reach it (``lock/axi``).

Run time
~~~~~~~~

``make coverage-ci`` has been timed only inside the cold ``make ci`` of "CI
time".

``make coverage`` at full size was not run, because it could not finish in
the time there was. It adds the full-size top-level model and the flat
full-size datapath model, whose ordinary build is the project's longest and
runs outside CI.

Gate-level check
----------------

``make gate`` simulates the synthesized netlists in Icarus Verilog 13 with
the platform's own ASAP7 cell models (the RVT Verilog files and ``empty.v``
of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where they are) and
the SRAM model of ``rtl/models/``. Nothing is given an initial value, so every
flop and every SRAM word starts at X. The target runs outside CI. It needs the
netlists of ``make synth-pe`` and ``make synth-reduced`` and fails when one of
them is missing.

We first hold reset for 16 cycles with every other input at X. The flops that
are known at the end of that are the ones that reset sets, and we take them as
the control registers. From the first cycle after reset ends, any of them at X
fails the run. An unreset register such as the PE's fix-pass residue
accumulator (``fix_acc_reg``, cleared at the start of a fix pass) stays X
until it is loaded, so it is not in the set, and the flow prints how many
flops are. ``scripts/gate_xmon.py`` writes the monitor of every flop from the
netlist.

``make gate-pe`` replays one PE's port traffic on the PE netlist. The datapath
testbench of the reduced build is built again with a recorder bound to PE 1
(``dv/gate/lkb_gate_pe_rec.sv``), which writes the inputs and outputs of every
cycle to ``build/gate/pe-<test>.vec`` while the RTL test runs. A test that
fails in RTL gives no vectors. ``dv/gate/lkb_gate_pe_tb.v`` applies each row
after the falling edge and compares all 293 output bits with the recorded ones
just before the next rising edge, from the first row after the recorded reset
ends. An X counts as a mismatch. The tests are ``mm`` (with the fix pass),
``prod``, ``qloop`` and ``flush``. The fault tests are left out, because their
faults are forced inside the RTL PE, and so are ``mmlong`` and ``inflight``,
to keep the run time down.

``make gate-top`` runs the reduced top-level netlist under a plain Verilog
testbench (``dv/gate/lkb_gate_top_tb.v``) that drives the AXI4-Lite and AXI4
ports. After reset and the sweep it loads a 128-bit MONTMUL and a 96-bit
MODEXP with a 10-bit exponent over the window, submits each over AXI4-Lite,
checks the completion record (tag and status OK), reads the output region
and compares it word by word with the result in
``dv/tests/cases/gate_jobs.hex``. ``dv/tests/cases/gen_gate.py`` writes that
file with Python's ``pow`` and checks the exponentiation a second time by
square and multiply. At the end the error log must be empty and RETIRED zero.
Every output at X fails the run in any cycle after reset, the payload outputs
(data, ID, response, last) included, whether or not their VALID is high. A
run that has not finished after 20,000 cycles stops with a failure and its
summary (``+WATCHDOG=n`` sets another limit).

``scripts/gate_check.py`` gives the verdict. It fails on any compiler message
other than the three known lines about the specify paths of the sequential
cell models (timing is not simulated), on a log line it does not know, on a
missing summary, and on any mismatch, X or failed job. The monitor prints
every control flop the first time it is X (up to 400 of them), and the
verdict names them.

==================  =========================================  ============
Run                 Result                                     Run time
==================  =========================================  ============
``gate-pe``, mm     FAIL, 6,328 rows, no mismatch, late X      253 s
``gate-pe``, prod   FAIL, 1,223 rows, no mismatch, late X      34 s
``gate-pe``, qloop  FAIL, 505 rows, no mismatch, late X        34 s
``gate-pe``, flush  FAIL, 1,961 rows, no mismatch, late X      81 s
``gate-top``        PASS, 2 jobs, 6,208 cycles, no X           345 s
==================  =========================================  ============

The ``gate-pe`` rows are of the current RTL. In its PE netlist 1,344 of the
1,696 flops are known after reset, and in every replay X later reaches some
of them (Known issues), although no output differs from the RTL or is X. A
replay with one output bit of one recorded row flipped fails as it should.
The whole target took 4 minutes 36 seconds with ``make -j4``, the synthesis
not counted.

The ``gate-top`` row is of the current RTL. Both jobs (a 128-bit MONTMUL in
304 cycles and a 96-bit MODEXP in 3,657 cycles) completed with the results
of the reference model. No output was X after reset, and 22,304 of the
netlist's 26,759 flops were known after reset and none of them was X later,
in 6,208 cycles. The whole target took 404 s with the monitor and the
compile, after 538 s of ``make synth-reduced``, on eight cores that also ran
``make formal``.

Resets that the X check needs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reset register that loads in every cycle, valid or not, from a register
without a reset takes that register's X, in the netlist and in the RTL alike.
The RTL therefore resets every datapath register whose value reaches a reset
register or an output in every cycle (``design.rst``, Reset and sweep). Such
a source is found by tracing the input cone of a register that goes X, in a
flattened Yosys model of the RTL, back to the first register without a
reset. In the reduced top level they are:

- the read data and side fields of lkb_opmem (``rd_data_reg``,
  ``rd_side_reg``), which the stage registers of the seven read streams of
  lkb_resid take
- the destination slot of each schedule of the array (``dst_slot_reg``) and,
  through the ring check, the ring buffer's head word (``ring_head_reg``),
  which ``alarm_reg`` and ``alarm2_reg`` of the array take, and lkb_fmgr's
  ``stage_alarm2_reg`` after them
- the destination slot of the committing chain (``dst_slot_reg`` of
  lkb_resid), which ``commit_slot_d_reg`` takes
- the registers behind the AXI4 and AXI4-Lite outputs and the window's
  refusal checks (the storage of lkb_fifo, the window's burst row, ID,
  refusal and read pipeline registers, lkb_opmem's host read data and the
  AXI4-Lite holding registers), so that every output is known from reset on
  and the testbench can check the payload outputs in every cycle

None of these resets changes anything after reset.

``n_acc_reg`` of lkb_mmpe_res, the residue of N in the PE's fix-pass check,
is reset for another reason. The fix pass loads it with ``fix_clear_hi`` and
then accumulates into it, and the load ignores the old value. In the netlist
the load and the accumulation share one adder, so the old value still
reaches the gates of the next one, and the cell models do not mask it.
Without the reset an X from power-up never clears, and ``fix_mul_reg``, the
fix-pass check and then the reset error registers of the PE go X. The X is a
pessimism of the simulation of the shared adder, not a fault of the
hardware. The last run without this reset, on the reduced netlist of an
earlier RTL, lost ``s_axi_awready`` and ``s_axi_arready`` to X six cycles
after the end of the first fix pass.

The X check fails when a reset is missing. In a copy of the reduced netlist
of an earlier RTL (26,672 flops), not repeated on the current RTL, we removed
the reset of lkb_opmem's ``rd_side_reg`` (each of its 88 flops keeps its
value while ``rst_n`` is low, as a flop without reset does) and ran
``gate-top`` on it with ``+WATCHDOG=200``. The stage registers of the read
streams of lkb_resid (``s1_code``, ``s1_slot``, ``s2_tag`` and the others)
were X from cycle 23, the first cycle after reset, 22,065 of the 26,672
flops were known after reset, and ``scripts/gate_check.py`` failed the run
and named them. This is a deliberate test bug, applied to a copy of the
netlist in the build folder only, which saves a second synthesis.

Known issues
------------

Each line is a test that fails, a target that is missed, a feature that is
not built yet, or a weakness found by a probe or by reasoning.

- When PE errors of both chains arrive in one cycle, both are logged, but
  only the chain of the array's first record counts the failure towards its
  retry limit and the retirement rule. The other chain's operation is retried
  without its failure being counted (found by reasoning, no test).
- These alarms are not tied to one chain and still flush both
  multiplications in flight: SEQ, VERIFY, ARR_CTL other than the result word
  parity, lkb_fadd's guard, the copy compare of anything but the written
  data and a split of the held write, NINV, clash, ECC on lkb_fadd and
  exponent reads, a fix word with no fix pass, errors of a PE between passes
  on registers other than its operand words while both schedules run, and a
  retry that retires a PE.
  Both multiplications are issued again and overlap as before, so the cost
  stays near one multiplication: 143 cycles at s = 32 and 235 at s = 64 at
  the worst fault point (``test-datapath-full``, ``chainsrc``). That figure
  comes from a testbench stand-in for the ECC alarm with its chain tie
  cleared, not from each of these sources.
- The failing chain's multiplication runs to its end before its retry, so an
  early fault costs as much as a late one. The 4,095-cycle fallback for a dropped operation that never ends (review
  case C8) is covered by reasoning only.
- The campaign's digest leaves out the datapath units' state. Its shortcut
  rests on two successive matches after every operation in flight at the
  flip has committed, and on the 2.5% of converged runs that are carried to
  the end. A run shifted by an odd number of cycles never converges, because
  the phase bits stay in the digest, so it runs to the end.
- ``make detect-fadd`` misses 19 stuck-at faults of the whole list, all on
  registers after lkb_fadd's copy compare (``done``, ``done_chain``, the
  compare alarm register and the held write request), which no check
  watches. The harness credits neither an alarm that names one chain while
  the other chain has an operation in flight nor lkb_fmgr's own ``op_end``
  failure, so its figure is a lower bound.
- A compare alarm of lkb_fadd's two copies names word 0, not the word
  index. The alarm that names one chain when only the written data differs
  has no test with two multiplications in flight. A stuck input net ahead of
  both copies (a ``rd_data`` bit, for example) corrupts both alike and is
  seen only by lkb_resid.
- ``make detect-pe`` misses 40 stuck-at faults of the whole list (Detection
  coverage), most on the start and word count of the fix pass and on the
  mode decode of a pass start. The PE trace has no retired neighbour.
- ``make gate-pe`` fails on the current RTL (Gate-level check). The
  netlist's outputs equal the RTL's with no X, but X later reaches flops
  that reset had made known. The check names the chain bits of forwarded
  words (``op1_chain_reg``, ``m_op_chain``, ``err_op_chain``). The cause has
  not been traced.
- A double flip in lkb_seq's job word still ends the job with FAULT under its
  own tag and with its own slot cleared, although the complemented copy
  could let it recover. A prepared descriptor flipped in its own issue cycle
  goes out once and is flushed a cycle later. The cycle and multiplication
  counters are not protected (a flip gives a wrong cycle count only).
- The release-gating proofs of lkb_seq assume that lkb_fmgr never commits in
  the cycle of a retry or an abort, and that the slot clear is busy from the
  cycle after its request. Both are checked by assertions in every top-level
  test, not proved on lkb_fmgr and lkb_sweep. The proofs are about fault-free
  runs and say nothing about a flip inside lkb_seq.
- Found by reasoning, not run: lkb_seq takes a commit in the cycle in which
  its own flag check (``flags_bad``) fires, and that check also stops the
  verification failure of the commit. A flip of ``eq_reg`` from 0 to 1, or of
  ``fl_veri_reg[0]`` from 1 to 0, that lands exactly in the cycle the release
  CMP commits therefore lets the failed compare commit with only a SEQ alarm.
  If lkb_fmgr answers with a retry, the rollback returns to the checkpoint
  after the CMP, where the program is at its final step, and the slot opens
  with the expected count. The window is one cycle per job, so the recovery
  campaign is unlikely to hit it, and no fault test targets it.
- Before placement, two groups of paths outside the PE (in lkb_seq and into
  the array's second alarm record) have less margin than the PE's layout
  lost to wires, the clock tree and hold repair, and the top level is not
  laid out to show what its own wires cost (``doc/synthesis.rst``, Known
  issues). The PE's slack moves by about 200 ps between runs of nearly the
  same RTL, so the margin of one run is not reliable.
- The layout of one PE (``make pnr``) times ``rst_n`` like its ring inputs,
  at most 200 ps after the clock edge at the PE's port, while the top level's
  reset budget lets it reach the leaves of the reset tree up to 625 ps after
  the edge (``doc/synthesis.rst``, Constraints). The PE's reset paths are
  timed at that later arrival only before placement (``make synth-pe``).
- One PE synthesizes to about 62,000 cells (61,902, ``make synth-pe``), so
  the 32 PEs are about 2 million cells against the architecture's estimate
  of about 300,000 for the whole array. The kept checker of the product tree
  (28,024 cells) is larger than the tree it checks (12,675). lkb_fadd
  doubles with its second copy, from about 12,300 to 25,592 cells
  (``make synth-fadd``).
- The layout of one PE (``make pnr``, ``doc/synthesis.rst``) was run twice,
  neither time to a routed result, and both runs are of the PE before the
  reset of ``n_acc_reg``. The top level is not laid out, and hold is checked
  only in the PE's layout.
- The first A row of an operation arrives in exactly the cycle its first pass
  start is decoded. A longer read latency than ``LKB_RD_LAT`` = 3 would need a
  later first round, or raises ``ARR_CTL``.
- An operand word error that comes in the same cycle as an error of another
  register of the same PE, or bad operand words of both chains in one PE in
  one cycle, is not tied to a chain and flushes both multiplications while
  both schedules run. The chain bit beside an operand word has no parity of
  its own, so a flip of it together with a bad word in the same register
  ties that error to the wrong chain (two independent faults). No test
  places a bad fix-bus word and a bad operand word of the other chain in
  one PE in the same fix pass, so the operand checks that stay on in
  that case are covered by reasoning only.
- The PE's counter and word count copies do not report a flip while the
  counter is idle; the next pass reloads both.
- The valid flag predictions of the PE use the main pass counters, so a
  fault in those counters is reported by the counter compare as ARR_CTL,
  which names no PE, and not as PE_REG. A flip of the first operand valid
  flag raises a second PE_REG alarm a cycle later from the second stage, with
  the next word, so the error log holds two RETRY entries for one flip
  (``test-top-fault`` ``pe_valid_flip``). The job recovers.
- A link valid flag stuck at 0 in the last PE before the ring buffer is
  reported first as ARR_CTL by the array's ring checks, a cycle before the
  PE's flag check reports (seen in ``mmarray_smoke`` at the formal size, two
  PEs), so a permanent fault there does not retire that PE. The unit test
  therefore sticks the flag in PE 0.
- Link word 0 is checked by the PE that takes it, so a fault on the link
  wires between two active PEs names the receiving PE, as the accumulate
  tree's operand check does for the later words. The array's own copy of
  the fix-pass quotient (``qf_data_reg`` of lkb_mmarray) has no parity and
  is seen only by lkb_resid's end check.
- NINV has no residue prediction. A fault inside lkb_fadd on N' is caught by
  the copy compare. A write fault on N' after lkb_fadd's port is caught by
  the PRODNT that follows, which retries the PRODNT rather than the NINV, so
  the job aborts.
- The write-path residue covers data, not addresses. A flip of the write row,
  bank or word index inside lkb_fadd stops the write before it reaches
  lkb_opmem. After lkb_fadd's port (in lkb_opmem's bank select, for example)
  it is seen only by a later tag check, which ends in an abort rather than a
  recovery.
- MODEXP and the p and q contexts build R^2 mod N by about s + 83
  modular doublings each.
- lkb_seq issues one cycle after a commit, because issuing in the commit
  cycle would make the cycle count depend on the operand values.
- Mutant row 29 is waived. eqy cannot prove it equivalent because it
  partitions at the microcode word, and ABC pdr on lkb_seq_step as one
  partition from reset did not finish in 20 minutes. The proof that the row
  changes no output of lkb_seq_step (``make formal``, ``seq_eqv``) rests on a
  hand-written invariant and is not part of CI.
- Checker soundness is proved lemma by lemma (``make formal``,
  ``checkers.sby``). The composition into the end check, the parities of the
  partial-product rows and the six-stage depth of lkb_res_check's left side
  are argued from the RTL in the Formal section, not proved. No proof runs the
  PE, the array and lkb_resid together. The PE's output sum, sum of T' and fix
  total are proved as shape lemmas and joined to the one-layer lemma by hand,
  because the direct statements do not finish.
- ``reach_verify`` searches one legal MONTMUL with its other inputs held
  (Formal), so it shows that the harness reaches a failed verification for
  that job, not for every kind of job.
- The all-ones pair in ``res_pair_zero`` of lkb_mmpe_res can never reach the
  fix check, and ``pe_res_fix_flag`` stays proved with that term removed.
  With it removed, ``pe_res_pass`` fails at step 2, but only because the
  harness checks a pass whose output sum was never written and still holds
  its unreset value of all ones. The PE checks a pass only after its output
  words, and five layers never give all ones, so a stuck-at-0 fault on the
  term is very likely invisible to every test. That last step is argued, not
  proved.
- The netlist check treats a kept module's inputs as live, so a constant
  driven into it from the parent is not seen, and it shows that both copies
  of a pair exist, not that their compare reads them.
- The full-size top model verilates the PE as a library, which testbench code
  cannot reach into, so it has no fault injector and the fault tests run in
  the reduced build. The full-size datapath model stays flat for the same
  reason. It is the longest build, so ``test-datapath-full`` runs outside CI.
- ``make coverage`` (full size) has not been run, and ``make coverage-ci``
  has been timed only as a part of ``make ci``.
- A line coverage point with a missing test, not written: the default arm of
  lkb_mmsched's complemented state copy, reached only by a flip of the copy
  to its unused code. The rollback of lkb_seq while a failed verification is
  held is left uncovered as unreachable, by reasoning with no probe. The
  functional holes marked "Missing test" under Coverage have no test either.
- Design review rows without a test: 11 (no layout times the SRAM path,
  because only one PE is laid out), C8 (the 4,095-cycle fallback for a
  dropped operation that never ends, by reasoning) and L4 of the review of
  the lockstep copy (a stuck input net ahead of both copies of lkb_fadd,
  left to the checks outside the unit, by reasoning).
- The ``csa_layers`` flip in each of the three high-part tree layers changes
  no result. With the layer check off (checker mutant rows c48 to c50) it raises
  no alarm and the job ends correct, so those rows show only that the layer
  check fires on the flip. No test has a fault that the high-part layer
  checks alone catch and that would corrupt a result, and where the flipped
  bit is lost has not been traced.
- A flip of a step counter of lkb_seq's main copy in the cycle of an issue is
  saved in that operation's checkpoint with a fresh parity. The counter
  compare raises SEQ reason 1, but the rollback restores the flipped value
  into both copies, which then agree, and the job goes on from the wrong step.
  The two ``issue-flip-pc`` cases of ``test-seq`` flip bit 0 of the program
  counter at an issue of ``crt_4w`` with nothing in flight and expect the
  rollback to recover. Both fail on both seeds, one job ending with VERIFY and
  the other with FAULT, with the output cleared and never released.
  ``test-seq`` reports them as known issues and does not count them as
  failures, but it fails on a known case that opens the output or ends any
  other way. A probe on a copy of the testbench (not committed) made the same
  flip at two more issues, which ended with VERIFY, and flipped bit 4 of the
  window counter at four issues, of which three recovered and one ended with
  VERIFY. By reading lkb_seq_step, a commit that leaves nothing in flight
  saves the next step state in the same way, and the frame registers are saved
  with the counters, so flips there in those cycles should behave alike. The
  ``flip-count`` cases therefore flip only in cycles with no issue or commit.
- ``test-top-fault`` ``seq_ckpt`` passes only through the progress limit of
  lkb_fmgr. When the oldest checkpoint of lkb_seq has lost its parity (or a
  bit) by the time lkb_fmgr answers a PE alarm with a rollback, lkb_seq
  raises one SEQ alarm at the rollback with the checkpoint reason, and then
  no further alarm, issue, retry or abort follows. The job ends in FAULT
  with no release only when the progress limit runs out, 8,191 cycles later
  (10,410 cycles after its start instead of about 2,000). Why the job stops
  there has not been traced. Case for a designer: MODEXP with a random
  128-bit modulus and a 64-bit exponent, seed 1, a flip of sum bit 5 in
  layer 2 of PE 1's product tree after 60 checked cycles, and ``ck0_par_reg``
  of ``lkb_seq_step`` flipped in the first cycle in which lkb_fmgr is in its
  flush state. The PE alarm comes at cycle 4225 and the SEQ alarm at cycle
  4233. Expected: the abort right after the SEQ alarm.

Formal
------

``make formal`` runs SymbiYosys on four harnesses under ``dv/formal/`` and
prints one line per property with its engine, its result ("proved, unbounded",
or "reached" for a reachability task) and its run time. A bounded pass, an
undecided or timed-out proof and a task without a readable result all fail the
target. Every task runs in an sby call of its own, ``FORMAL_JOBS`` at a time
and each under a limit of ``FORMAL_TIMEOUT`` seconds (3,600 unless set). We do
not hand sby several tasks at once because this version keeps a job slot for
every task that fails and then hangs once no slot is left. ``make formal-ci``
runs the release-gating proofs and the checker lemmas that finish in a few
minutes, and runs inside ``make ci`` ("CI time"). Each harness keeps
its unit whole and drives every port from free inputs, constrained only by the
handshake the neighbouring unit follows. The properties live in a module bound
into the unit, with the history registers they need, so every property is one
expression. The same modules, with ``FORMAL`` undefined, state them as
concurrent SVA: those of lkb_seq in ``rtl/checkers/lkb_formal_mirror_chk.sv``,
those of the PE in ``lkb_formal_pe_chk.sv`` and those of lkb_resid in
``lkb_formal_res_chk.sv``, and every top-level test runs them.
``make formal-sva`` also binds the lkb_regs and lkb_seq properties into the
``test-regs`` and ``test-seq`` testbenches, where both pass on seed 1 (30,152
checks and 98 cases in the run below). The reduced top-level tests of ``test-top`` and
``test-top-retry`` pass with these checkers bound in.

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

Release gating
~~~~~~~~~~~~~~

lkb_seq is proved in the formal build (``LKB_NUM_PE=2``, ``LKB_MAX_WORDS=2``)
with the datapath, lkb_fmgr and the slot clear replaced by free inputs,
``retry_one`` and ``commit_chain`` included, so the retry of one chain is
covered. A checker module keeps the fault manager's view of the job: the
operations in flight and whether each is a CMP (taken from ``op_desc`` at
issue, where the next issue after a retry of one chain is the same operation
again), the flag of the last result reported since the last issue, and the
history of the job (commits, the result of the last one, a failed compare, an
opening, a clear and a stop). A commit counts only while no alarm of lkb_seq
is pending, because lkb_seq drops a commit that meets its own alarm and issues
that operation again after the rollback. This is how a commit in the cycle a
sequencer alarm is raised is covered, without an assumption that no such
commit comes.

==================  ==========================================================
Property            Meaning
==================  ==========================================================
``open_verified``   ``slot_open`` only when the last committed operation was a
                    CMP whose result compared equal
``open_no_fail``    ``slot_open`` never after a failed compare in the same job
``open_count``      ``slot_open`` only with the number of commits equal to the
                    expected count from lkb_seq_len
``fail_status``     A job with a failed compare completes with VERIFY, or with
                    CANCEL when a stop ended it
``fail_cleared``    A completion other than OK follows a finished slot clear of
                    this job and no opening, unless a stop ended it
``ok_opened``       A completion with OK follows an opening, no clear and no
                    failed compare
==================  ==========================================================

An ending by ``stop`` (zeroize or lock) is excluded from the clear, because
the sweep that follows clears every bank. The properties are proved by
k-induction at depth 3 together with four invariants
(``dv/formal/lkb_seq_inv.sv``), which each task proves as well:

- every held word is a code word, and every mirrored or complemented copy
  (job word, flight records, counts in flight, verification flags and the
  compare flag, descriptor parities) agrees with its original;
- while lkb_seq runs, the checker's count of operations in flight, its CMP
  flags, its pending repeat and its result flag equal lkb_seq's own, a
  waiting descriptor is the current step's, and the checker has nothing in
  flight in the idle, check, open and ending states;
- the state, status and job history agree: a failed compare holds lkb_seq in
  HALT or an ending, the status is OK until an ending, the clear has run in
  the second cycle of ``S_CLRW``, and the commit count equals lkb_seq's count
  from ``S_PREP`` to ``S_OPEN``, where it equals the expected count;
- the program counter, the return address and both checkpoints stay inside
  the microcode, no return address is a final step, and at a final step
  (80 or 113) either the release CMP is alone in flight or nothing is and the
  last commit was a passed CMP, and the same holds of a checkpoint at a final
  step.

The microcode table becomes a ROM in Yosys, whose contents induction would
leave free, so the script maps it to logic (``memory_map``) before the proof.
Two assumptions remain, and the top-level tests check both as assertions in
``lkb_formal_mirror_chk`` in every run (``test-top``, ``test-top-retry``,
``test-top-fault``):

============================================  ====================================
Assumption                                    Checked in simulation by
============================================  ====================================
lkb_fmgr never commits in a cycle with a      ``a_one_decision``
retry or an abort
The slot clear is busy from the cycle after   ``a_clear_starts`` (in lkb_top a
its request, for as long as it chooses        sweep takes the clear over instead)
============================================  ====================================

Reachability tasks show that the harness is not over-constrained.
``reach_open`` finds an opening, searched without retries, aborts, stops or
stalls to keep it short. ``reach_verify`` finds a completion with VERIFY after
a failed release compare, at step 32. Its search is narrowed to one job, so
that the bounded search reaches that depth:

- the descriptor is fixed to a legal MONTMUL of 64 bits, the shortest program
  with a compare (ten operations);
- reset stays off after the first cycle, the job request, ``arr_ready`` and
  ``fadd_ready`` stay high, and ``stop``, ``op_abort``, ``sweep_busy``,
  ``retry_one``, ``commit_chain`` and ``rd_valid`` stay low, none of which a
  MONTMUL needs;
- every compare comes out unequal (``flag_eq``, ``flag_lt`` and ``flag_neg``
  low).

A trace under narrower inputs is still a trace of the harness, so these
assumptions can only make the search miss a completion, never invent one. The
commit, the retry, ``fadd_done`` and the end of the slot clear stay free.
Without these limits the search reaches only about step 23 in 50 minutes,
and with the descriptor fixed alone it does not get past step 26 in 9
minutes. Both tasks are written as assertions that are expected to fail,
because this version of yosys-witness cannot turn abc's counterexample into
a trace (``aigsmt none``). ``reach_open`` searches to
depth 60 and ``reach_verify`` to depth 40, and either fails ``make formal`` if
its target is not reached.

Checker soundness
~~~~~~~~~~~~~~~~~

A proof that no parity or residue check of the PE alarms on a fault-free run
would need the solver to reason through the two 32x32 multipliers of the
product stage, and that is out of reach. So we split it. Every lemma below
holds for all inputs, with the operand parities of a tree taken as right, and
is proved by k-induction in ``dv/formal/checkers.sby``:

==========================  ====================================================
Property                    Meaning
==========================  ====================================================
``layer_quiet_W``           A 3:2 group of width W (65, 38 and 35, the product,
                            accumulate and high trees) never raises its layer
                            alarm
``layer_exact_W``           When the group's three inputs add up to less than
                            2^W, its sum and carry add up to exactly that, and
                            the predicted parities of both outputs equal their
                            real parities
``layer_exact_65_last``     The same for the last layer of the product tree,
                            which passes predicted parities on instead of
                            checking them
``acc_quiet``               lkb_mmpe_acc as a whole: neither the accumulate nor
                            the high tree ever alarms, for every input value
``acc_parity``              The four output parities of lkb_mmpe_acc equal the
                            real parities of its outputs
``delay_quiet``             The fix-pass delay line never raises its parity
                            alarm
``qadd_agree``              lkb_mmqadd equals the quotient adder of lkb_mmpe
``res_add``                 lkb_res_add gives a + b modulo 2^16-1
``res_fold``                A 16x16 product folded by lkb_res_add is the product
                            modulo 2^16-1
``res_sums``                The quotient, write-row and encoded-row sums of
                            lkb_res_check equal the sums of their inputs modulo
                            2^16-1
``res_settle``              The left side of the end check is taken only after
                            its operands have held still for its six pipeline
                            stages
``res_decide``              A settled end check of an array operation fails
                            exactly when the write residue and the left side
                            differ modulo 2^16-1
``pe_res_in``               The residue of an input word, kept in carry-save
                            form, equals the word modulo 2^16-1
``pe_res_in_sum``           The running sum of the input words and its snapshot
                            at the last word equal the sums of their parts
                            modulo 2^16-1
``pe_res_out_shape``        The running sum of the output words is exactly the
                            five 3:2 layers of lkb_mmpe_res over the previous
                            sum and the link word
``pe_res_delta``            The expected change of a pass equals the folded
                            products less the quotient residue, stage by stage
``pe_res_pass``             The pass check alarms exactly when the output
                            residue differs from the input residue plus the
                            change
``pe_res_fix_n``            In the fix pass, \|N\| from the bus words and
                            \|q_f\| from the multiplier registers are right
                            modulo 2^16-1
``pe_res_fix_acc_shape``    The fix pass's sum of T' starts at zero and is the
                            five layers over the previous sum and the link word
``pe_res_fix_last_shape``   The total of T' adds the last word, still in the
                            link register, by the same five layers
``pe_res_fix_total_shape``  The fix check's total is that total less the two
                            halves of \|q_f\|·\|N\| and of the input sum, one
                            complementing layer each
``pe_res_fix_flag``         The fix check alarms exactly when its total is not
                            zero modulo 2^16-1
``pe_res_layer``            One 3:2 layer modulo 2^16-1, its carry rotated into
                            bit 0, keeps the residue of its three inputs, for
                            all inputs
``pe_res_reduce``           The reduction by folding 16-bit digits, which the PE
                            lemmas use in place of a remainder, equals the
                            remainder modulo 2^16-1
==========================  ====================================================

The pieces compose as follows. A partial-product row of the PE is the word B
or Ñ shifted and masked by one bit of a_i or q_i, so its parity is that bit
times the word's parity, which is the parity the PE gives the row. The 64
rows add up to a_i·B + q_i·Ñ < 2^65, and the accumulate and high trees
receive operands whose widths alone keep their totals below 2^38 and 2^35. A
layer whose inputs fit keeps their total exactly (``layer_exact``), so by
induction over the layers every layer of every tree fits, no carry bit is
lost, every predicted parity is right and no group alarms
(``layer_quiet``), and the registers behind the trees receive right
parities. The quotient adders agree (``qadd_agree``). The trees therefore
compute T_(i+1) exactly, and the recurrence of ``design.rst`` holds word for
word. Every residue in the PE and in lkb_resid is then a sum of 16-bit
halves, and 2^16 is 1 modulo 2^16-1, so a word's residue is its value modulo
2^16-1. The residue adders are exact (``res_add`` and the PE lemmas below), a
folded product is the product of the residues (``res_fold``), and
multiplication respects congruence, so the left side formed after settling
(``res_settle``) is \|A\|·\|B\| + (\|Q\|·\|N'\| + \|q_f\|)·\|N\| modulo
2^16-1, and the sums of the write stream give \|T'\| (``res_sums``). The
array's identity 2^64·A·B + (Q·N' + 2^(32m)·q_f)·N = T'·2^(32m+64) reduces to
equality of those two residues, so the check passes (``res_decide``). The
same argument with the per-pass identity gives ``pe_res_pass`` and the fix
check. What is not proved is the composition itself: no proof runs
the PE, lkb_resid and the array together, the row parities above are read
from the RTL, and the six-stage depth of the left side is read from
lkb_res_check. Stated directly on lkb_res_check, the left side modulo
2^16-1 with the multipliers inside did not finish in ten minutes with
bitwuzla, which is why it is split into ``res_settle`` and ``res_fold``.

The PE's word sums are split the same way. Stated directly, a running sum
against plain arithmetic (the output sum, the sum of T' and the fix total) was
left undecided by bitwuzla after 30 minutes. The output sum
alone was still undecided after 8 minutes with bitwuzla and after 2 minutes
with yices or abc pdr. Five carry-save layers that start
from a free pair are, for the solver, two different adder trees to be shown
equal. The parts that do finish keep their direct statement (``pe_res_in``,
``pe_res_in_sum``, ``pe_res_fix_n`` and ``pe_res_fix_flag``). For the others
the harness writes the layers of lkb_mmpe_res out again (``layer``,
``word_into`` and ``pair_sub`` in ``dv/formal/lkb_pe_res_fv.sv``), and the
``_shape`` tasks prove that each register or total is exactly those layers
over its operands. ``pe_res_layer`` proves that one layer keeps the residue.
The direct statements then follow by hand. Five layers over a pair p and a
word with sum s and carry c give \|p\| + s_lo + s_hi + c_lo + c_hi + c_32,
which is \|p\| + s + c modulo 2^16-1 because 2^16 is 1. A complementing
layer adds ~y = 2^16-1-y for a 16-bit digit y, which is -y. So the input and
output word residues are the conjunction of ``pe_res_in``,
``pe_res_in_sum``, ``pe_res_out_shape`` and ``pe_res_layer``, and the fix
check is the conjunction of the five ``pe_res_fix`` tasks and
``pe_res_layer``, each through this short argument and not through the
solver. A shape lemma fails on any change to the layers of lkb_mmpe_res, even
one that keeps the residues, and then has to be written again.

The table gives a run of ``make formal`` on the current RTL with
``FORMAL_JOBS=4``, on eight cores that also ran one gate-level simulation.
Every task was decided and the target passed in 330 s of wall time,
``formal-sva`` included. A task's run time is sby's elapsed time for its own
call, front end included. A reachability task passes when its target is
reached within the bound, and the step is the first at which it is.

==========================  ========  ===============  =========  ================  ========
Task                        File      Engine           Depth      Result            Run time
==========================  ========  ===============  =========  ================  ========
``jq_level``                regs      abc pdr          unbounded  proved            0 s
``jq_response``             regs      abc pdr          unbounded  proved            0 s
``jq_order``                regs      smtbmc yices     unbounded  proved            0 s
``jq_stays``                regs      abc pdr          unbounded  proved            0 s
``jq_no_phantom``           regs      abc pdr          unbounded  proved            0 s
``cq_level``                regs      abc pdr          unbounded  proved            0 s
``cq_start_room``           regs      abc pdr          unbounded  proved            0 s
``cq_no_loss``              regs      abc pdr          unbounded  proved            0 s
``cq_order``                regs      smtbmc yices     unbounded  proved            0 s
``open_verified``           seq       smtbmc yices     unbounded  proved            9 s
``open_no_fail``            seq       smtbmc yices     unbounded  proved            8 s
``open_count``              seq       smtbmc yices     unbounded  proved            13 s
``fail_status``             seq       smtbmc yices     unbounded  proved            20 s
``fail_cleared``            seq       smtbmc yices     unbounded  proved            9 s
``ok_opened``               seq       smtbmc yices     unbounded  proved            9 s
``reach_open``              seq       abc bmc3         bound 60   reached, step 30  32 s
``reach_verify``            seq       abc bmc3         bound 40   reached, step 32  39 s
``layer_quiet_65``          checkers  smtbmc bitwuzla  unbounded  proved            5 s
``layer_exact_65``          checkers  smtbmc bitwuzla  unbounded  proved            1 s
``layer_exact_65_last``     checkers  smtbmc bitwuzla  unbounded  proved            9 s
``layer_quiet_38``          checkers  smtbmc bitwuzla  unbounded  proved            1 s
``layer_exact_38``          checkers  smtbmc bitwuzla  unbounded  proved            0 s
``layer_quiet_35``          checkers  smtbmc bitwuzla  unbounded  proved            1 s
``layer_exact_35``          checkers  smtbmc bitwuzla  unbounded  proved            0 s
``acc_quiet``               checkers  smtbmc bitwuzla  unbounded  proved            17 s
``acc_parity``              checkers  smtbmc bitwuzla  unbounded  proved            2 s
``delay_quiet``             checkers  smtbmc bitwuzla  unbounded  proved            1 s
``qadd_agree``              checkers  smtbmc bitwuzla  unbounded  proved            0 s
``res_add``                 checkers  smtbmc bitwuzla  unbounded  proved            0 s
``res_fold``                checkers  smtbmc bitwuzla  unbounded  proved            12 s
``res_sums``                checkers  smtbmc bitwuzla  unbounded  proved            0 s
``res_settle``              checkers  smtbmc bitwuzla  unbounded  proved            0 s
``res_decide``              checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_in``               checkers  smtbmc bitwuzla  unbounded  proved            15 s
``pe_res_in_sum``           checkers  smtbmc bitwuzla  unbounded  proved            16 s
``pe_res_out_shape``        checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_delta``            checkers  smtbmc bitwuzla  unbounded  proved            2 s
``pe_res_pass``             checkers  smtbmc bitwuzla  unbounded  proved            118 s
``pe_res_fix_n``            checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_fix_acc_shape``    checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_fix_last_shape``   checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_fix_total_shape``  checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_fix_flag``         checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_layer``            checkers  smtbmc bitwuzla  unbounded  proved            0 s
``pe_res_reduce``           checkers  smtbmc bitwuzla  unbounded  proved            20 s
``prove``                   seq_eqv   smtbmc yices     unbounded  proved            41 s
``prove_full``              seq_eqv   smtbmc yices     unbounded  proved            40 s
``negative``                seq_eqv   abc bmc3         bound 20   reached, step 5   13 s
==========================  ========  ===============  =========  ================  ========

The third harness, ``seq_eqv``, shows that mutant row 29 changes no output
of lkb_seq_step. It is a miter of lkb_seq_step against a copy with the
mutant applied and its modules renamed (``scripts/mutants.py copy`` writes it
under ``build/``), held in reset in the first cycle and free after that. It
asserts equal outputs and an invariant written by hand: the two copies agree
except for the accumulator choice of the setup's chain while pc is 84 or 85.
Task ``prove`` (formal build) and ``prove_full`` (full size) pass by
k-induction at depth 4, so the result is unbounded. Task ``negative`` runs
the same miter on a control copy whose step 83 names TMP0 instead of TMP1,
and it must find an output difference, which abc bmc3 does at step 5.

Planted faults show that the checks can fail. Each was applied to a copy of
``rtl/`` and run once by hand. With ``slot_open`` also asserted in
``S_ISSUE``, ``open_verified`` is not proved. Without the
``(x & y & z)`` term of a group's tester, ``layer_quiet_65`` fails at step 2.
With the carry input of lkb_mmqadd dropped, ``qadd_agree`` fails, and without
the end-around carry of lkb_res_add, ``res_add`` fails. With the settle count
of lkb_res_check at 5 instead of 6, ``res_settle`` fails. On a copy of
lkb_regs without the full check on submission, ``jq_response`` fails, and
with the FIFO head read one entry late ``jq_order`` and ``cq_order`` are left
undecided, which ``make formal`` reports as a failure.

The PE residue tasks and ``reach_verify`` are checked with planted faults
as well. Each fault below is a
deliberate test bug, applied to a copy of ``rtl/`` (the last one to a copy of
the harness) and run once with sby on the committed ``.sby`` files. None of
them is part of the product.

=================================================  ==========================  ===========================
Planted fault                                      Task                        Result
=================================================  ==========================  ===========================
The last layer of ``res_word_into`` adds 0         ``pe_res_in``,              fails at step 2 (each)
instead of carry bit 32                            ``pe_res_out_shape``,
                                                   ``pe_res_fix_acc_shape``,
                                                   ``pe_res_fix_last_shape``
The fix total subtracts the low half of the        ``pe_res_fix_total_shape``  fails at step 2
input sum twice
``res_pair_zero`` without the zero pair            ``pe_res_fix_flag``         fails at step 2
\|q_f\| takes the low half of q_i twice            ``pe_res_fix_n``            fails at step 2
The input sum starts from zero instead of the      ``pe_res_in_sum``           induction fails, unproved
first word
The harness's ``layer`` without the rotation of    ``pe_res_layer``            fails at step 2
its carry
The rollback after a failed verification ends      ``reach_verify``            not reached within depth 40
with FAULT instead of VERIFY
=================================================  ==========================  ===========================

``res_pair_zero`` without the all-ones pair leaves ``pe_res_fix_flag``
proved. A layer's sum and carry are both all ones
only when its three inputs are, and the layer that ends the sum of T' adds
a digit of 0 or 1, so the fix total can never be the all-ones pair (see
Known issues for the pass check).
