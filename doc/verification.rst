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

``make ci`` runs the targets listed in ``CI_TARGETS`` side by side under
``make -j``: lint, elab, test and mutants. A fragment that adds a target to CI
appends it to that list with one line (``CI_TARGETS += formal-ci``). The
builds listed in ``CI_FIRST`` start first: the full-size top-level model, the
campaign model, and the two syntheses of the detection sample, which run on
one core for several minutes each. ``.ci/run`` installs the packages and then
calls ``make ci``. Its time is discussed under "CI time" below.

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

CI time
~~~~~~~

From a clean clone with an empty ccache and an empty HOME, ``.ci/run`` took
33 minutes on eight cores, against 8 minutes 29 seconds (63 minutes of CPU
time) with a warm cache. Nearly all of the difference is C++ compilation of
the Verilator models, which ccache serves in a warm run. We timed single
targets one at a time with ``/usr/bin/time`` and an empty cache. The machine
was shared with other builds and a layout at the time, so wall-clock times
were inflated several times over and are not given, and the CPU times are
probably somewhat high as well. Where a build was not timed whole, its cost
is estimated from the size of its generated C++ at the rate we measured by
compiling single files of the full datapath and reduced top-level models,
8 to 12 CPU-seconds per MB (``-O0`` is no cheaper than ``-O1`` or ``-Os``
for this code).

=================================================  ============  ============================
Item                                               CPU time      How it was found
=================================================  ============  ============================
Synthesis of one PE (``synth-pe``)                 251 s         timed, Yosys and ABC 224 s
                                                                 on one core
Synthesis of lkb_fadd and its checking units       427 s         timed, Yosys and ABC 379 s
(``synth-fadd-detect``)                                          on one core
Detection sample of the PE, 300 faults             209 s         timed, with flattening
Detection sample of lkb_fadd, 300 faults           386 s         timed, with flattening
Both detection traces                              16 s          timed
Full-size PE library                               62 s          timed
Full-size top-level model with the recorders       289 s         timed, 19.6 MB of C++
Separate detection model (before this change)      about 290 s   the same sources
Full-size datapath model                           about 20 min  118 MB of C++, estimated
Reduced top-level model                            about 5 min   29.5 MB of C++, estimated
One mutant row of ``test-fadd-smoke``              206 s         timed, build and run
=================================================  ============  ============================

The syntheses, the flattening and the samples are single processes, so the
chain of lkb_fadd's synthesis and its sample is about 13.5 minutes of one
core, the longest chain in CI. It now starts first (``CI_FIRST``). The
detection traces are recorded by the full-size top-level model of
``test-top``, so CI compiles that model once instead of twice. On that model
the full-size runs of ``test-top`` pass (``mul_target``, ``rsa1024`` and
``rsa2048``, whose RSA-2048 signature takes 324,059 cycles as before), and
both traces were recorded with their tests passing and the samples meeting
the target.
``test-datapath-full`` leaves CI, because its flat model has code of its own
for each of the 32 PEs (118 MB of C++, against 4.8 MB for the one PE of the
library). It still runs as ``make test-datapath-full``. Its last result is
the one in the results table above (the retry costs at s = 32 and 64) with
``chainsrc`` as a known issue, and it was not run again for this change,
which leaves the RTL and the datapath testbench alone. A mutant row now stops
its datapath runs at the first failing one, which is enough for a kill.

A mutant row costs nearly a whole build of its unit's testbench. A one-line
change shifts Verilator's numbering of variables and functions through most
of the generated files (of the 13.1 MB of C++ of two lkb_resid rows, all but
20 kB differ), so ccache seldom serves it. The 30 drawn rows rebuild
testbenches of 8 to 25 MB each, about 75 CPU-minutes from an empty cache,
and stay in CI with their shares. Adding the items up, a cold run took about
195 CPU-minutes before this change and takes about 170 after it, so on eight
cores we expect about 22 to 25 minutes, which misses the fifteen we aimed at,
mostly because of the mutant rebuilds. One cold ``.ci/run`` from a clean
clone was then run on eight cores, sharing them with a full-size datapath
build for part of the time. It had run lint, elab, every test and 22 of the
30 mutant rows when it stopped after 32 minutes on the PE's detection sample,
whose trace lacked the PE's new ports. With the trace fixed, the rest
(``detect-sample-pe``, the other 8 mutant rows and the campaign sample) was
run in the same build folder and passed, so a whole run in one piece has not
been timed. On two cores ``make ci``
runs two jobs at a time, and the chains are far shorter than the whole, so the
time is about the total CPU time over two: about 85 minutes, under the
120-minute limit of CI, but with less margin than we would like.

Longer items that CI leaves out: ``test-datapath-full``, ``test-top-perf``,
``mmarray_smoke_full``, ``campaign-recovery``, ``detect``,
``mutants-checkers`` and ``make formal``, each with its last result in this
document.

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
                               runs outside CI (see "CI time").
``test-top``                   lkb_top in the reduced build (4 PEs, 16 words): register
                               rules, RSA_CRT with plain and blinded exponents, all
                               lengths, corner cases, random jobs, queue, zeroize,
                               reset, interrupt, window, aborts and lock, accesses
                               held across the end of a zeroize and a lock sweep
                               (``first_access``). In the full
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
                               first.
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

=========================================  ===============  ==========  ====================
Figure                                     Measured         Limit       Make target
=========================================  ===============  ==========  ====================
2,048-bit multiplication, issue to commit  229 cycles       260         ``test-top``
1,024-bit multiplication                   127 cycles                   ``test-top``
4,096-bit multiplication                   683 cycles                   ``test-top``
2,048-bit multiplication, one PE retired   234 cycles       520         ``test-top-perf``
RSA-2048 CRT signature, verified,          324,742 cycles   360,000     ``test-top``
dp and dq blinded by 64 bits
RSA-4096 CRT signature, blinded            1,178,165        1,450,000   ``test-top-perf``
                                           cycles
RSA-2048 CRT signature, one PE retired     335,427 cycles   720,000     ``test-top-perf``
RSA-4096 CRT signature, one PE retired     1,210,619        2,900,000   ``test-top-perf``
                                           cycles
p and q multiplication pair, RSA-2048      214 cycles                   ``test-top-perf``
p and q multiplication pair, RSA-4096      418 cycles                   ``test-top-perf``
Retry of one chain of a pair, s = 32       128 cycles       227         ``test-datapath-full``
Retry of one chain of a pair, s = 64       230 cycles       329         ``test-datapath-full``
Retry of one chain after a ring buffer,    115 to 129       227         ``test-datapath-full``
feed, fix bus, result word, tag or ECC     cycles
alarm, s = 32
Same, s = 64                               209 to 231       329         ``test-datapath-full``
                                           cycles
Retry of both after a full flush, s = 32   143 cycles       227         ``test-datapath-full``
Retry of both after a full flush, s = 64   235 cycles       329         ``test-datapath-full``
Stuck-at detection coverage, one PE        99.95% on a      99%         ``detect-pe``
(run stopped, see below)                   sample of
                                           57,294 faults
Stuck-at detection coverage, lkb_fadd      96.15% on a      99%         ``detect-fadd``
with its downstream checks (run stopped,   sample of
target missed, see below)                  4,095 faults
Transient recovery of alarmed RSA-2048     339 of 342       95%         ``campaign-recovery``
runs, 2,000 flips, earlier RTL (see        (99.1%)
below)
lkb_fadd alone, worst slack at 480 MHz     +288.5 ps        0           ``synth-fadd``
One PE alone, worst slack at 480 MHz       +172.6 ps        0           ``synth-pe``
Reduced top level, worst slack at 480 MHz  +215.9 ps        0           ``synth-reduced``
Whole design, worst slack at 480 MHz       +88.7 ps         0           ``synth``
=========================================  ===============  ==========  ====================

The held write of lkb_fadd adds one cycle to every operation. The figures of
``test-top-perf``, ``test-datapath-full`` and ``campaign-recovery`` above
were measured before it. The run of ``campaign-recovery`` on the final RTL
did not finish (below).

The pair figures are the median distance between the issues of successive
p and q multiplication pairs; the architecture's estimates are 214 and 418
cycles. The limit of a retry is the specification's one multiplication plus
100 cycles (126 + 100 at s = 32, 228 + 100 at s = 64, as that run measured
them). A retry's cost is the number of cycles the pair needs to commit beyond
the same pair without the fault, at the worst fault point: ``chainretry`` and
``chainsrc`` sweep the fault every 8 cycles through both multiplications of a
pair, on both chains.
An alarm that names one chain retries that chain alone. Any other alarm
flushes both and issues both again, and the two overlap as they did before,
so a full flush costs about the same as the retry of one chain. At s = 32 the
ring buffer holds no word, so it has no fault point there.

``synth-fadd`` was run on the current RTL. ``synth`` and ``synth-reduced``
were run on the RTL before the held write of lkb_fadd.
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
array            38,336      lkb_mmarray except the two groups below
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

The last complete run was on the RTL before the held write of lkb_fadd, the
PE-local checks, the retirement rule, the mask copies and the chain bit of
forwarded words. With ``CAMP_PARALLEL_full=7`` it classified every one of
the 2,000 flips in 55 minutes of wall time (14,477 s of processor time in
the forked runs):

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
nothing released. A rollback now reads that row again.

The campaign was run again on the final RTL (commit 942b5d8) with
``CAMP_PARALLEL_full=3``, on a machine shared with other long jobs whose
load stayed between 20 and 30, and it did not finish. Its model took 44
minutes to build. The fault-free runs of the four jobs (324,742 cycles and
3,139 commits each, 674 to 937 s of processor time) took 51 to 80 minutes
of wall time, because three simulations ran at a time and the fourth waited
for a slot. The forked runs then had 10.5 minutes before the run was stopped,
90 minutes after it started. They classified 179 of the 2,000 flips: 151
with no effect and 28 recovered after an alarm (8 in the array, 5 in the
accumulator, 1 in the residue and 14 in the sequencer group), and none ended
in FAULT, released a wrong output or hung. Every one of them converged
early, and none was carried to the end. Their retry cost had a median of
100 cycles and a maximum of 128. Short runs go first, so these flips are
not a random sample of the plan, and they give no recovery share.
So the recovery of the final RTL has not been measured at full size, and
the figures above are those of the earlier RTL (known issues).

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
and one MODEXP, 18,068 cycles). With the PE-local checks (``design.rst``)
its netlist has 393,914 faults, 308,458 after collapsing.

``make detect-pe`` with ``DETECT_JOBS=2`` was run on this whole list on the
final RTL (commit 942b5d8) and did not finish. It was stopped after 73
minutes, on a machine shared with other long jobs, with 14 of its 76
batches done: 57,294 faults, 19% of the list.
Because the run takes the faults in a seeded random order, they are a
random sample of the list. The report written from them with
``--report-only`` gives 99.95%: 13,056 detected, 7 missed, 15,714 with no
effect and 28,517 alarm only. With 7 misses in 13,063 faults that corrupt a
result, the 95% upper bound on the share of misses is about 0.11%, so the
whole list is expected to meet the target, but that is an estimate and not the measured
figure. The misses of the sample:

- ``qf_data``: ``_25956_/Y`` stuck at 1, ``qf_data[1]`` wrong in cycle
  2,406, consumed in cycle 2,433
- ``qf_data``: ``_25974_/A`` stuck at 0, ``qf_data[8]`` wrong in cycle
  2,407, consumed in cycle 2,433
- ``u_ctl.fix_f``: ``_16726_/Y`` stuck at 0, ``qf_valid[0]`` wrong in
  cycle 2,406, consumed in cycle 2,433
- ``u_ctl.fix_resolve_t1``: ``_16724_/B`` stuck at 1, ``qf_valid[0]`` wrong
  in cycle 2,406, consumed in cycle 2,433
- ``u_ctl.iter``: ``_21172_/A`` stuck at 0, ``qf_valid[0]`` wrong in cycle
  2,406, consumed in cycle 2,433
- ``u_ctl.mode``: ``_21198_/Y`` (also ``_21199_/B``) stuck at 1,
  ``m_link_sum[0]`` wrong in cycle 2,918, consumed in cycle 2,949
- ``u_ctl.words_emit``: ``_16721_/A`` stuck at 0, ``qf_valid[0]`` wrong in
  cycle 2,406, consumed in cycle 2,433

Each miss is named by the register that its pin drives first, and none
raised an alarm in time. Five of them lose the valid flag of the fix-pass
quotient at the fix-pass start in PE 16. ``_16721_/A`` and ``_21172_/A`` are
the inverted ``retired`` input, which gates the starts for the main logic
and the predictions alike, ``_16724_`` takes the start that it gates, and
``_16726_`` drives the fix flag (``u_ctl.fix_f``). The two ``qf_data``
misses are buffers of single quotient bits, and the ``u_ctl.mode`` miss is
on the mode decode of a pass start.

An earlier run, on an earlier netlist of the PE (397,882 faults, 311,458
after collapsing), was stopped after 73,676 faults in 100 minutes. Its first 49,110 faults gave 99.95% with 5 misses, three of them
on the inverted ``retired`` input and its buffer, and the other two on
``qf_data`` and ``a_reg``.

``make detect-pe`` prints the report with every miss and writes it to
``build/detect/pe.report``. A stopped run resumes from
``build/detect/pe.results``, and ``scripts/detect.py`` with
``--report-only`` and the same arguments writes the report of the faults
done so far, marked as incomplete.

Before the PE-local checks, the whole list of the PE's netlist (390,868
faults, 306,012 after collapsing) gave 99.14%: 69,378 detected, 601 missed,
81,676 with no effect and 154,357 alarm only, in 32 minutes on three cores.
Most of those misses were on ``qf_data`` and on the valid flags of the links,
results and quotients, whose checks then lay outside the PE.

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

lkb_fadd runs as two copies in lockstep (``design.rst``). On the final RTL
(commit 942b5d8) the netlist has 167,048 faults in lkb_fadd, 134,132 after
collapsing. ``make detect-fadd`` with ``DETECT_JOBS=1`` was run on this
whole list and did not finish. It was stopped after 72 minutes with one of
its 33 batches done: 4,095 faults, 3% of the list. On them the coverage is
96.15%, below the target: 50 detected (35 by lkb_fadd's own compare and 15
by lkb_resid), 2 missed, 1,379 with no effect and 2,664 alarm only. Both
misses are stuck outputs of flops of the held write data, which lie after
the copies' compare:

- ``u_fadd.wr_data``: ``u_fadd.wr_data[40]$_SDFF_PN0_/Q`` stuck at 1,
  ``bank5_word1_wdata[8]`` wrong in cycle 2,249, consumed in cycle 2,251
- ``u_fadd.wr_data``: ``u_fadd.wr_data[59]$_SDFF_PN0_/Q`` stuck at 0,
  ``bank5_word1_wdata[27]`` wrong in cycle 2,249, consumed in cycle 2,251

Neither raised an alarm in time. With 52 faults that corrupt a result, the
sample is too small to give the coverage of the whole list, but the two
misses show a weakness of the held write (known issues).

An earlier sample ran on the RTL before the last timing change of lkb_fadd.
On a random sample of 24,570 of its 132,116 collapsed
faults the coverage was 100.00%: 1,231 detected, none missed, 8,437 with no
effect and 14,902 alarm only, every detection by lkb_fadd's own compare. The
95% upper bound on the share of misses is 0.24%. Before this harness
credited lkb_resid and lkb_opmem, the whole list was run with lkb_fadd's own
alarms only, on an earlier RTL of lkb_fadd and with the
flattening before the fix of the assignment chains, and gave 100.00% as well:
12,132 detected, none missed, 44,275 with no effect and 75,305 alarm only of
131,712 faults, in 90 minutes on three cores. The same sample measured on the
single copy gave 39.63%, 1,325 of its 1,375 detections by lkb_resid, against
19.47% with lkb_fadd's own alarms alone.

CI runs ``make detect-sample``, 300 faults of each unit drawn with a fixed
seed, and fails if either misses the target or its fault-free machine does
not reproduce the trace. Both traces are recorded by the full-size top-level
model of ``test-top``, whose recorders write nothing unless a run names a
trace file. On the final RTL the lkb_fadd sample has 8 faults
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

Checker mutants
~~~~~~~~~~~~~~~

A second group of rows, of class ``checker`` and numbered from 36, silences
one alarm source each, so that every check is seen to fail a test when it is
gone. These rows are written by hand rather than drawn. They are deliberate
test bugs like the others, applied to a copy of ``rtl/``, and they follow
their lines by text in the same way. They are not part of the 30 drawn rows
or their shares, and ``make mutants-checkers`` runs them, outside CI. A
silenced check seldom lets a fault through, because a later check usually
catches it (the end check behind the PE checks, for example), so a row's test
must look at the alarm itself and not only at the result, and most of them
check which source raised the first alarm. Row 69 changes the bound checker
of lkb_opmem, whose bank-budget assertion ``test-opmem`` provokes on purpose.

A row's test is either a unit target whose fault probes check the alarm
source, or one test of a larger target, written as the target and the test.
``test-top-fault:csa_layers`` builds the reduced top-level model on the
mutant copy and runs that one test, and ``test-datapath-reduced:fault_tag``
runs one datapath test on its three seeds. Such a run is killed when the
verdict of any of its runs is a failure.

The carry-save trees of a PE have 15 checked layers: nine in the product
tree, whose last layer passes predicted parities to the register behind it,
and three each in the accumulate and high-part trees. Each of rows 36 to 50
turns off the group alarms of one layer of one tree. The top-level fault test
``csa_layers`` flips one sum bit of the first full-adder group of each of
these layers in PE 1 during a MODEXP. The next layer takes its input parity
from the flipped outputs, so only the layer's own check can name the fault,
and without it the per-pass residue catches the fault a few cycles later.
The test requires a retry, the correct result and a carry-save alarm of PE 1
as the oldest entry of the error log.

=====  =================================================  ====================================  ==================================
Row    Alarm source                                       Test                                  Result
=====  =================================================  ====================================  ==================================
36     Parity of product tree layer 0                     ``test-top-fault:csa_layers``         killed by testbench
37     Parity of product tree layer 1                     ``test-top-fault:csa_layers``         not run
38     Parity of product tree layer 2                     ``test-top-fault:csa_layers``         not run
39     Parity of product tree layer 3                     ``test-top-fault:csa_layers``         not run
40     Parity of product tree layer 4                     ``test-top-fault:csa_layers``         not run
41     Parity of product tree layer 5                     ``test-top-fault:csa_layers``         not run
42     Parity of product tree layer 6                     ``test-top-fault:csa_layers``         not run
43     Parity of product tree layer 7                     ``test-top-fault:csa_layers``         not run
44     Parity of product tree layer 8                     ``test-top-fault:csa_layers``         killed by testbench
45     Parity of accumulate tree layer 0                  ``test-top-fault:csa_layers``         not run
46     Parity of accumulate tree layer 1                  ``test-top-fault:csa_layers``         not run
47     Parity of accumulate tree layer 2                  ``test-top-fault:csa_layers``         not run
48     Parity of high-part tree layer 0                   ``test-top-fault:csa_layers``         not run
49     Parity of high-part tree layer 1                   ``test-top-fault:csa_layers``         not run
50     Parity of high-part tree layer 2                   ``test-top-fault:csa_layers``         not run
51     Per-pass residue of the PE                         ``mmarray_smoke-reduced``             killed by testbench
52     Fix-pass residue of the PE                         ``test-top-fault:fixpass_pe``         killed by testbench
53     Duplicate of the quotient adder                    ``mmarray_smoke-reduced``             killed by testbench
54     End check of a multiplication (A*B + Q*N = T*R)    ``test-resid-smoke``                  killed by testbench
55     Residue prediction of a vector result              ``test-resid-smoke``                  killed by testbench
56     Residue of a written word at the encoder           ``test-resid-smoke``                  not run
57     Slot tag check of a read stream                    ``test-datapath-reduced:fault_tag``   killed by testbench
58     Lockstep compare of lkb_fadd                       ``test-fadd-smoke``                   killed by testbench
59     lkb_seq count of operations in flight, copy        ``test-seq``                          killed by testbench
60     lkb_seq verification flags and their copies        ``test-top-fault:seq_issue``          killed by testbench
61     lkb_seq flight records and their mirror            ``test-seq``                          killed by testbench
62     lkb_seq prepared descriptor and step state         ``test-seq``                          survived
63     lkb_seq step counters and their copies             ``test-seq``                          survived
64     lkb_seq microcode word and its twin                ``test-seq``                          survived
65     lkb_seq step frame and its mirror                  ``test-top-fault:seq_frame``          killed by testbench
66     lkb_seq exponent window decoders                   ``test-seq``                          not run
67     SECDED of the lkb_seq job word                     ``test-seq``                          killed by testbench
68     SECDED of the operand memory                       ``test-opmem``                        killed by testbench
69     Bank budget of the operand memory (assertion)      ``test-opmem``                        killed by testbench
70     Parity of the ring buffer                          ``mmarray_smoke-reduced``             killed by testbench
71     Ring buffer control and its copies                 ``mmarray_smoke-reduced``             killed by testbench
=====  =================================================  ====================================  ==================================

On this change 21 of the 36 rows were run, one at a time. 18 of them are
killed, and rows 62, 63 and 64 (the prepared descriptor compare, the step
counter copies and the microcode twin of lkb_seq) survive ``test-seq``. Rows
37 to 43, 45 to 50, 56 and 66 were not run for lack of time; they are listed
as not run in the table and under known issues, and ``make mutants-checkers``
runs them.

Rows 60 and 65 survived ``test-seq``, the test first named for them. Its
upsets do not reach the verification flags of an operation in flight (row
60), and every case of it passed with the frame alarm off (row 65, cause not
traced). Row 60 now names ``test-top-fault:seq_issue``, which flips the
verification flag of a multiplication in flight and kills the row: the job
ends in VERIFY instead of being retried. Row 65 now names
``test-top-fault:seq_frame``, which flips each frame register and expects the
frame alarm, and that test kills it.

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
the build folder's ``report``. It fails when there is no database at all,
when a line of one cannot be parsed or when the top-level runs wrote no bins.
A single run that leaves no database is not detected, and its coverage is
simply missing from the merge.

Some unit testbenches end with ``exit()``, which skips the coverage write at
the end of Verilator's ``main``. In coverage builds their exit functions
(``lkb_dp_exit``, ``lkb_opmem_exit``, and libc's ``exit`` where a testbench
imports it) are replaced by ``dv/cov/lkb_cov_exit.cpp``, which writes the
database first. The top-level testbench exits that way only on a failure, so
a failing run adds nothing to the merge. The coverage figures below were
measured while ``retry_permanent`` still failed, so that run is missing from
them.

Line coverage
~~~~~~~~~~~~~

Verilator places a line coverage point on every procedural block and on
every branch arm (each ``if``, ``else`` and case item, ``default``
included), and records the source lines that each point covers. Continuous
assignments and instances carry no point, so a module built only from them
(lkb_top, lkb_mmqadd, lkb_mmpe_csa_chk, lkb_res_add, lkb_ram_2048x39) has no
lines to cover. The report merges the points of every instance and every run
at one place, counts a source line as hit when a point that holds it ran,
and lists every point that never ran. ``dv/cov/lines.tsv`` gives the reason
for each, and a point without one is printed as ``NO REASON RECORDED``.

The table gives the result of ``make coverage-ci`` (reduced size), for the
modules that have lines. Over all of them, 1352 of 1413 (95.7%) lines were hit and
665 of 684 points. Four modules stay under the aim of 90%: lkb_mmcsa,
lkb_secded_enc and lkb_secded_dec, whose uncovered lines are all constant functions
that run at elaboration, and lkb_seq, with 88.8% (71 of 80) of its lines.

====================  =========  =====  =======  ==========  ======
Module                Lines hit  Lines  Percent  Points hit  Points
====================  =========  =====  =======  ==========  ======
lkb_axi_window.v      23         23     100.0%   6           6
lkb_axil_slave.v      7          7      100.0%   3           3
lkb_bank.v            9          9      100.0%   2           2
lkb_elog.v            31         31     100.0%   11          11
lkb_fadd.v            5          5      100.0%   4           4
lkb_fadd_core.v       69         69     100.0%   32          32
lkb_fadd_decode.v     63         63     100.0%   19          19
lkb_fadd_guard.v      17         17     100.0%   11          11
lkb_fadd_lane.v       23         23     100.0%   16          16
lkb_fadd_ninv.v       11         11     100.0%   3           3
lkb_fadd_out.v        43         46     93.5%    10          11
lkb_fadd_read.v       6          6      100.0%   2           2
lkb_fifo.v            7          7      100.0%   4           4
lkb_fmgr.v            88         88     100.0%   19          19
lkb_mmarray.v         57         57     100.0%   28          28
lkb_mmbypass.v        2          2      100.0%   2           2
lkb_mmcsa.v           1          25     4.0%     1           7
lkb_mmpe.v            44         44     100.0%   19          19
lkb_mmpe_acc.v        14         14     100.0%   6           6
lkb_mmpe_ctl.v        10         10     100.0%   2           2
lkb_mmpe_ctl_dup.v    8          8      100.0%   4           4
lkb_mmpe_res.v        44         44     100.0%   14          14
lkb_mmsched.v         48         49     98.0%    24          25
lkb_opmem.v           75         75     100.0%   27          27
lkb_regs.v            67         67     100.0%   45          45
lkb_res_check.v       32         32     100.0%   14          14
lkb_res_secded_dec.v  11         11     100.0%   4           4
lkb_res_secded_enc.v  7          7      100.0%   4           4
lkb_res_stream.v      8          8      100.0%   6           6
lkb_res_tags.v        31         31     100.0%   13          13
lkb_res_vec.v         47         47     100.0%   20          20
lkb_resid.v           52         52     100.0%   23          23
lkb_secded_dec.v      0          7      0.0%     0           2
lkb_secded_enc.v      0          15     0.0%     0           4
lkb_seq.v             71         80     88.8%    32          35
lkb_seq_desc.v        71         72     98.6%    58          59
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

- ``lkb_fadd_out.v:326`` (elsif): Missing test: no test makes two pending
  lkb_fadd writes clash, which only a fault in the write path can do. Not
  written.
- ``lkb_mmcsa.v:27`` (block): Constant function, called only for localparams
  at elaboration, so it never runs in simulation.
- ``lkb_mmcsa.v:34`` (block): Loop of the same constant function (count_at).
- ``lkb_mmcsa.v:41`` (block): Constant function, called only for localparams
  at elaboration, so it never runs in simulation.
- ``lkb_mmcsa.v:48`` (block): Loop of the same constant function
  (layers_for).
- ``lkb_mmcsa.v:57`` (block): Constant function, called only for localparams
  at elaboration, so it never runs in simulation.
- ``lkb_mmcsa.v:64`` (block): Loop of the same constant function
  (groups_before).
- ``lkb_mmsched.v:627`` (case): Unreachable without an upset: state code 3
  is never assigned, and no test flips state_reg. Missing test (a flip of
  the schedule state), not written.
- ``lkb_secded_dec.v:17`` (block): Constant function, called only for
  localparams at elaboration, so it never runs in simulation.
- ``lkb_secded_dec.v:24`` (block): Loop of the same constant function
  (data_position).
- ``lkb_secded_enc.v:18`` (block): Constant function, called only for the
  localparam masks at elaboration, so it never runs in simulation.
- ``lkb_secded_enc.v:25`` (block): Loop of the same constant function
  (data_position).
- ``lkb_secded_enc.v:34`` (block): Constant function, called only for the
  localparam masks at elaboration, so it never runs in simulation.
- ``lkb_secded_enc.v:40`` (block): Loop of the same constant function
  (check_mask).
- ``lkb_seq.v:594`` (elsif): Missing test: a rollback asked for while a
  failed verification is held, which needs a second alarm between the failed
  compare and the end of the job. Not written.
- ``lkb_seq.v:597`` (if): Missing test: a rollback whose checkpoint has lost
  its parity, which needs a flip of the saved step state before a retry. Not
  written.
- ``lkb_seq.v:628`` (elsif): Missing test: a disagreement of the two
  microcode copies, which needs a flip of the program counter of one copy.
  No test flips it. Not written.
- ``lkb_seq_desc.v:130`` (case): Unreachable: slot ids stop at 62 (the K1
  slot of q), and no operand code resolves to 63.
- ``lkb_seq_twin.v:140`` (case): Empty default arm: it holds no statement,
  and no control step with another code reaches it.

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
reason below. The four locks seen count as during a job: in each, lkb_top
raised ``locked`` before the ``job_end`` of the aborted job
(traced with ``+COV_TRACE`` in ``abort`` and ``first_access``). At the ports
the order is as specified, because the job's record carries its abort status
and not CANCEL, which the tests check. The monitor of this run counted a lock
or zeroize in the cycle of ``job_end`` as during the job. The committed one
counts that cycle as idle, and it gave the same lock bins when ``abort`` and
``first_access`` were run with it.

==========  =======  ======  =======
Length      montmul  modexp  rsa_crt
==========  =======  ======  =======
words_1     6        9       4
words_32    0        0       0
words_33    0        0       0
words_64    0        0       0
words_127   0        0       0
words_128   0        0       0
other_odd   14       9       58
other_even  18       105     194
==========  =======  ======  =======

===========  =======  ======  =======
Input        montmul  modexp  rsa_crt
===========  =======  ======  =======
zero         3        1       3
one          1        2       3
n_minus_1    1        4       3
not_below_n  0        62      6
other        33       54      241
===========  =======  ======  =======

============  ======  =======
Exponent      modexp  rsa_crt
============  ======  =======
shorter       114     0
same          0       227
past_1_to_63  3       0
past_64       3       29
past_over_64  3       0
============  ======  =======

=======  ==========  ==============  ======  ============  =====
Source   precompute  exponentiation  garner  verification  retry
=======  ==========  ==============  ======  ============  =====
pe_csa   0/0         1/23            0/0     3/0           0/6
pe_reg   14/12       3/88            0/0     4/0           13/74
pe_qadd  0/0         0/0             0/0     0/0           0/0
pe_pass  1/0         14/12           0/0     0/0           1/6
ring     0/0         0/2             0/0     0/0           0/0
feed     0/0         0/2             0/0     0/0           0/0
fixbus   2/2         1/5             2/0     0/0           8/0
fadd     132/4       21/4            74/0    7/0           272/0
res_mul  4/0         1/30            0/0     0/0           2/6
res_tag  6/0         8/5             0/0     3/0           48/2
res_ctx  0/0         0/0             0/0     0/0           0/0
seq      11/1        19/12           0/0     8/0           12/2
ecc      0/0         0/2             0/0     0/0           0/0
arr_ctl  2/0         8/2             0/0     2/0           0/0
verify   0/0         0/0             0/0     7/0           0/0
=======  ==========  ==============  ======  ============  =====

==============================================  ====
Bin                                             Hits
==============================================  ====
cg_crt.cp_pq.p_above_q                          199
cg_crt.cp_pq.p_below_q                          57
cg_event.cp_during.idle                         167
cg_event.cp_during.in_job                       8
cg_event.cp_kind.lock                           4
cg_event.cp_kind.reset                          167
cg_event.cp_kind.zeroize                        4
cg_event.x_kind_during.lock_x_idle              0
cg_event.x_kind_during.lock_x_in_job            4
cg_event.x_kind_during.reset_x_idle             165
cg_event.x_kind_during.reset_x_in_job           2
cg_event.x_kind_during.zeroize_x_idle           2
cg_event.x_kind_during.zeroize_x_in_job         2
cg_first.cp_after.lock                          1
cg_first.cp_after.lock_sweep_end                4
cg_first.cp_after.reset_release                 61
cg_first.cp_after.reset_sweep_end               62
cg_first.cp_after.zeroize_command               0
cg_first.cp_after.zeroize_sweep_end             5
cg_first.cp_port.axi                            8
cg_first.cp_port.axil                           125
cg_first.x_after_port.lock_sweep_end_x_axi      3
cg_first.x_after_port.lock_sweep_end_x_axil     1
cg_first.x_after_port.lock_x_axi                0
cg_first.x_after_port.lock_x_axil               1
cg_first.x_after_port.reset_release_x_axi       1
cg_first.x_after_port.reset_release_x_axil      60
cg_first.x_after_port.reset_sweep_end_x_axi     1
cg_first.x_after_port.reset_sweep_end_x_axil    61
cg_first.x_after_port.zeroize_command_x_axi     0
cg_first.x_after_port.zeroize_command_x_axil    0
cg_first.x_after_port.zeroize_sweep_end_x_axi   3
cg_first.x_after_port.zeroize_sweep_end_x_axil  2
cg_queue.cp_submit.fills_last                   2
cg_queue.cp_submit.refused_full                 3
cg_queue.cp_submit.refused_locked               5
cg_queue.cp_submit.refused_sweep                681
cg_queue.cp_submit.to_empty                     464
cg_queue.cp_submit.to_partial                   33
cg_retired.cp_retired.none                      460
cg_retired.cp_retired.pe_1                      25
cg_retired.cp_retired.pe_2                      2
cg_retired.cp_retired.pe_3                      0
cg_retired.cp_retired.pe_4                      0
==============================================  ====

Which runs reach which bins
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced build has MAX_WORDS 16 and 4 PEs, so ``make coverage-ci``
reaches the length classes of 1 word and the other odd and even lengths up
to 16 words, and no class from 32 words up. Of the full-size runs that
``make coverage`` adds, ``mul_target`` runs MONTMUL at 32, 64 and 128 words,
``rsa1024`` RSA_CRT at 32 words and ``rsa2048`` RSA_CRT at 64 words. The
classes of 33 and 127 words, MODEXP from 32 words up and RSA_CRT at 128
words are run only by ``test-top-perf`` (``lengths``, ``corners_full``,
``crt_full`` and ``rsa4096``), which ``make coverage`` does not run, so they
stay holes there as well. The alarm, retirement and first-cycle bins are
reached by the fault and retry tests, which run in the reduced build only.

The holes, grouped by reason (alarm bins as source/phase/flight):

- Missing test: no fault test raises an alarm of this kind. Not written.
  (2): ``cg_alarm.cp_source.pe_qadd``, ``cg_alarm.cp_source.res_ctx``
- Missing test: no fault test raises this source in this phase with this
  number of multiplications in flight. Not written. (58):
  ``arr_ctl/garner/one``, ``arr_ctl/precompute/two``, ``arr_ctl/retry/one``,
  ``arr_ctl/retry/two``, ``ecc/exponentiation/one``, ``ecc/garner/one``,
  ``ecc/precompute/one``, ``ecc/precompute/two``, ``ecc/retry/one``,
  ``ecc/retry/two``, ``ecc/verification/one``, ``fadd/retry/two``,
  ``feed/exponentiation/one``, ``feed/garner/one``, ``feed/precompute/one``,
  ``feed/precompute/two``, ``feed/retry/one``, ``feed/retry/two``,
  ``feed/verification/one``, ``fixbus/retry/two``,
  ``fixbus/verification/one``, ``pe_csa/garner/one``,
  ``pe_csa/precompute/one``, ``pe_csa/precompute/two``,
  ``pe_csa/retry/one``, ``pe_pass/garner/one``, ``pe_pass/precompute/two``,
  ``pe_pass/verification/one``, ``pe_qadd/exponentiation/one``,
  ``pe_qadd/exponentiation/two``, ``pe_qadd/garner/one``,
  ``pe_qadd/precompute/one``, ``pe_qadd/precompute/two``,
  ``pe_qadd/retry/one``, ``pe_qadd/retry/two``,
  ``pe_qadd/verification/one``, ``pe_reg/garner/one``,
  ``res_ctx/exponentiation/one``, ``res_ctx/exponentiation/two``,
  ``res_ctx/garner/one``, ``res_ctx/precompute/one``,
  ``res_ctx/precompute/two``, ``res_ctx/retry/one``, ``res_ctx/retry/two``,
  ``res_ctx/verification/one``, ``res_mul/garner/one``,
  ``res_mul/precompute/two``, ``res_mul/verification/one``,
  ``res_tag/garner/one``, ``res_tag/precompute/two``,
  ``ring/exponentiation/one``, ``ring/garner/one``, ``ring/precompute/one``,
  ``ring/precompute/two``, ``ring/retry/one``, ``ring/retry/two``,
  ``ring/verification/one``, ``seq/garner/one``
- Unreachable by design: Garner issues its vector operations and PROD with
  nothing in flight, and its one MM has no partner. (14):
  ``arr_ctl/garner/two``, ``ecc/garner/two``, ``fadd/garner/two``,
  ``feed/garner/two``, ``fixbus/garner/two``, ``pe_csa/garner/two``,
  ``pe_pass/garner/two``, ``pe_qadd/garner/two``, ``pe_reg/garner/two``,
  ``res_ctx/garner/two``, ``res_mul/garner/two``, ``res_tag/garner/two``,
  ``ring/garner/two``, ``seq/garner/two``
- Unreachable by design: the verification is one exponentiation in context N
  on chain 0, so one MM at most is in flight. (14):
  ``arr_ctl/verification/two``, ``ecc/verification/two``,
  ``fadd/verification/two``, ``feed/verification/two``,
  ``fixbus/verification/two``, ``pe_csa/verification/two``,
  ``pe_pass/verification/two``, ``pe_qadd/verification/two``,
  ``pe_reg/verification/two``, ``res_ctx/verification/two``,
  ``res_mul/verification/two``, ``res_tag/verification/two``,
  ``ring/verification/two``, ``seq/verification/two``
- Unreachable by design: VERIFY comes only from the compare at the end of
  the verification, a vector operation that issues with nothing else in
  flight and is never retried. (9): ``verify/exponentiation/one``,
  ``verify/exponentiation/two``, ``verify/garner/one``,
  ``verify/garner/two``, ``verify/precompute/one``,
  ``verify/precompute/two``, ``verify/retry/one``, ``verify/retry/two``,
  ``verify/verification/two``
- Unreachable by design: the only lock comes from an abort at the threshold,
  and lkb_top raises locked while the aborted job still runs, before its
  job_end. The completion record still carries the abort status. (1):
  ``cg_event.x_kind_during.lock/idle``
- Missing test: no MODEXP job has an exponent of exactly NBITS bits. Not
  written. (1): ``cg_exp.x_op_elen.modexp/same``
- Missing test: RSA_CRT jobs are blinded by 0 or 64 bits only. Not written.
  (1): ``cg_exp.x_op_elen.rsa_crt/past_1_to_63``
- Unreachable by specification: DBITS is at most PBITS + 64. (1):
  ``cg_exp.x_op_elen.rsa_crt/past_over_64``
- Missing test: every RSA_CRT job gives DBITS = PBITS or more, although the
  specification allows a shorter DBITS when dp and dq are shorter than p.
  Not written. (1): ``cg_exp.x_op_elen.rsa_crt/shorter``
- See the two zeroize_command bins of x_after_port. (1):
  ``cg_first.cp_after.zeroize_command``
- Missing test: the window reads of first_access are presented only after
  STATUS shows the lock, so none falls on the first locked cycle. Not
  written. (1): ``cg_first.x_after_port.lock/axi``
- Missing test: the window takes a read or write at once when it is idle, so
  an access held into the cycle after the command needs a burst still
  running in front of it, and no test arranges one. Not written. (1):
  ``cg_first.x_after_port.zeroize_command/axi``
- Missing test: the register agent's next access follows the write response,
  and in no run did it fall on the cycle after the command. Not written.
  (1): ``cg_first.x_after_port.zeroize_command/axil``
- Full size only, and no run of make coverage has it. Missing test in make
  coverage: test-top-perf, outside it, runs MODEXP at 128 words, RSA_CRT at
  33 and 128 words and corners at 127 words, and no test runs MODEXP at 32
  or 64 words. (12): ``cg_job.cp_len.words_127``,
  ``cg_job.cp_len.words_33``, ``cg_job.x_op_len.modexp/words_127``,
  ``cg_job.x_op_len.modexp/words_128``, ``cg_job.x_op_len.modexp/words_32``,
  ``cg_job.x_op_len.modexp/words_33``, ``cg_job.x_op_len.modexp/words_64``,
  ``cg_job.x_op_len.montmul/words_127``,
  ``cg_job.x_op_len.montmul/words_33``,
  ``cg_job.x_op_len.rsa_crt/words_127``,
  ``cg_job.x_op_len.rsa_crt/words_128``,
  ``cg_job.x_op_len.rsa_crt/words_33``
- Full size only: the reduced build has MAX_WORDS 16. In make coverage,
  mul_target reaches it. (4): ``cg_job.cp_len.words_128``,
  ``cg_job.x_op_len.montmul/words_128``,
  ``cg_job.x_op_len.montmul/words_32``, ``cg_job.x_op_len.montmul/words_64``
- Full size only: the reduced build has MAX_WORDS 16. In make coverage,
  mul_target and rsa1024 reach it. (1): ``cg_job.cp_len.words_32``
- Full size only: the reduced build has MAX_WORDS 16. In make coverage,
  mul_target and rsa2048 reach it. (1): ``cg_job.cp_len.words_64``
- Unreachable by specification: MONTMUL takes A and B below N. (1):
  ``cg_job.x_op_input.montmul/not_below_n``
- Full size only: the reduced build has MAX_WORDS 16. In make coverage,
  rsa1024 reaches it. (1): ``cg_job.x_op_len.rsa_crt/words_32``
- Full size only: the reduced build has MAX_WORDS 16. In make coverage,
  rsa2048 reaches it. (1): ``cg_job.x_op_len.rsa_crt/words_64``
- Missing test: the fault tests retire at most two PEs, and the full-size
  model, where more PEs can go, has no fault injector. Not written. (1):
  ``cg_retired.cp_retired.pe_3``
- Missing test: as for three PEs. In the reduced build four retired PEs
  would leave none active. Not written. (1): ``cg_retired.cp_retired.pe_4``

Run time
~~~~~~~~

The figures below come from the run of ``make coverage-ci``'s targets in
``build/cov-ci``, made in parts, one build at a time on three cores of a
machine shared with other work (load average 30 to 46), so they are not the
CI figure. The top-level coverage model took 7 to 13 minutes to build, the
datapath model about 3 minutes and each of the other unit models 1 to 2
minutes. The unit runs took 4.5 minutes three at a time, and the 62
top-level runs took about 40 minutes three at a time. ``make coverage-ci`` has not been
timed in one piece on eight cores, so its aim of a few minutes in CI is not
shown, and the builds alone suggest that it will take longer.
``make coverage`` has not been run: it adds the full-size top-level model and
the flat full-size datapath model, whose ordinary build is already the
longest in CI.

The line numbers above are those of the RTL that was measured. A change to
a module moves them, and the report then prints a note for every reason
that no longer names an uncovered point, and ``NO REASON RECORDED`` for
every new one.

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
A handshake output (READY, VALID) or ``irq`` at X fails the run in any cycle
after reset. A payload output (data, ID, response, last) is checked in the
cycles where its VALID is high only. AXI leaves the payload undefined
otherwise, and the read FIFO storage of the window and its write ID register
are not reset, so they are X until the first transfer. Those cycles are
counted and printed, and they do not fail the run. This is narrower than "no
X on any output". Making it hold would take a reset of those registers or a
gate on the payload outputs.

``scripts/gate_check.py`` gives the verdict. It fails on any compiler message
other than the three known lines about the specify paths of the sequential
cell models (timing is not simulated), on a log line it does not know, on a
missing summary, and on any mismatch, X or failed job.

==================  =========================================  ============
Run                 Result                                     Run time
==================  =========================================  ============
``gate-pe``, mm     6,160 rows compared, no mismatch, no X     929 s
``gate-pe``, prod   1,181 rows compared, no mismatch, no X     253 s
``gate-pe``, qloop  497 rows compared, no mismatch, no X       221 s
``gate-pe``, flush  1,946 rows compared, no mismatch, no X     482 s
``gate-top``        FAIL, stopped at cycle 2,367 (below)       52 min
==================  =========================================  ============

In the PE netlist 1,297 of the 1,665 flops are known after reset, and none of
them was X later in any run. The four replays ran side by side under
``make -j4 gate-pe``, which took 17 minutes in all with the compile of the
netlist (about 2 minutes) on a heavily loaded machine. A replay with one
output bit of one recorded row flipped fails as it should. The vectors were
recorded from seed 1 of each test.

``gate-top`` fails. On the netlist of the current RTL it passed reset and the
sweep (2,103 cycles), but at cycle 2,367, in the first AXI4 window write,
``s_axi_awready`` and ``s_axi_arready`` went X and stayed X, so the run made
no more progress, and it was stopped after 52 minutes. Control flops were X
from cycle 24 on, right after reset: ``alarm_reg`` of lkb_mmarray, and in
lkb_resid ``commit_slot_d_reg``, ``commit_slot_d2_reg`` and the stage code
``s1_code`` of a read stream. The cause has not been traced. The compile of the
netlist alone took 12 minutes. The testbench and the case file were run on the
RTL under Verilator (two-state, so the X checks see nothing), where both jobs
gave the expected results after 295 and 3,594 cycles, and the whole run took
6,138 cycles, 2,103 of them up to the end of the sweep. The run on the netlist
uses an earlier build of the testbench whose watchdog was 400,000 cycles and
whose log is written only at the end.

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
  parity, lkb_fadd's guard and the copy compare of anything but the written
  data, NINV, clash, ECC on lkb_fadd and exponent reads, a fix word with no
  fix pass, errors of a PE between passes on registers other than its
  operand words while both schedules run, and a retry that retires a PE.
  Both multiplications are issued again and overlap as before, so the cost
  stays near one multiplication: 143 cycles at s = 32 and 235 at s = 64 at
  the worst fault point (``test-datapath-full``, ``chainsrc``). That figure
  comes from a testbench stand-in for the ECC alarm with its chain tie
  cleared, not from each of these sources.
- The failing chain's multiplication runs to its end before its retry, so an
  early fault costs as much as a late one. The 4,095-cycle fallback for a dropped operation that never ends (review
  case C8) is covered by reasoning only.
- ``make campaign-recovery`` did not finish on the final RTL (commit
  942b5d8). It was stopped after 90 minutes on a loaded machine with 179
  of its 2,000 flips classified, the short runs first (151 with no effect,
  28 recovered, none in FAULT, wrong or hung). The recovery share, the
  retry costs and the wrong and hang counts of the final RTL are therefore
  not measured at full size. The last complete run, on the RTL
  before the held write of lkb_fadd, had three runs that ended in FAULT after
  flipping bit 16 of the row of e. A rollback of lkb_seq now reads that row
  again, and ``test-top-fault`` ``seq_erow`` makes the same flip in the
  reduced build, where the job recovers.
- The campaign's digest leaves out the datapath units' state. Its shortcut
  rests on two successive matches after every operation in flight at the
  flip has committed, and on the 2.5% of converged runs that are carried to
  the end. A run shifted by an odd number of cycles never converges, because
  the phase bits stay in the digest, so it runs to the end.
- ``make detect-fadd`` did not finish on the whole list of the final RTL
  (commit 942b5d8). It simulated 4,095 of the 134,132 collapsed faults before
  it was stopped, and on them the coverage is 96.15% (50 of 52), below the
  99% target. Both misses are stuck outputs of the held write data register
  (``u_fadd.wr_data`` bits 40 and 59), after the copies' compare, and
  corrupt a bank write with no alarm before the next commit decision. The
  coverage of 100.00% measured earlier comes from a random sample of 24,570
  faults on the RTL before the
  last timing changes of lkb_fadd (the zero detect of the lanes, the PRODNT
  bit and the held write). ``make detect-sample`` has not been run on the
  held write either. The whole list was run only by the earlier harness that
  simulated lkb_fadd alone. The harness credits neither an alarm that names one chain
  while the other chain has an operation in flight nor lkb_fmgr's own
  ``op_end`` failure, so its figure is a lower bound.
- A compare alarm of lkb_fadd's two copies names word 0, not the word
  index. The alarm that names one chain when only the written data differs
  has no test with two multiplications in flight. A stuck input net ahead of
  both copies (a ``rd_data`` bit, for example) corrupts both alike and is
  seen only by lkb_resid.
- A flip of the data in lkb_fadd's hold register, after the copies' compare,
  reaches the bank and is seen only by lkb_resid's write-path residue at
  ``op_end`` (``test-fadd-smoke``). The held request, bank, row and side are
  checked against the check copy's held address at the port.
- ``make detect-pe`` did not finish on the whole list of the final RTL
  (commit 942b5d8). It simulated 57,294 of the 308,458 collapsed faults (a
  random sample) before it was stopped, so the PE's coverage of 99.95% is
  measured on that sample only. Its seven misses, each with no alarm, are
  listed under "Detection coverage", five of them on the gated start of the fix
  pass and the inverted ``retired`` input. The PE trace has no retired
  neighbour.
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
- ``make synth`` meets 480 MHz at full size with only 88.7 ps to spare
  before placement, on the path from the retirement mask to the AXI4 window
  (``doc/synthesis.rst``). The PE's slack moves by about 200 ps between runs
  of nearly the same RTL, so the margin is not reliable.
- One PE synthesizes to about 62,000 cells (62,014 with the PE-local
  checks, ``make synth-pe``), so the 32 PEs are about 2 million cells
  against the architecture's estimate of about 300,000 for the whole array.
  The kept checker of the product tree (28,024 cells) is larger than the
  tree it checks (12,641). lkb_fadd doubles with its second
  copy, from about 12,200 to 25,193 cells (``make synth-fadd``).
- The layout of one PE (``make pnr``, ``doc/synthesis.rst``) was run once,
  on the PE before its local checks were added, and its result is given
  there. The top level is not laid out, and hold is checked only in the PE's
  layout.
- ``make synth`` at full size has not been run on the merged RTL, so its
  figures are those of the RTL before this change.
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
- MODEXP and the p and q contexts still build R^2 mod N by about s + 83
  modular doublings each.
- lkb_seq issues one cycle after a commit; issuing in the commit cycle broke
  value independence of the cycle count.
- Mutant row 29 is waived. eqy cannot prove it equivalent because it
  partitions at the microcode word, and ABC pdr on lkb_seq_step as one
  partition from reset did not finish in 20 minutes. The proof that the row
  changes no output of lkb_seq_step (``make formal``, ``seq_eqv``) rests on a
  hand-written invariant and is not part of CI.
- In the last run, ``pe_res_words`` and ``pe_res_fix`` were stopped
  undecided at the 30-minute limit of the run on the loaded machine, and
  ``reach_verify`` was stopped after about 50 minutes, having searched 23
  steps of the about 45 that a failed MONTMUL verification needs. ``make
  formal`` fails until a run decides them. ``make formal-ci`` does not
  include them.
- Checker soundness is proved lemma by lemma (``make formal``,
  ``checkers.sby``). The composition into the end check, the parities of the
  partial-product rows and the six-stage depth of lkb_res_check's left side
  are argued from the RTL in the Formal section, not proved. No proof runs the
  PE, the array and lkb_resid together.
- The netlist check treats a kept module's inputs as live, so a constant
  driven into it from the parent is not seen, and it shows that both copies
  of a pair exist, not that their compare reads them.
- The full-size top model verilates the PE as a library, which testbench code
  cannot reach into, so it has no fault injector and the fault tests run in
  the reduced build. The full-size datapath model stays flat for the same
  reason. It is the longest build, so ``test-datapath-full`` runs outside CI.
- ``make coverage-ci`` was run in parts on three loaded cores and has not
  been timed in one piece on eight, and ``make coverage`` (full size) has not
  been run. The monitor's last fix, which counts a lock or zeroize in the
  cycle of ``job_end`` as idle, was run on ``abort`` and ``first_access``
  only (see Coverage).
- Line coverage points with a missing test, not written: three recovery
  paths of lkb_seq (a rollback while a failed verification is held, a
  rollback from a checkpoint with bad parity, a microcode copy mismatch), a
  flip of lkb_mmsched's state to its unused code, and a clash of two pending
  lkb_fadd writes. The functional holes marked "Missing test" under Coverage
  have no test either.
- The coverage figures and the line numbers of ``dv/cov/lines.tsv`` were
  measured on the RTL before the held write of lkb_fadd, the retirement
  rule, the PE-local checks, the mask copies and the split of lkb_mmarray.
  ``make coverage-ci`` has not been run on the merged RTL, so its report will
  print ``NO REASON RECORDED`` for points that moved until the reasons are
  refreshed from a new run.
- A cold CI run takes more than the fifteen minutes aimed at on eight cores:
  one stopped run had taken 32 minutes before its last items, and the
  estimate for two cores is about 85 minutes (see "CI time"). Each of the 30
  drawn mutant rows rebuilds its unit's testbench almost whole, about 75
  CPU-minutes in all from an empty cache. ``formal-ci`` and ``coverage-ci``
  are therefore not part of ``make ci`` yet.
- Checker mutant rows 62, 63 and 64 survive ``test-seq``: with the compare of
  the prepared descriptor, the copies of the step counters or the microcode
  twin of lkb_seq turned off, every case still passes, so that test cannot
  fail for them. A test that kills each (a flip of the register against its
  copy, expecting the SEQ alarm first, as ``seq_issue`` and ``seq_frame`` do
  for other registers) has not been written or tried yet.
- Checker mutant rows 37 to 43, 45 to 50, 56 and 66 were not run on this
  change and are listed as not run in ``dv/mutants/mutants.tsv``.
- ``make gate-top`` fails. From X, the reduced top-level netlist leaves
  reset with ``alarm_reg`` of lkb_mmarray and the commit slot and stream
  stage registers of lkb_resid at X, and after the sweep the AXI4 window's
  ``s_axi_awready`` and ``s_axi_arready`` go X in the first window write,
  so no job runs (Gate-level check). The cause has not been traced.
- The AXI4 payload outputs (``s_axi_rdata``, ``s_axi_rid``, ``s_axi_rresp``,
  ``s_axi_rlast`` and ``s_axi_bid``) are X after reset until their first
  transfer, because the window's read FIFO storage and write ID register are
  not reset. ``make gate-top`` checks them only while their VALID is high.

Formal
------

``make formal`` runs SymbiYosys on four harnesses under ``dv/formal/`` and
prints one line per property with its engine, its result ("proved,
unbounded", or "reached" for a reachability task) and its run time. A
bounded pass, an undecided or timed-out proof and a task without a readable
result all fail the target. ``make formal-ci`` runs the release-gating proofs
and the checker lemmas that finish in a few minutes, and is meant to join
``make ci``. Each harness keeps its unit whole and drives every port from
free inputs, constrained only by the handshake the neighbouring unit follows.
The properties live in a module bound into the unit, with the history
registers they need, so every property is one expression. The same modules,
with ``FORMAL`` undefined, state them as concurrent SVA: those of lkb_seq in
``rtl/checkers/lkb_formal_mirror_chk.sv``, those of the PE in
``lkb_formal_pe_chk.sv`` and those of lkb_resid in ``lkb_formal_res_chk.sv``,
and every top-level test runs them. ``make formal-sva`` also binds the
lkb_regs and lkb_seq properties into the ``test-regs`` and ``test-seq``
testbenches, where both pass on seed 1 (30,142 checks and 80 cases). The
reduced top-level tests of ``test-top`` and ``test-top-retry`` pass with the
new checkers bound in.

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
sequencer alarm is raised is covered, so the earlier assumption that no such
commit comes is gone.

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
stalls to keep it short, and ``reach_verify`` finds a completion with VERIFY.
Both are written as assertions that are expected to fail, because this
version of yosys-witness cannot turn abc's counterexample into a trace
(``aigsmt none``).

Checker soundness
~~~~~~~~~~~~~~~~~

A proof that no parity or residue check of the PE alarms on a fault-free run
would need the solver to reason through the two 32x32 multipliers of the
product stage, and that is out of reach. So we split it. Every lemma below
holds for all inputs, with the operand parities of a tree taken as right, and
is proved by k-induction in ``dv/formal/checkers.sby``:

===================  ==========================================================
Property             Meaning
===================  ==========================================================
``layer_quiet_W``    A 3:2 group of width W (65, 38 and 35, the product,
                     accumulate and high trees) never raises its layer alarm
``layer_exact_W``    When the group's three inputs add up to less than 2^W, its
                     sum and carry add up to exactly that, and the predicted
                     parities of both outputs equal their real parities
``layer_exact_65_``  The same for the last layer of the product tree, which
``last``             passes predicted parities on instead of checking them
``acc_quiet``        lkb_mmpe_acc as a whole: neither the accumulate nor the
                     high tree ever alarms, for every input value
``acc_parity``       The four output parities of lkb_mmpe_acc equal the real
                     parities of its outputs
``delay_quiet``      The fix-pass delay line never raises its parity alarm
``qadd_agree``       lkb_mmqadd equals the quotient adder of lkb_mmpe
``res_add``          lkb_res_add gives a + b modulo 2^16-1
``res_fold``         A 16x16 product folded by lkb_res_add is the product
                     modulo 2^16-1
``res_sums``         The quotient, write-row and encoded-row sums of
                     lkb_res_check equal the sums of their inputs modulo
                     2^16-1
``res_settle``       The left side of the end check is taken only after its
                     operands have held still for its six pipeline stages
``res_decide``       A settled end check of an array operation fails exactly
                     when the write residue and the left side differ modulo
                     2^16-1
``pe_res_words``     The PE's input and output word residues, kept in
                     carry-save form, equal the sums of the words modulo
                     2^16-1
``pe_res_delta``     The expected change of a pass equals the folded products
                     less the quotient residue, stage by stage
``pe_res_pass``      The pass check alarms exactly when the output residue
                     differs from the input residue plus the change
``pe_res_fix``       The same for the fix pass, with \|N\| from the bus words
                     and \|q_f\| from the multiplier registers
``pe_res_reduce``    The reduction by folding 16-bit digits, which the PE
                     lemmas use in place of a remainder, equals the remainder
                     modulo 2^16-1
===================  ==========================================================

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
2^16-1. The residue adders are exact (``res_add``, ``pe_res_words``), a
folded product is the product of the residues (``res_fold``), and
multiplication respects congruence, so the left side formed after settling
(``res_settle``) is \|A\|·\|B\| + (\|Q\|·\|N'\| + \|q_f\|)·\|N\| modulo
2^16-1, and the sums of the write stream give \|T'\| (``res_sums``). The
array's identity 2^64·A·B + (Q·N' + 2^(32m)·q_f)·N = T'·2^(32m+64) reduces to
equality of those two residues, so the check passes (``res_decide``). The
same argument with the per-pass identity gives ``pe_res_pass`` and
``pe_res_fix``. What is not proved is the composition itself: no proof runs
the PE, lkb_resid and the array together, the row parities above are read
from the RTL, and the six-stage depth of the left side is read from
lkb_res_check. Stated directly on lkb_res_check, the left side modulo
2^16-1 with the multipliers inside did not finish in ten minutes with
bitwuzla, which is why it is split into ``res_settle`` and ``res_fold``.

The table gives the last run of every task on the current harnesses:
``make formal-ci`` with ``FORMAL_JOBS=2`` (31 minutes of wall time), and
the other tasks of ``seq.sby`` and ``checkers.sby`` started by hand with sby.
The machine was shared and its load average stood at about 45 on eight
cores throughout, so these run times are several times those of a quiet
machine. An earlier run of the same lemmas, before the last changes to the
harness files, took 7 to 106 s for each lemma of the trees, the adders and
lkb_res_check, 332 and 592 s for ``pe_res_delta`` and ``pe_res_pass``, and
27 to 324 s for each release-gating task. lkb_regs and ``seq_eqv`` were not
run again, because neither their RTL nor their harnesses changed.

=======================  =================  ===========  ===================  =========
Task                     Engine             Depth        Result               Run time
=======================  =================  ===========  ===================  =========
``open_verified``        smtbmc yices       unbounded    proved               318 s
``open_no_fail``         smtbmc yices       unbounded    proved               320 s
``open_count``           smtbmc yices       unbounded    proved               561 s
``fail_status``          smtbmc yices       unbounded    proved               708 s
``fail_cleared``         smtbmc yices       unbounded    proved               976 s
``ok_opened``            smtbmc yices       unbounded    proved               895 s
``reach_open``           abc bmc3           reach        reached, step 30     1109 s
``reach_verify``         abc bmc3           -            not finished         -
``layer_quiet_65``       smtbmc bitwuzla    unbounded    proved               155 s
``layer_exact_65``       smtbmc bitwuzla    unbounded    proved               105 s
``layer_exact_65_last``  smtbmc bitwuzla    unbounded    proved               307 s
``layer_quiet_38``       smtbmc bitwuzla    unbounded    proved               152 s
``layer_exact_38``       smtbmc bitwuzla    unbounded    proved               220 s
``layer_quiet_35``       smtbmc bitwuzla    unbounded    proved               255 s
``layer_exact_35``       smtbmc bitwuzla    unbounded    proved               266 s
``acc_quiet``            smtbmc bitwuzla    unbounded    proved               543 s
``acc_parity``           smtbmc bitwuzla    unbounded    proved               560 s
``delay_quiet``          smtbmc bitwuzla    unbounded    proved               695 s
``qadd_agree``           smtbmc bitwuzla    unbounded    proved               558 s
``res_add``              smtbmc bitwuzla    unbounded    proved               562 s
``res_fold``             smtbmc bitwuzla    unbounded    proved               870 s
``res_sums``             smtbmc bitwuzla    unbounded    proved               660 s
``res_settle``           smtbmc bitwuzla    unbounded    proved               707 s
``res_decide``           smtbmc bitwuzla    unbounded    proved               716 s
``pe_res_words``         smtbmc bitwuzla    -            not finished         -
``pe_res_delta``         smtbmc bitwuzla    unbounded    proved               37 s
``pe_res_pass``          smtbmc bitwuzla    unbounded    proved               1402 s
``pe_res_fix``           smtbmc bitwuzla    -            not finished         -
``pe_res_reduce``        smtbmc bitwuzla    unbounded    proved               377 s
=======================  =================  ===========  ===================  =========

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
``S_ISSUE``, ``open_verified`` is no longer proved. Without the
``(x & y & z)`` term of a group's tester, ``layer_quiet_65`` fails at step 2.
With the carry input of lkb_mmqadd dropped, ``qadd_agree`` fails, and without
the end-around carry of lkb_res_add, ``res_add`` fails. With the settle count
of lkb_res_check at 5 instead of 6, ``res_settle`` fails. On a copy of
lkb_regs without the full check on submission, ``jq_response`` fails, and
with the FIFO head read one entry late ``jq_order`` and ``cq_order`` are left
undecided, which ``make formal`` reports as a failure.
