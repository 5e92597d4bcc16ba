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

``make ci`` runs four targets side by side under ``make -j``, with the two
full-size models started first because they take longest to build.
``.ci/run`` installs the packages and then calls it. From a clean clone on
eight cores it took 8 minutes 29 seconds (63 minutes of CPU time).

==============  ==============================================================
Target          What it does
==============  ==============================================================
``lint``        Verilator ``-Wall`` and slang on the full, reduced and formal
                builds. There are no waivers.
``elab``        Yosys reads each build (the SRAM macro as a black box from its
                Liberty view) and fails on a latch, a logic loop, an undriven
                or a multiply driven net.
``test``        Every unit and top-level test target below.
``mutants``     The mutant rows of every unit (all seven units' tests pass).
==============  ==============================================================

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
                               NUM_PE 32 and 2.
``test-seq``                   lkb_seq against a behavioural datapath: MONTMUL, MODEXP
                               and RSA_CRT at one to eight words, checked against
                               Python's ``pow`` (``dv/unit/seq/gen_cases.py``), with
                               retry, retry of one chain of a pair, abort, stop,
                               invalid descriptors and injected upsets of the
                               duplicated state, the flight records and HALT at a
                               retry and at an abort. Every issued operation is
                               checked against the working-slot rule of
                               ``design.rst``.
``test-fadd-smoke``,           Every lkb_fadd opcode and the lkb_resid tag and
``test-resid-smoke``           end checks on directed and random cases, stuck bits
                               in one copy of lkb_fadd and a flip of its phase bit.
``mmarray_smoke``              lkb_mmarray alone at the reduced and formal sizes:
                               MM, PROD, PRODNT, pass schedule, fault probes
                               (fix bus stuck at the array register and at the PE
                               inputs, a fault only in fix passes, counter copies,
                               bypass parity, MM len_b).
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
                               cost is checked against the limit.
``test-top``                   lkb_top in the reduced build (4 PEs, 16 words): register
                               rules, RSA_CRT with plain and blinded exponents, all
                               lengths, corner cases, random jobs, queue, zeroize,
                               reset, interrupt, window, aborts and lock. In the full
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
                               code, the retry of one chain of an RSA_CRT pair
                               after a PE, ring buffer, feed, fix bus, result word,
                               tag or ECC alarm, aborts and lock.
``test-top-retry``             The retry of one chain at the top level, written
                               from the specification: a sequencer alarm around
                               the retry, PE errors of both chains in one cycle,
                               second and third failures in the retry, permanent
                               PE faults with both chains in flight, failures in
                               the last multiplication of a chain and in the
                               verification, destination bank flips in setup, and
                               140 soak runs with one random flip or stuck bit
                               each on fixed seeds, every run ending correct or
                               in FAULT or VERIFY with nothing released.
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
=============================  ====================================================

Measured results
----------------

=========================================  ===============  ==========  ====================
Figure                                     Measured         Limit       Make target
=========================================  ===============  ==========  ====================
2,048-bit multiplication, issue to commit  228 cycles       260         ``test-top``
1,024-bit multiplication                   126 cycles                   ``test-top``
4,096-bit multiplication                   682 cycles                   ``test-top``
2,048-bit multiplication, one PE retired   234 cycles       520         ``test-top-perf``
RSA-2048 CRT signature, verified,          324,059 cycles   360,000     ``test-top``
dp and dq blinded by 64 bits
RSA-4096 CRT signature, blinded            1,178,165        1,450,000   ``test-top-perf``
                                           cycles
RSA-2048 CRT signature, one PE retired     335,427 cycles   720,000     ``test-top-perf``
RSA-4096 CRT signature, one PE retired     1,210,619        2,900,000   ``test-top-perf``
                                           cycles
p and q multiplication pair, RSA-2048      214 cycles                   ``test-top-perf``
p and q multiplication pair, RSA-4096      418 cycles                   ``test-top-perf``
Retry of one chain of a pair, s = 32       129 cycles       226         ``test-datapath-full``
Retry of one chain of a pair, s = 64       231 cycles       328         ``test-datapath-full``
Retry of one chain after a ring buffer,    114 to 131       226         ``test-datapath-full``
feed, fix bus, result word, tag or ECC     cycles
alarm, s = 32
Same, s = 64                               210 to 233       328         ``test-datapath-full``
                                           cycles
Retry of both after a full flush, s = 32   131 cycles       226         ``test-datapath-full``
Retry of both after a full flush, s = 64   235 cycles       328         ``test-datapath-full``
Stuck-at detection coverage, one PE        99.14%           99%         ``detect-pe``
Stuck-at detection coverage, lkb_fadd      100.00% on a     99%         ``detect-fadd``
with its downstream checks                 sample of
                                           24,570 faults
Transient recovery of alarmed RSA-2048     339 of 342       95%         ``campaign-recovery``
runs, 2,000 flips                          (99.1%)
lkb_fadd alone, worst slack at 480 MHz     +266.8 ps        0           ``synth-fadd``
One PE alone, worst slack at 480 MHz       +241.5 ps        0           ``synth-pe``
Reduced top level, worst slack at 480 MHz  +215.9 ps        0           ``synth-reduced``
Whole design, worst slack at 480 MHz       +88.7 ps         0           ``synth``
=========================================  ===============  ==========  ====================

The pair figures are the median distance between the issues of successive
p and q multiplication pairs; the architecture's estimates are 214 and 418
cycles. The limit of a retry is the specification's one multiplication plus
100 cycles (126 + 100 at s = 32, 228 + 100 at s = 64). A retry's cost is the
number of cycles the pair needs to commit beyond the same pair without the
fault, at the worst fault point: ``chainretry`` and ``chainsrc`` sweep the
fault every 8 cycles through both multiplications of a pair, on both chains.
An alarm that names one chain retries that chain alone. Any other alarm
flushes both and issues both again, and the two overlap as they did before,
so a full flush costs about the same as the retry of one chain. At s = 32 the
ring buffer holds no word, so it has no fault point there.

``synth``, ``synth-reduced`` and ``synth-fadd`` were run on the current RTL.
``synth-pe`` was run on the current PE RTL.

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
array            37,203      lkb_mmarray except the two groups below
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
would leave the monitor's own count one ahead for the rest of the job, so
those runs used to run to the end (a retry of one chain, for example, never
matched again). The shift is the cost of the retry. The phase bits stay in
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

The last run, on the current RTL with ``CAMP_PARALLEL_full=7``, classified
every one of the 2,000 flips in 55 minutes of wall time (14,477 s of
processor time in the forked runs):

===========  ======  =====  =========  =========  =====  =====  ====
Group        Bits    Flips  No effect  Recovered  Fault  Wrong  Hang
===========  ======  =====  =========  =========  =====  =====  ====
array        37,203  500    406        94         0      0      0
accumulator  21,760  500    453        47         0      0      0
residue      15,640  500    445        55         0      0      0
sequencer    1,484   500    354        143        3      0      0
All          76,087  2,000  1,658      339        3      0      0
===========  ======  =====  =========  =========  =====  =====  ====

Of the 342 runs that raised an alarm, 339 recovered (99.1%, target 95%),
and no run released a wrong output or hung. 1,929 runs converged early, and
47 of them were carried to the end, where each repeated every later
fault-free commit and ended correctly. The retry cost had a median of 128
cycles and a maximum of 210 over the 323 recovered runs that converged,
within the limit of 226. The three runs that did not recover flip bit 16 of
the public exponent's row (``row_reg[2]`` of either window decoder). Each
raised the same SEQ alarm again after every rollback and ended in FAULT with
nothing released.

An earlier run, on the RTL before the lkb_seq hardening and the retry of one
chain, classified 1,864 runs before it was stopped. Of its 342 alarmed runs,
327 recovered (95.6%). Ten flips of the destination field of the prepared
descriptor ended in FAULT after two retries, five flips of the accumulator
choice, the descriptor and the verification flag ended in VERIFY, and one
flip of the exponent reader's issue count hung the job with no alarm. The
hardening covers each of these registers now, and none of the classified
runs of the last campaign ended that way.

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
and one MODEXP, 16,373 cycles). Its netlist has 390,868 faults, 306,012 after
collapsing, and the coverage is 99.14%, which meets the target: 69,378
detected, 601 missed, 81,676 with no effect (518 of them on pins with no path
to an output or a flop) and 154,357 alarm only. The run took 32 minutes on
three cores. Most misses are on the fix-pass quotient register ``qf_data``
and on the valid flags of the links, results and quotients, whose checks lie
outside the PE.

lkb_fadd is measured together with the units that check its results.
The wrapper's own timing report is not a figure of the design, because the
wrapper's ports carry the top level's input delays, and it fails at 480 MHz
on paths from them.
``dv/detect/lkb_fadd_detect.v`` holds lkb_fadd, lkb_opmem and lkb_resid,
connected as in lkb_top, and ``make synth-fadd-detect`` synthesizes it with
the keep list of every synthesis, so lkb_fadd stays a hierarchy of its own
and only its cells get faults. Every input that does not come from lkb_fadd
is replayed from test ``detect_fadd`` (MONTMULs on random moduli and an
RSA_CRT job, 10,682 cycles covering every opcode that jobs issue). The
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

lkb_fadd runs as two copies in lockstep (``design.rst``). On a random sample
of 24,570 of its 132,116 collapsed faults the coverage is 100.00%: 1,231
detected, none missed, 8,437 with no effect and 14,902 alarm only, every
detection by lkb_fadd's own compare. The 95% upper bound on the share of
misses is 0.24%. The sample ran on the RTL before the last timing change of
lkb_fadd, and the whole list did not finish (known issues). Before this
harness credited lkb_resid and lkb_opmem, the whole list was run with
lkb_fadd's own alarms only, on the final RTL of lkb_fadd and with the
flattening before the fix of the assignment chains, and gave 100.00% as well:
12,132 detected, none missed, 44,275 with no effect and 75,305 alarm only of
131,712 faults, in 90 minutes on three cores. The same sample measured on the
single copy gave 39.63%, 1,325 of its 1,375 detections by lkb_resid, against
19.47% with lkb_fadd's own alarms alone.

CI runs ``make detect-sample``, 300 faults of each unit drawn with a fixed
seed, and fails if either misses the target or its fault-free machine does
not reproduce the trace. On the final RTL the lkb_fadd sample has 8 faults
that corrupt a result, and all 8 are detected.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn with ``shuf`` across
the seven units, half of them in control logic, each with the fault picked
from a fixed list of operators by ``scripts/mutants.py``. These are
deliberate test bugs: each is applied to a copy of ``rtl/`` and run against
the test named in its row. A mutant counts as killed only when the testbench
reports a failure, a bound assertion stops the run or the cycle watchdog
fires. A build error or a wall-clock time-out is an error, and an error fails
``make mutants``. A row whose line has moved follows it by its text, a row
whose line is gone leaves the table, and ``make mutants-draw`` then draws new
rows to keep 30.

Every unit's share runs in CI. Of the 30 rows, 29 are killed. Row 29
survives and is waived, one of the two waivers that the requirements allow.
Its mutant makes step 83 name its result as the accumulator of its chain.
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

Known issues
------------

Each line is a test that fails, a target that is missed, a feature that is
not built yet, or a weakness found by a probe or by reasoning.

- A flip of lkb_fadd's destination bank bit during a setup doubling of the
  q context is caught by the copy compare and retried, but in 4 of 16 fault
  points of ``test-top-retry`` ``retry_dst_bank`` the job still ends in
  VERIFY. The main copy's write reaches the wrong bank one cycle before the
  compare alarm, so it overwrites a row that the retry does not write again,
  and no tag check sees the damage before the verification. In MODEXP the
  same flip ended in FAULT at all five fault points, and no run released a
  wrong value, but a MONTMUL or MODEXP job has no verification to stop such a
  value. Holding the write for a cycle until the compare has passed would
  close this.
- ``test-top-retry`` ``retry_permanent`` fails. A permanent PE fault that
  starts in the middle of a pass makes the first failure name a later word
  than the failure of the retry, so the PE is not retired before the second
  retry, and the third failure aborts the job with FAULT and nothing
  released. The next job retires the PE and completes correctly. A fault
  present from the first issue of a pair (``retry_permanent_start``) is
  retired as specified.
- When PE errors of both chains arrive in one cycle, the error log records
  only the error that wins the selection (``retry_two_chains``), although the
  retry itself covers both.
- ``mmarray_smoke`` fails, in the reduced and formal builds, its case
  "fix-bus bit stuck at the PE inputs" (4 checks), which forces one fix-bus
  bit at the input register of every PE.
  Only the PE that runs the fix pass checks that register, and the bus check
  where the bus is driven stays clean, so the array now names that PE
  (PE_REG) instead of raising FIXBUS. A bus fault past the driver's check
  would therefore retire one fix PE after another, as review case 6 warns.
  Checking the fix input register in every PE while a fix word is live, and
  raising FIXBUS when more than one PE fails, would tell the two cases apart.
  It is not built.
- These alarms are not tied to one chain and still flush both
  multiplications in flight: SEQ, VERIFY, ARR_CTL other than the result word
  parity, lkb_fadd's guard and the copy compare of anything but the written
  data, NINV, clash, ECC on lkb_fadd and exponent reads, a fix word with no
  fix pass, errors of a PE between passes on registers other than its
  operand words while both schedules run, and a retry that retires a PE.
  Both multiplications are issued again and overlap as before, so the cost
  stays near one multiplication: 131 cycles at s = 32 and 235 at s = 64 at
  the worst fault point (``test-datapath-full``, ``chainsrc``). That figure
  comes from a testbench stand-in for the ECC alarm with its chain tie
  cleared, not from each of these sources.
- The failing chain's multiplication runs to its end before its retry, so an
  early fault costs as much as a late one. The lkb_seq formal harness ties
  ``retry_one`` low, so the release checks do not cover a retry of one chain.
  The 4,095-cycle fallback for a dropped operation that never ends (review
  case C8) is covered by reasoning only.
- Three runs of the recovery campaign, flips of bit 16 of the public
  exponent's row register in a window decoder of lkb_seq, end in FAULT rather
  than a recovery, because the SEQ alarm comes back after every rollback.
  The cause has not been traced.
- The campaign's digest leaves out the datapath units' state. Its shortcut
  rests on two successive matches after every operation in flight at the
  flip has committed, and on the 2.5% of converged runs that are carried to
  the end. A run shifted by an odd number of cycles never converges, because
  the phase bits stay in the digest, so it runs to the end.
- The stuck-at detection coverage of lkb_fadd with its downstream checks
  (``make detect-fadd``) was measured on a random sample of 24,570 of the
  132,116 collapsed faults, not on the whole list, and on the RTL before the
  last timing change of lkb_fadd (the zero detect of the lanes and the PRODNT
  bit). The whole list was run only by the earlier harness that simulated
  lkb_fadd alone. The harness credits neither an alarm that names one chain
  while the other chain has an operation in flight nor lkb_fmgr's own
  ``op_end`` failure, so its figure is a lower bound.
- Inside lkb_fadd, the compare of the two copies raises its alarm a cycle
  after the output that differs. The commit follows at least two cycles
  after ``done`` and three after the last write in the recorded trace, and
  no assertion checks that margin. A compare alarm names word 0, not the
  word index. The alarm that names one chain when only the written data
  differs has no test with two multiplications in flight. A stuck input net
  ahead of both copies (a ``rd_data`` bit, for example) corrupts both alike
  and is seen only by lkb_resid.
- The PE meets the detection target (99.14%), but 601 faults are missed.
  Inside the PE, ``qf_data_reg`` has no parity, the valid flags and
  ``u_ctl.emit_words_reg`` have no check, ``u_ctl.words`` is an input of the
  duplicate control so the duplicate cannot see a fault on it, and link word
  0 to the next PE has no parity check. The PE trace has no retired
  neighbour.
- A double flip in lkb_seq's job word still ends the job with FAULT under its
  own tag and with its own slot cleared, although the complemented copy
  could let it recover. A prepared descriptor flipped in its own issue cycle
  goes out once and is flushed a cycle later. The cycle and multiplication
  counters are not protected (a flip gives a wrong cycle count only).
- The lkb_seq formal harness assumes no commit in the cycle a sequencer
  alarm is raised, so the dropped commit of that cycle is covered by
  ``test-seq`` only. ``make formal-seq`` (depth 40) took about two hours on a
  loaded machine.
- ``make synth`` meets 480 MHz at full size with only 88.7 ps to spare
  before placement, on the path from the retirement mask to the AXI4 window
  (``doc/synthesis.rst``). The PE's slack moves by about 200 ps between runs
  of nearly the same RTL, so the margin is not reliable.
- One PE synthesizes to about 61,000 cells, so the 32 PEs are about
  2 million cells against the architecture's estimate of about 300,000 for
  the whole array. The kept checker of the product tree (28,024 cells) is
  larger than the tree it checks (12,655). lkb_fadd doubles with its second
  copy, from about 12,300 to 25,039 cells (``make synth-fadd``).
- Hold is not checked, and ``make pnr`` and the gate-level check from X have
  not been run.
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
  one PE in the same fix pass, so the operand checks that now stay on in
  that case are covered by reasoning only.
- The PE's counter copies do not report a flip while the counter is idle; the
  next pass reloads both.
- NINV has no residue prediction. A fault inside lkb_fadd on N' is caught by
  the copy compare. A write fault on N' after lkb_fadd's port is caught by
  the PRODNT that follows, which retries the PRODNT rather than the NINV, so
  the job aborts.
- The write-path residue covers data, not addresses. A flip of the write row,
  bank or word index inside lkb_fadd is caught by the copy compare, but only
  after the write (see the first line). After lkb_fadd's port it is seen only
  by a later tag check, which ends in an abort rather than a recovery.
- MODEXP and the p and q contexts still build R^2 mod N by about s + 83
  modular doublings each.
- lkb_seq issues one cycle after a commit; issuing in the commit cycle broke
  value independence of the cycle count.
- Mutant row 29 is waived. eqy cannot prove it equivalent because it
  partitions at the microcode word, and ABC pdr on lkb_seq_step as one
  partition from reset did not finish in 20 minutes. The proof that the row
  changes no output of lkb_seq_step (``make formal``, ``seq_eqv``) rests on a
  hand-written invariant and is not part of CI.
- Release gating is checked only for 40 cycles after reset (the shortest
  MONTMUL release) and checker soundness has no proof yet (``make formal``).
- lkb_fadd_core.v keeps about 610 lines of logic, slightly over the split
  point, because the pending array results and the flags that the
  testbenches and the checker reach stay in it.
- The netlist check treats a kept module's inputs as live, so a constant
  driven into it from the parent is not seen, and it shows that both copies
  of a pair exist, not that their compare reads them.
- The full-size top model verilates the PE as a library, which testbench code
  cannot reach into, so it has no fault injector and the fault tests run in
  the reduced build. The full-size datapath model stays flat for the same
  reason and is the longest build in CI.
- Not built yet: line and branch coverage, the layout (``make pnr``) and the
  gate-level check from X. SymbiYosys proofs cover the job queues, release
  gating and the equivalence of mutant row 29 only.

Formal
------

``make formal`` runs SymbiYosys on three harnesses under ``dv/formal/`` and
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
``open_gated``     abc bmc3     40 cycles     holds    ``slot_open`` only after a committed CMP that
                                                       compared equal, with the count of commits equal to
                                                       the expected count from lkb_seq_len
``fail_cleared``   abc bmc3     40 cycles     holds    A completion other than OK follows a finished slot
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

The first runs of the two release checks failed, and both cases are now
fixed in lkb_seq. ``open_gated`` failed at step 38: a one-word MONTMUL reached
its release compare, lkb_fadd reported ``flag_eq`` low, the CMP committed and
lkb_seq raised VERIFY and halted. When lkb_fmgr then answered with
``op_retry`` instead of ``op_abort``, the rollback returned to the last
commit, which was the failed CMP itself, cleared the verification failure,
and the program finished with the expected count, so ``slot_open`` rose
without a successful compare. lkb_fmgr aborts on VERIFY by its policy, but
the release then depended on lkb_fmgr and on the alarm source that reaches
it. ``fail_cleared`` failed at step 39, and we read the likely case from
lkb_seq: ``op_retry`` and ``op_abort`` in the same cycle in S_HALT, where the
abort set the status and the rollback won the next state. lkb_seq now ends a
job whose compare failed with VERIFY when a retry arrives, and lets an abort
win over a retry in the same cycle. With that change both checks hold to
40 cycles.

The third harness, ``seq_eqv``, shows that mutant row 29 changes no output
of lkb_seq_step. It is a miter of lkb_seq_step against a copy with the
mutant applied and its modules renamed (``scripts/mutants.py copy`` writes it
under ``build/``), held in reset in the first cycle and free after that. It
asserts equal outputs and an invariant written by hand: the two copies agree
except for the accumulator choice of the setup's chain while pc is 84 or 85.
Task ``prove`` (formal build) and ``prove_full`` (full size) pass by
k-induction at depth 4, so the result is unbounded. Task ``negative`` runs
the same miter on a control copy whose step 83 names TMP0 instead of TMP1,
and it must find an output difference, which abc bmc3 does at step 5. The
lkb_seq harness above ties ``retry_one`` low.

Planted faults show that the checks can fail. On a copy of lkb_seq that
asserts ``slot_open`` in S_ISSUE, ``open_gated`` fails at step 8. On a copy of
lkb_regs without the full check on submission, ``jq_response`` fails, and with
the FIFO head read one entry late ``jq_order`` and ``cq_order`` are left
undecided, which ``make formal`` reports as a failure.
