Design review record
====================

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan (operations meeting on the
same state, full queues, errors and resets in mid-operation) and recomputed
its budgets. A second reading of the plan against the requirements added the
cases R1 to R5. Each row gives the failing case, its severity, the fix and the
test or run that covers it, by its make target and, where the target runs
its tests by name, the test's name. A row that no test covers says so, and is
listed in the known issues of ``verification.rst``. ``make test-review``
checks that every name in the last column exists.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With three PE stages after the quotient (partial products, tree,
       accumulate), q_(k+2) resolves five cycles after q_k. The start spacing
       becomes three and a 2,048-bit multiplication takes about 285 cycles.
     - High
     - Resolve from the upstream link, one product stage with both arrays and
       the whole carry-save tree, and an accumulate stage whose register is the
       link.
     - ``test-datapath`` ``qloop`` (PE k+2 resolves exactly four cycles after
       PE k); ``make synth-pe`` for the stage timing.
   * - 2
     - To-Montgomery with R^2 mod N as B read from MD while MD also streams Ñ
       and N asks three words per cycle of a two-word bank.
     - High
     - MD carries modulus streams only. R mod N and R^2 mod N live in TB.
       Every stream counts against its bank's budget.
     - Bound bank-budget assertion in lkb_opmem's checker, active in every test
       that includes lkb_opmem (``test-opmem``, ``test-top``). With the
       assertion silenced on a mutant copy ``test-opmem`` fails (checker
       mutant row c69).
   * - 3
     - An RSA-2048 CRT signature with dp and dq blinded by 64 bits takes about
       370,000 cycles with one multiplication in flight, over the 360,000 limit.
     - High
     - The p and q chains run two multiplications in flight.
     - ``test-top-perf`` ``rsa2048`` and ``rsa4096`` (blinded exponents,
       cycle counts against the limits).
   * - 4
     - A 1,056-bit key has 17-word primes, setup assumed the top bit of a prime
       is set, and the two-word formal build could not run CRT.
     - Medium
     - The descriptor gives the bit lengths of N, p and q. Contexts start at
       one word and setup starts from 2^(bitlen-1).
     - ``test-top-perf`` ``crt_full`` (1,024-, 1,056- and 2,080-bit RSA_CRT
       jobs); ``test-top`` ``crt`` (one-word primes in the reduced build). The
       formal cover is not built.
   * - 5
     - A flipped bank or address select makes release copy p or m_p into the
       output slot with success status. A flipped window index multiplies by the
       wrong table entry. A dropped write leaves a stale value. None was checked.
     - High
     - Slot tags checked on every read stream. S is written to the output slot
       and verified there. Release needs the operation count. The window decode
       is duplicated.
     - ``test-top-fault``: ``selects`` (MODEXP) and ``selects_crt`` flip the
       bank and address selects, write enables and row selects of the release
       write, and the window index.
       Every MODEXP and MONTMUL release now reads the output region back and
       compares it before the region opens. With the slot tag check silenced
       on a mutant copy ``test-datapath-reduced`` ``fault_tag`` fails
       (checker mutant row c57), and with the window decoder compare silenced
       ``test-seq`` fails (row 66).
   * - 6
     - A stuck partial-product gate in one PE is invisible to the layer parity
       checks. Only the end check fires, no PE is named, every job aborts and the
       engine locks. A stuck fix-bus bit retires one innocent PE after another.
     - High
     - Per-pass residue check in every PE names it. Ring buffer, feed and fix
       bus alarms have their own sources and never retire.
     - ``test-datapath`` ``fault_pp`` (forced partial-product fault names its
       PE);
       ``test-top-fault``: ``retire``, ``retire_second`` and ``fixbus``.
       With the per-pass check silenced on a mutant copy
       ``mmarray_smoke`` fails in its reduced build (checker mutant row c51).
   * - 7
     - Zeroize during a job left it and eight queued jobs running on zeroed
       keys, and a submission in the first cycle after reset raced the sweep.
     - High
     - Zeroize and lock stop the sequencer and cancel the running and queued
       jobs with a status that is not an abort, except a running job whose
       abort has already been decided (Z2). The sweep owns every port and
       submission is refused until it ends.
     - ``test-regs`` ``first_cycle_after_reset`` and ``submit_at_sweep_end``;
       ``test-opmem`` ``reset`` and ``sweep`` (access in the first cycle after
       reset and after the sweep); ``test-top`` ``zeroize`` (zeroize with a
       full queue).
   * - 8
     - A fault that the concurrent checks miss gives verification failures
       that never count toward the lock. A double-bit error in release left half
       of S readable next to a fault status.
     - Medium
     - A verification mismatch is an abort. Every ending other than success
       clears the output slot before the completion, or leaves it to the sweep
       after a zeroize or lock, and the slot reads as zero until then.
     - ``test-fmgr`` (VERIFY aborts and counts toward the lock);
       ``test-top`` ``abort`` (a wrong dp ends in VERIFY); ``test-top-fault``
       ``abort_lock`` and ``abort_release``.
   * - 9
     - With eight jobs queued and one running, nine completions can be due
       while the completion queue holds eight.
     - Medium
     - A job starts only when a completion entry is free for it.
     - ``test-regs`` ``job_queue_full`` and ``cq_full``; ``test-top``
       ``queue`` (full job queue with no completion read, then reads).
   * - 10
     - 2,000 RSA-2048 jobs of about 300,000 cycles cannot run in the CI budget.
     - Medium
     - The recovery campaign is its own make target, restarting each run from
       a snapshot of the fault-free simulation at its flip, taken by
       ``fork()`` because Verilator's ``--savable`` refuses ``--timing`` and
       class objects. A run ends early once its state digest matches the
       fault-free run at two successive commits. CI runs a small sample.
     - ``make campaign-recovery`` (outside CI) and
       ``campaign-recovery-sample`` in CI.
   * - 11
     - A reduced layout build with flops for memories passes 40,000 cells and
       never times the SRAM path.
     - Medium
     - The layout build keeps the real macros with two PEs, or goes unit by
       unit from one configuration.
     - No test. The layout is run on one PE alone (``make pnr``), which holds
       no SRAM, so no layout times the SRAM path.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A flipped iteration counter starts the fix pass after s+2 iterations
       instead of s+3. The result is off by a factor of 2^32, which is 1 modulo
       2^16-1, so every residue check passes and MODEXP releases it.
     - High
     - Duplicated iteration and word counters in the array, compared every
       cycle, and a count check of iterations and result words before the last
       word leaves (ARR_CTL).
     - ``test-top-fault`` ``r1_iter``: the flip raises ARR_CTL and the retry
       completes the job.
   * - R2
     - One flip in the exponent word, after SECDED, changes a window in both
       decoders at once. The job length register has the same weakness.
     - High
     - Each exponent row is read twice into separate registers feeding the two
       decoders. The job lengths and the rest of the job state are held under
       SECDED and written back corrected, so a single flip never reaches the
       program.
     - ``test-top-fault`` ``r2_exponent`` (rolled back, correct result),
       ``r2_length`` and ``len_flip`` (a single flip is corrected and the job
       completes; a double flip ends in FAULT with no output).
   * - R3
     - After a lock or zeroize, a completed signature reads as zeros with OKAY,
       because its slot is still open while the sweep cleared it.
     - Medium
     - Every output region closes when a sweep starts, and the slot state is
       checked on every read beat.
     - ``test-regs`` (output region closed by the sweep, beat by beat);
       ``test-top-fault`` ``r3_sweep``.
   * - R4
     - A permanent fault in lkb_fadd also fails the clear of the output slot,
       so an aborted job never completes or keeps raising the abort counter.
     - High
     - The output slot is cleared by lkb_opmem's slot-clear writer, outside
       lkb_fadd and the retry path.
     - ``test-opmem`` ``clear`` (slot-clear writer); ``test-top-fault``
       ``r4_fadd`` (one
       FAULT completion, the abort counter rises by one).
   * - R5
     - One flipped bit in a stored slot tag fails every retry of every
       operation that reads that slot, so the job aborts.
     - Medium
     - Slot tags are stored with SECDED, corrected on read and written back.
     - ``test-top-fault`` ``r5_tag`` (a flipped tag bit after the window
       precompute, the job completes).

Review of the first landing
---------------------------

The first complete block was read as a production design. Each finding below
came with a failing case, and each fix has its test.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The array took one multiplication at a time, so the p and q chains of
       RSA_CRT never overlapped and an RSA-2048 signature took 384,493 cycles.
     - High
     - Two schedules, one per chain, share the ring. The second operation
       starts once the first has left slot 0, and the sequencer issues an MM
       of either chain while the other chain's MM is in flight.
     - ``test-datapath-full`` ``inflight``; ``test-top`` ``rsa2048`` and
       ``test-top-perf`` ``rsa2048`` and ``rsa4096`` against the limits.
   * - L2
     - The sequencer spent an extra cycle on control steps, read exponent rows
       in line and set up the N context of RSA_CRT in full.
     - Medium
     - Look-ahead issue one cycle after a commit, exponent rows read in the
       background, and R^2 mod N joined from the prime contexts by Garner.
     - ``test-seq`` (issue gap checked after every commit); ``test-top``
       ``rsa2048`` (cycle count against its limit).
   * - L3
     - A retired PE passed its words on through a mux, so words crossed
       several PEs in one cycle (-6,505 ps at 480 MHz), and a ring of two
       active PEs at s = 127 overflowed the ring buffer.
     - High
     - A registered bypass beside every PE, outside it, with the delay of one
       start spacing; passes are scheduled by physical slot, so the ring
       buffer size holds for every mask.
     - ``test-datapath-full`` ``mmfew``; ``make synth-reduced``.
   * - L4
     - Synthesis merged the duplicated quotient adder with the main one and
       tied PE_QADD low. Other duplicates and the state codes could go the
       same way.
     - High
     - Every duplicate and checker sits in a kept module or is held
       complemented, and no state register is re-encoded.
     - Netlist check of ``make synth``, ``make synth-reduced`` and
       ``make synth-pe``.
   * - L5
     - lkb_fadd's vector results were tagged on trust: a flipped CANON or DBL
       result, or a flipped shared control register, was released with
       status OK.
     - High
     - Each vector result's residue is predicted from the operand residues
       and the final carry or branch and checked before commit. The shared
       control registers carry parity and the flags a second derivation.
     - ``test-top-fault`` ``vec_faults`` and ``fadd_ctl``;
       ``test-fadd-smoke``, ``test-resid-smoke``.
   * - L6
     - A stuck fix-bus bit also raised PE_CSA naming the fix PE, and a PE whose
       fault showed only in fix passes was never named.
     - High
     - The PE checks the fix-bus word's parity at its own input and reports
       FIXBUS with no PE. The fix pass has its own residue check, which names
       the PE.
     - ``test-top-fault`` ``fixbus_perm`` (no PE retired) and ``fixpass_pe``
       (that PE retired, correct result); ``mmarray_smoke``.
   * - L7
     - A flip on the write path during exponentiation was committed with a
       good tag, and every retry of the next operation read the bad data.
     - High
     - The residue of the words at the SECDED encoder is checked against the
       result's residue before commit, so the producing operation is retried.
     - ``test-top-fault`` ``wrpath_flip``; ``test-opmem`` ``wres``.
   * - L8
     - The valid bits of the slot tags had no code, so one flip failed every
       retry of a read of that slot.
     - Medium
     - The 64 valid bits share one SECDED word, corrected and written back.
     - ``test-top-fault`` ``tagvalid_flip``; ``test-resid-smoke``.
   * - L9
     - The PE's pass counters were single, and an MM's len_b was not range
       checked.
     - Medium
     - Complemented counter copies compared every cycle; len_b checked like
       the other lengths.
     - ``mmarray_smoke``; ``test-datapath`` ``fault_len``; ``test-top-fault``
       ``mm_lenb``.
   * - L10
     - A retry after a failed verification rolled lkb_seq back past the
       failed compare, and the slot could open with the expected operation
       count. Release relied on lkb_fmgr always aborting on VERIFY.
     - High
     - A failed compare is final in lkb_seq: a retry then ends the job with
       VERIFY and a cleared slot, and an abort wins over a retry in the same
       cycle.
     - ``make formal`` ``open_verified``, ``open_no_fail``,
       ``fail_status`` and ``fail_cleared`` (proved unbounded by
       k-induction, with the retry of one chain free).

Review of the retry of one chain
--------------------------------

The retry of one chain changes the recovery architecture, so it was reviewed
the same way before it landed. The change drops the failing chain's
multiplication at its ``op_end`` and issues it again alone, while the other
chain runs on and commits (``design.rst``, fault manager and array flush).
The budget was recomputed first. The worst alarm comes at the last word of
the second multiplication of a pair, where a drop at once would save nothing.
The retry then runs alone, so it costs one multiplication plus the decision
and the issue, about 130 cycles at s = 32 against 226 and about 232 at s = 64
against 328. An alarm in the first multiplication lets the second one run on,
and the retry follows it into the ring 107 (s = 32) or 209 (s = 64) cycles
after its start, as any second operation does, which stays below those
figures. The ring buffer holds the words of one operation's rounds at a time
whatever the retry does, so its size is unchanged. The cases below were
worked through the RTL, and each row gives the outcome.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome
     - Severity
     - Fix, or reason for none
     - Covered by
   * - C1
     - An alarm on chain 0 opens a chain flush, then chain 1 alarms before
       chain 0's operation has ended. The alarm cannot be taken by the chain
       flush, so lkb_fmgr flushes the datapath, keeps the event open and
       counts a failure for both chains. lkb_seq rolls back to the oldest
       checkpoint and both are issued again. Correct result.
     - None
     - None needed.
     - ``test-fmgr`` (chain flush, other chain alarms)
   * - C2
     - A chain flush opens on the older chain in the cycle in which the
       younger chain ends cleanly. The younger chain's commit went out at
       once, before the older operation, and lkb_seq raised SEQ reason 7
       (commit out of order), so the job fell back to a rollback.
     - Medium
     - The hold of a younger commit also covers the cycle in which the chain
       flush opens, so commits stay in issue order.
     - ``test-fmgr`` (commit in the alarm cycle)
   * - C3
     - The retried operation fails again at the same PE and word while the
       other chain's passes use that PE. The mask may only change with the
       array idle, so the decision falls back to the full flush: both chains
       are dropped, the PE is retired, and both are issued again. Correct
       result. The two operations overlap again as before, so the retry
       costs about one multiplication plus the flush.
     - Low
     - None needed.
     - ``test-fmgr`` (chain flush, retirement); ``test-top-retry``
       ``retry_same_pe``
   * - C4
     - The dropped operation's failure is its chain's third. The decision
       falls back to the full flush, which aborts the job with FAULT and
       clears the output slot. Zeroize during a chain flush stops lkb_seq,
       flushes and cancels as usual, and clears the held commit and the
       pending retry.
     - None
     - None needed.
     - ``test-fmgr`` (third failure, zeroize)
   * - C5
     - A sequencer alarm arrives during a chain flush, or while the retried
       operation waits for its issue. It falls back to the full flush and
       rollback. The rollback is exact because the other chain's commit was
       in issue order, and lkb_seq drops its pending re-issue.
     - None
     - None needed.
     - ``test-fmgr`` (sequencer alarm); ``test-seq`` ``retry-one`` for the
       re-issue itself; ``test-top-retry`` ``retry_rollback`` (a sequencer
       alarm a cycle before, at and a cycle after the retry of one chain);
       ``make formal`` ``open_verified`` and ``open_no_fail`` (release
       gating), whose harness leaves the retry of one chain, the commits and
       the alarm timing free, so every release in these cases follows a
       passed compare
   * - C6
     - A PE between passes forwards operand words of either chain and names
       the chain of its last pass. A parity alarm there named chain 0 for a
       word of chain 1, and chain 1 could have committed with the flipped
       word.
     - High
     - ``alarm_one`` is set only for errors of PEs that ran a pass of the
       named chain in the two cycles the errors report on, with the chain
       unchanged. Any other error falls back to the full flush.
     - ``test-datapath`` ``chainretry`` (faults in a pass are tied to their
       chain, the pair commits the right values)
   * - C7
     - The array and lkb_resid send one alarm record per cycle. An error of
       the other chain in the same cycle lost the priority selection and
       was never seen by lkb_fmgr, so that chain would commit.
     - High
     - ``alarm_one`` is computed over every error of the cycle, and it is
       clear when any error other than the selected chain's PE errors is
       present.
     - ``test-top-retry`` ``retry_two_chains`` (PE errors of both chains in
       one cycle flush both and recover, and the error log keeps both, F2)
   * - C8
     - A fault in control leaves the dropped operation running forever (a
       start with an empty A queue, a count error). Control errors
       (ARR_CTL, RING, FEED, FIXBUS, FADD from the guard, RES_TAG) never
       open a chain flush. A dropped operation that has not ended after
       4,095 cycles falls back to the full flush. A job that stops in any
       other way is flushed and aborted at the progress limit of lkb_fmgr
       (8,191 cycles with no issue, end, commit, retry or alarm).
     - None
     - None needed.
     - No test of the 4,095-cycle fallback, by reasoning only. The progress
       limit: ``test-fmgr`` (progress limit), ``test-top-fault``
       ``seq_ckpt`` (a job stopped after a SEQ alarm ends in FAULT)
   * - C9
     - The dropped operation writes its D slot. No operation in flight reads
       it (the join rule of lkb_seq), its tag is not written because it does
       not commit, and the retry writes it again.
     - None
     - None needed.
     - ``test-top-fault`` ``chain_retry``

   * - C10
     - A ring buffer word popped for chain 0's round fails its parity while
       chain 1 is in flight. It flushed both. The buffer holds the words of one
       operation's rounds at a time and a popped word goes only to that round's
       passes, so the RING alarm now names the chain of the popping round with
       ``alarm_one``, and chain 0 is retried alone. A pointer fault can make
       chain 1 read a wrong word too, but it does so with or without this
       parity error, and chain 1's end check and the ring count checks
       (ARR_CTL) see it either way.
     - Low
     - RING from the buffer is tied to the popping chain. RING from a retired
       slot's bypass still flushes both, because the slot records no chain.
     - ``test-datapath`` ``chainsrc`` (ring buffer, s = 64 in the full build);
       ``test-top-fault`` ``chain_sources`` (ring buffer, 512-bit key)
   * - C11
     - A B or Ñ word in the feed register, or an A word at a pass start, fails
       its parity. It flushed both. The feed register holds the words of one
       schedule's round, and the A word belongs to its schedule's pass, so
       FEED now names that chain with ``alarm_one``. A fault that makes the
       other schedule load the feed in the same cycle corrupts a word of the
       round that really uses it, and the passes of that round fail their
       per-pass checks, which take \|B\| and \|Ñ\| from the tags.
     - Low
     - FEED from the feed register and the A word is tied to its chain. FEED
       from a retired slot's bypass still flushes both.
     - ``test-datapath`` ``chainsrc`` (feed, a known failure in the full
       build, C16); ``test-top-fault`` ``chain_sources`` (feed)
   * - C12
     - A fix-bus word fails its parity at the array register or at the fix
       PE's input. It flushed both. Only one fix pass uses the bus at a time,
       because the second operation goes only after the first has read its
       last N row, so FIXBUS now names the chain of the fix pass. A word in
       the array register with no fix pass running is not tied. While a PE
       sees a bad fix word it drops its other checks for the rest of the pass
       (the known issue of the fix input), and the other chain now commits
       instead of being flushed. That needs a second, independent fault in
       the same PE and pass, and the other chain's end check still sees a
       wrong operand word.
     - Low
     - FIXBUS is tied to the chain of the fix pass (``fix_live_reg`` beside the
       bus register, the PE's own pass chain at its input).
     - ``test-datapath`` ``chainsrc`` (fix bus); ``test-top-fault``
       ``chain_sources`` (fix bus); ``fixbus_perm`` still ends in an abort
       with no retirement
   * - C13
     - A tag check fails on a read stream of chain 0. It flushed both, because
       a bank or address select fault could be shared. Every stream is summed
       and checked on its own, so a select fault that reaches a read of chain 1
       fails chain 1's own check before chain 1 can commit. A flipped sideband
       chain bit moves the row's residue to the other chain's sum, and both
       fail. RES_TAG now sets ``alarm_one`` when every failing check of the
       cycle names one chain. A slot corrupted by an earlier write fails every
       retry and the job aborts, as it did with the full flush.
     - Low
     - RES_TAG is tied to the chain in the stream's sideband. Checks of both
       chains in one cycle still flush both.
     - ``test-datapath`` ``chainsrc`` (tag check); ``test-top-fault``
       ``chain_sources`` (tag check); ``test-fmgr`` (tied sources)
   * - C14
     - A SECDED double error on an array read of chain 1. It flushed both. The
       word goes to one multiplication of chain 1 only, so the ECC alarm now
       sets ``alarm_one`` for reads of the four array ports. Exponent words
       (SEQ_E) steer both chains and lkb_fadd reads have no pair in flight, so
       those still flush both. A double error stored in the macro fails every
       retry and ends in an abort, as before.
     - Low
     - lkb_opmem keeps, beside each bank's chain bit, whether the read came
       from an array port, and ties the alarm when every failing word of the
       cycle is such a read of one chain.
     - ``test-opmem`` ``ecc``; ``test-datapath`` ``chainsrc`` (ECC);
       ``test-top-fault`` ``chain_sources`` (ECC on MD); ``test-fmgr``
   * - C15
     - A result word of chain 0 fails its parity on the way to lkb_fadd. It
       raised ARR_CTL, which flushed both. The word belongs to the operation
       whose PE emitted it, so the result word parity now names that chain
       with ``alarm_one``. Two PEs emitting in one cycle, and every other
       ARR_CTL check, still flush both. A flipped chain bit on the result
       stream sends the word to the other chain's sums, and both end checks
       fail.
     - Low
     - The result word parity is taken out of the shared ARR_CTL checks and
       tied to ``res_chain_reg``.
     - ``test-datapath`` ``chainsrc`` (result word); ``test-top-fault``
       ``chain_sources`` (result word)
   * - C16
     - In the full build a bad feed word of chain 0 also fails the operand
       parity of the PEs between passes that forward it down the ring, and
       those errors are not tied (C6), so the feed fault flushes both chains.
       While only chain 0's schedule runs, every word that such a PE or a
       retired slot's bypass forwards belongs to chain 0, or to chain 1's last
       round after all its passes have ended, where nothing reads it. The
       errors are now tied to the chain whose schedule ran alone in the cycle
       and the two before, and the alarm names that chain rather than the
       slot's recorded one. While both schedules run they still flush both,
       as C6 requires. In ``chainsrc`` the bad word reaches the last PEs after
       the other schedule has started, so the same fault points still flush
       both (5 of 20 per chain order at s = 32, 8 of 52 at s = 64).
     - Medium
     - ``lone_run`` in the array's alarm logic, from the running flags of the
       two schedules over three cycles. The forwarded words now carry their
       chain (A2).
     - ``test-datapath-full`` ``chainsrc`` (feed)

Review of the lockstep copy of lkb_fadd
---------------------------------------

lkb_fadd now runs two copies of the unit on the same inputs. The main copy
drives every output and the other copy's outputs are compared with it in the
next cycle. The change adds a check after every existing one, so the review
looked for results that leave the unit before the compare has seen them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome
     - Severity
     - Fix, or reason for none
     - Covered by
   * - L1
     - A fault corrupts the last word of an operation. The compare alarm
       comes a cycle after the copies emit the write, and lkb_fmgr decides the
       commit four cycles later, so the operation is retried before its
       result is consumed.
     - None
     - None needed. The margin is asserted at every commit (H3).
     - ``make detect-fadd``; ``test-fadd-smoke`` (stuck bits in one copy,
       which fails with the compare silenced, checker mutant row c58);
       ``lkb_fadd_commit_chk`` in every test of ``test-top``
   * - L2
     - A flip of the destination bank or row in the main copy sends a write
       to another slot before the compare alarm. The retry writes the right
       slot again but not the one that was overwritten, and no tag check saw
       the damage before the verification, which ended the job in VERIFY.
     - High
     - Fixed: every write is held a cycle and goes out only once the compare
       has passed (H1).
     - ``test-top-retry`` ``retry_dst_bank`` (16 fault points in RSA_CRT)
       and ``retry_dst_bank_exp`` (20 in MODEXP), all recovered
   * - L3
     - A flip of the phase bit in one copy leaves the copies reading on
       different phases. The compare raises FADD, and at the flush a vote of
       the two phase bits and a complemented spare puts every copy back on
       the majority, so the retry reads on the right phase.
     - Medium
     - Vote at the flush.
     - ``test-fadd-smoke`` (phase flip and repair); ``test-top-fault``
       ``fadd_ctl``
   * - L4
     - A stuck input net that feeds both copies corrupts both alike, and the
       compare cannot see it. Read data is checked by SECDED and the slot
       tags, and the written result by lkb_resid's write-path residue.
     - Low
     - None: the checks outside the unit cover these nets.
     - No test, by reasoning only.

Review of the retirement rule, the error log and the row of e
-------------------------------------------------------------

Three recovery gaps that were listed as known issues, each worked through with
the failing case from its test. The rows give the case as it was and what it
does now.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome
     - Severity
     - Fix, or reason for none
     - Covered by
   * - F1
     - A stuck bit in PE 2 appears in the middle of a pass. The original
       fails at word 3, the retry meets the fault from its start and fails at
       word 0, and the rule that compared the PE and the word never retired
       PE 2. The second retry failed as well and the job ended in FAULT. The
       next job retired the PE.
     - High
     - The PE alone decides: the first alarms of the original and of the
       first retry name the same PE, at any word. Two transients that hit one
       PE in those two attempts now retire a sound PE, and the job still ends
       correct (``design.rst``, Retirement rule).
     - ``test-top-retry`` ``retry_permanent`` (retired, correct result,
       later jobs clean) and ``retry_two_transients`` (PE 1 at words 0 and 4,
       retired, correct result); ``test-fmgr``
   * - F2
     - PE errors of both chains arrive in one cycle. The array sent one
       record, so the error log kept only the error of the lowest PE, and
       the other chain's PE and word were lost.
     - Low
     - The array sends a second record with the lowest PE in error of the
       other chain, and lkb_fmgr logs it right after the first. It is not
       used for the decision (known issue).
     - ``test-top-retry`` ``retry_two_chains`` (both entries with their PE
       and word, in order); ``test-fmgr`` (pairs, and the overflow past 16
       entries)
   * - F3
     - A flip of bit 16 of the row of e in either window decoder, made any
       time after the start of RSA_CRT and before the top window of the
       verification. The digit is checked when that window starts, with the
       restart point before it, and the rollback did not read the row, so
       SEQ came back after every rollback and the job ended in FAULT.
     - Medium
     - A rollback from outside a window in RSA_CRT reads the row of e again
       and waits for it, like the rows of an active window.
     - ``test-top-fault`` ``seq_erow`` (both decoders, flips in the
       exponentiation, in the verification's table and in its top window)

Review of the held write of lkb_fadd
------------------------------------

Every write of lkb_fadd, and ``done`` with it, now leaves a cycle later, once
the registered compare of the two copies has passed. The review looked at
what the extra cycle moves and at the register that now sits after the
compare.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome
     - Severity
     - Fix, or reason for none
     - Covered by
   * - H1
     - A flip of the destination bank of the main copy during a setup
       doubling. Before the change the write reached the doubling's own
       source bank a cycle ahead of the compare alarm, and the job ended in
       VERIFY (RSA_CRT) or FAULT (MODEXP). A MONTMUL or MODEXP job has no
       verification to stop such a value.
     - High
     - The write is held until the compare of both copies' writes has
       passed, and is dropped otherwise. The retry writes the destination
       again.
     - ``test-top-retry`` ``retry_dst_bank`` and ``retry_dst_bank_exp``;
       ``lkb_fadd_hold_chk`` in every test of ``test-top``
   * - H2
     - A flip in the hold register itself comes after the compare. A wrong
       request, bank, row or side would send the write astray unseen, and
       wrong data would reach the bank. NINV has no residue prediction, so a
       wrong N' was committed before any alarm.
     - Medium
     - The check copy's write is held as well, data included, and compared
       with the held write at the port, which stops the write and raises FADD
       a cycle later.
     - ``test-fadd-smoke`` (held data and held row of either copy, and an
       NINV with held data bit 40 flipped and bit 59 stuck: FADD before
       op_end, no row written); ``test-top-fault`` ``fadd_hold``
   * - H3
     - The extra cycle could let a commit overtake the compare of its last
       write, or shift the write past lkb_resid's end check.
     - Medium
     - ``done`` is held with the writes, so ``op_end`` and the residue of the
       written rows keep their distance to the last write. The commit comes
       four cycles after that compare, and an assertion requires at least
       two.
     - ``lkb_fadd_commit_chk`` and ``lkb_fadd_hold_chk`` in every test of
       ``test-top``, and ``lkb_fadd_hold_chk`` in every test of
       ``test-datapath-reduced``; ``test-resid-smoke``
   * - H4
     - A dropped write whose row has zero residue leaves lkb_resid's end
       check passing.
     - Low
     - None needed. The compare alarm that dropped it reaches lkb_fmgr
       before the commit, so the operation is retried either way.
     - ``test-fadd-smoke`` (flip in one copy's write register: FADD, and the
       row never reaches the port)
   * - H5
     - The write takes its bank a cycle later and could meet another stream
       or a later read of the same slot.
     - Low
     - None needed. The placement rules hold per operation and bank, and a
       reader of the result is issued only after the commit.
     - ``a_bank_budget`` of ``lkb_opmem_chk`` in every test of ``test-top``,
       ``test-top-fault`` and ``test-top-retry``


Review of the PE-local checks
-----------------------------

Five registers and paths inside the PE had no check of their own, so a fault
in them either was caught later by a check that names no PE (ARR_CTL, or
RES_MUL at the end of the operation) or was not caught at all. A fault that
is not named by its PE can never retire that PE. Each row below is now
checked inside the PE and reported as PE_REG with the PE and word. Every
test was run on the RTL before the change first and failed there, as the
last column says. Where that RTL raised some other alarm and recovered, the
test fails on its check that the first alarm is PE_REG of the faulty PE.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome before the change
     - Severity
     - Fix
     - Covered by
   * - P1
     - A flip of the fix-pass quotient register ``qf_data`` reached
       lkb_resid unseen by the PE, and the end-of-operation check then
       raised RES_MUL, which names no PE.
     - Medium
     - A parity bit beside ``qf_data_reg``, checked while ``qf_valid`` is
       asserted.
     - ``mmarray_smoke`` (fix-pass quotient bit); ``test-top-fault``
       ``pe_qf_flip``. Before the change: no alarm in the unit test, and
       RES_MUL first at the top level (the job recovered).
   * - P2
     - Link word 0 is taken only by the quotient adder, and both adders
       read the same word, so a bad word 0 gave a wrong quotient that no
       check in the PE saw.
     - Medium
     - The receiving PE checks the parity of link word 0 as its pass
       starts, one cycle late so that a retired slot's bypass reports first.
     - ``mmarray_smoke`` (link word 0 bit into a PE); ``test-top-fault``
       ``pe_link0_flip``. Before the change: no alarm in the unit test, and
       RES_MUL first at the top level (the job recovered).
   * - P3
     - The link, operand, result, quotient and fix-pass quotient valid flags
       had no check. A wrong flag was seen late as ARR_CTL, tripped a bound
       assertion, or (for the operand flags) went unseen.
     - Medium
     - The control copy predicts every flag a cycle ahead and compares it.
     - ``mmarray_smoke`` (seven stuck flags); ``test-top-fault``
       ``pe_valid_flip``. Before the change: the link and operand flags gave
       no alarm or ARR_CTL, and a stuck or flipped result valid flag stopped
       both runs on the bound assertion ``a_stream_opens``, so the later
       cases did not run.
   * - P4
     - ``u_ctl.emit_words_reg`` had no copy, so a flip changed which words
       the PE emitted.
     - Medium
     - A complemented copy in the control copy, compared while a normal
       pass runs, and used for the result flag prediction.
     - ``mmarray_smoke`` (emit word count bit); ``test-top-fault``
       ``pe_emit_words_flip``. Before the change: the top-level run stopped
       on the bound assertion ``a_stream_opens``.
   * - P5
     - The control copy took ``u_ctl.words`` from the main control, so a
       fault on it moved both stop conditions alike.
     - Medium
     - The copy keeps its own complemented pass word count from the start
       inputs, stops on it, and compares it with the main count.
     - ``mmarray_smoke`` (pass word count bit); ``test-top-fault``
       ``pe_words_flip``. Before the change: one flip gave no alarm and the
       other PE_PASS at word 0.


Review of the fix-bus attribution, the chain of forwarded words and the array split
-----------------------------------------------------------------------------------

These changes move where an array alarm is attributed, so the cases below
were worked through the RTL before they landed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome
     - Severity
     - Fix, or reason for none
     - Covered by
   * - A1
     - A stuck bit in one PE's own fix-bus input register (``fix_prev_reg``)
       failed its parity there and was reported as FIXBUS with no PE, so the
       PE was never retired and every job that gave it a fix pass aborted.
       While a bad fix word silenced the rest of that PE's fix pass, its
       parity errors on operand words of the other multiplication in flight
       were dropped too.
     - High
     - The array keeps its parity check of ``fix_word_reg`` where the bus is
       driven for two more cycles and compares it with the PE's report of the
       same word. A PE report without a bus error is PE_REG naming that PE,
       its word and the iteration of its fix pass, so the PE is retired. A bus
       error stays FIXBUS with no PE. The operand word checks are no longer
       silenced, because those words never come from the bus.
     - ``test-top-fault`` ``fixin_pe`` (PE 2 retired, that job and the next
       two correct); ``fixbus`` and ``fixbus_perm`` (abort, no PE retired);
       ``fixpass_pe``
   * - A4
     - With A1 alone, a fault on the fix bus wires past the driver's check
       (one bit stuck at the input register of every PE) left the driver's
       check clean, so the array named the PE running the fix pass as PE_REG.
       That would retire one sound fix PE after another, the case the review
       of the plan raised for the fix bus.
     - High
     - Every PE checks its fix input register in every cycle
       (``err_fix_in``). Two or more PEs failing in the same cycle is a bus
       fault and raises FIXBUS with no PE, and only a lone failure with a good
       bus word at the driver names a PE. A lone failure outside that PE's
       own fix pass flushes both chains. With one active PE left the two
       cases look alike, and lkb_fmgr never retires that PE.
     - ``mmarray_smoke`` (fix-bus bit stuck at the inputs of every PE:
       FIXBUS and no PE named, in the reduced and formal builds);
       ``test-top-fault`` ``fixin_pe``, ``fixbus``, ``fixbus_perm``
   * - A2
     - A bad feed word of one chain fails the operand parity of every PE and
       bypass that forwards it down the ring. After the other schedule had
       started, those errors were not tied to a chain and flushed both
       multiplications (C16).
     - Medium
     - Each operand register of a PE and of a bypass carries a chain bit
       beside the word, set by the feed register from the schedule that
       loaded it. A PE reports ``err_op`` with the chain when its only
       register errors are operand words of one chain, and the array ties the
       error to that chain whichever schedules run. The tie alone was not
       enough: in ``chainsrc`` the last slots reported the word after the
       operation had ended, and lkb_fmgr then flushed the other chain too.
       Once a schedule has placed every pass, the array drops such a report
       unless a PE further down the ring is still busy with that chain,
       because only such a PE can read the word and it checks the word
       itself. An operand word error together with another register error of
       the same PE, or bad words of both chains in one PE and cycle, still
       flushes both.
     - ``test-datapath-full`` ``chainsrc`` (feed: every fault point retries
       one chain, worst 129 cycles at s = 32 and 231 at s = 64);
       ``test-top-fault`` ``chain_sources``
   * - A3
     - lkb_mmarray held about 820 lines of logic, past the split point.
     - Low
     - The feed, fix bus and ring buffer moved to ``lkb_mmring``, the result
       streams to ``lkb_mmstream`` and the alarm gather to ``lkb_mmalarm``,
       connected by name. The PEs, bypasses and schedules keep their paths.
       ``lkb_mmring`` is kept in synthesis, because its head flops copy flops
       of the schedules.
     - ``make lint``; every test of ``test-datapath-reduced``,
       ``test-datapath-full``, ``test-top-fault`` and ``test-top-retry``


Zeroize and lock at the edges of a burst or a job
-------------------------------------------------

A zeroize or a lock can meet a window burst that is only partly through, or
a job in its last cycles. These cases were worked through the RTL after the
window and the flush had landed, and each failed as the row says before its
fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Case and outcome before the fix
     - Severity
     - Fix
     - Covered by
   * - Z1
     - An AXI4 write burst whose AW was taken before a zeroize sends its
       remaining W beats after the sweep, for example one beat to E of key
       slot 0. The window refused beats only while the sweep ran, so the
       beats were written into the swept bank and the burst got OKAY, and the
       next MODEXP used that exponent. A read burst that waited for RREADY
       over the whole sweep returned data with OKAY on the beats issued after
       it. A lock does the same.
     - High
     - The window sets a flag per direction when a sweep meets an active
       burst and clears it with the next AW or AR. Every remaining beat of
       that burst is refused with SLVERR, and a write beat is not written.
     - ``test-top`` ``sweep_write_zeroize``, ``sweep_write_lock`` and
       ``sweep_read``; ``test-regs`` ``sweep_mid_write`` and
       ``sweep_read_stalled``
   * - Z2
     - FLUSH.RUNNING followed lkb_seq's busy, which is still high in the
       cycle of the record and when the stop of a lock comes with its abort.
       A job that aborted at ABORT_THRESH = 1 gave its FAULT or VERIFY record
       with FLUSH at 0x80000010, and software waiting for the CANCEL record
       waited for ever. A zeroize after lkb_fmgr had decided and counted an
       abort, while lkb_seq cleared the output slot, turned the record into
       CANCEL with ABORT_COUNT one higher.
     - Medium
     - A job whose abort has been decided keeps FAULT or VERIFY through a
       stop. lkb_seq tells lkb_regs in the cycle of the stop whether it ends
       the job with CANCEL, and RUNNING is loaded from that.
     - ``test-top`` ``flush_abort``, ``flush_job_end``, ``flush_abort_end``
       and ``lock_order``; ``test-seq`` (a stop 0 to 68 cycles after an abort
       keeps FAULT, and every record that a stop ends is checked against the
       CANCEL flag); ``test-fmgr`` (a zeroize in every cycle up to the
       decision of an abort that locks)
   * - Z3
     - rst_n low for exactly one cycle is a legal reset. In the first cycle
       after it, bound assertions that look back with ``$past``,
       ``$changed``, ``$stable`` or ``$rose`` compared against the reset
       cycle, whose sampled values are those from before the reset, and
       ``a_retire_idle``, ``a_flags_hold`` or ``a_ctx_timing`` failed
       although the design was right.
     - Low
     - Every checker with such a look-back keeps a flag that is set one cycle
       out of reset and disables the property until then.
     - ``test-top`` ``short_reset`` and ``short_reset_busy``;
       ``test-top-fault`` ``reset_sweep_short``
