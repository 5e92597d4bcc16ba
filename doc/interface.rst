Lakebed-PKA interface
=====================

The host drives Lakebed-PKA through two slave ports. An AXI4-Lite port
(32-bit data) carries control, status, job submission and the completion
queue. A 64-bit AXI4 port is a window onto the host bank (HB), where the host
writes keys and operands and reads results. A job is described by four
descriptor registers and submitted with one write. Jobs run one at a time in
submission order, and each finished job leaves a record in the completion
queue. This page states everything that is visible at the ports.

Ports
-----

================  ======  ======  ===========================================
Port              Dir     Width   Description
================  ======  ======  ===========================================
clk               in      1       Clock, 480 MHz
rst_n             in      1       Synchronous reset, active low
s_axil_aw*        in/out          AXI4-Lite write address (awaddr 8 bits, awprot)
s_axil_w*         in/out          AXI4-Lite write data (wdata 32, wstrb 4)
s_axil_b*         in/out          AXI4-Lite write response (bresp 2)
s_axil_ar*        in/out          AXI4-Lite read address (araddr 8 bits, arprot)
s_axil_r*         in/out          AXI4-Lite read data (rdata 32, rresp 2)
s_axi_aw*         in/out          AXI4 write address (awid 4, awaddr 16, awlen 8,
                                  awsize 3, awburst 2)
s_axi_w*          in/out          AXI4 write data (wdata 64, wstrb 8, wlast)
s_axi_b*          in/out          AXI4 write response (bid 4, bresp 2)
s_axi_ar*         in/out          AXI4 read address (arid 4, araddr 16, arlen 8,
                                  arsize 3, arburst 2)
s_axi_r*          in/out          AXI4 read data (rid 4, rdata 64, rresp 2, rlast)
irq               out     1       Level interrupt
================  ======  ======  ===========================================

Both ports follow the AXI handshake rules: a transfer happens in a cycle in
which VALID and READY are both high, a VALID once raised stays high with
stable payload until the transfer, and READY may depend on VALID. Responses
are OKAY (0) or SLVERR (2).

Reset
-----

There is one clock domain and one reset. ``rst_n`` must come from a flop
clocked by ``clk`` (the reset synchronizer, outside the block) and reach the
port at least 20 ps and at most 125 ps after the rising edge of ``clk``. While
``rst_n`` is low, every READY and VALID output is low and ``irq`` is low.
Reset clears every register to the value in the register table, empties both
queues, closes every output slot, clears the retired-PE mask, the abort
counter and the error log, and unlocks the engine.

In the first cycle after reset ends, the zeroization sweep starts. It writes
zero to every word of every bank (HB included, so keys and operands are lost)
and takes 2,048 cycles. During the sweep the AXI4-Lite port works normally,
except that a job submission is refused with SLVERR, and the AXI4 window holds
``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` low. The first cycle
after the sweep ends accepts a submission and a window transfer like any
other cycle. ``STATUS.SWEEP`` shows the sweep.

Registers
---------

Offsets are byte offsets on the AXI4-Lite port, and offsets that are not a
multiple of four are unmapped. Every register is 32 bits wide. A write must
have all four strobes set. A write with a partial strobe,
a write to a read-only register, and any access to an unmapped offset are
answered with SLVERR, change nothing, and a read of them returns zero.
A register write takes effect as its response is offered (BVALID). The
exception is CTRL.ZEROIZE, whose sweep and flush show in STATUS and FLUSH
from the next cycle, and STATUS.OUT_OPEN clears one cycle after that.
The register header ``sw/lkb_pka_regs.h`` gives the offsets, fields and codes
of this page and the host bank map as C macros, and ``make test-regmap``
checks it against this page, the RTL's defines and the registers on the bus.

=====  ==============  ======  ===========  ==================================================
Off    Name            Access  Reset        Fields
=====  ==============  ======  ===========  ==================================================
0x00   ID              RO      0x4C4B4101   Block identifier
0x04   CTRL            WO      0            [0] ZEROIZE: writing 1 starts a zeroize
0x08   STATUS          RO      0x2          [0] BUSY, a job is running; [1] SWEEP, the sweep
                                            runs (1 in the first cycle after reset); [2]
                                            LOCKED; [7:4] JQ_LEVEL, queued jobs (0 to 8);
                                            [11:8] CQ_LEVEL, completion entries (0 to 8);
                                            [15:12] OUT_OPEN, one bit per I/O slot whose
                                            output region is readable
0x0C   INT_EN          RW      0            [0] CQ, [1] LOCK
0x10   INT_STATUS      RW      0            [0] CQ: 1 while the completion queue is not empty
                                            (read-only, writes ignored); [1] LOCK: set when
                                            the engine locks, write 1 to clear
0x14   FLUSH           RW      0            [3:0] DISCARDED, queued jobs discarded by the last
                                            zeroize or lock (read-only); [4] RUNNING, 1
                                            exactly when the flush leaves a CANCEL record to
                                            follow (read-only); [31] VALID: set by a flush,
                                            write 1 to clear the whole register
0x20   JOB_DESC0       RW      0            [3:0] OPCODE; [4] KEY_SLOT; [6:5] IO_SLOT;
                                            [31:16] TAG
0x24   JOB_DESC1       RW      0            [12:0] NBITS
0x28   JOB_DESC2       RW      0            [12:0] PBITS; [28:16] QBITS
0x2C   JOB_DESC3       RW      0            [12:0] EBITS; [28:16] DBITS
0x30   JOB_SUBMIT      WO      0            Any write submits JOB_DESC0 to JOB_DESC3
0x40   CQ_HEAD0        RO      0            Oldest completion: [15:0] TAG; [23:16] STATUS;
                                            [31] VALID (0 when the queue is empty)
0x44   CQ_HEAD1        RO      0            Oldest completion: job cycle count
0x48   CQ_POP          WO      0            Any write removes the oldest completion
0x50   ABORT_COUNT     RO      0            [7:0] aborts since reset (saturates at 255)
0x54   ABORT_THRESH    RW      4            [7:0] abort count that locks the engine (1 to 255)
0x58   RETIRED         RO      0            One bit per retired PE
0x5C   ECC_CORR        RO      0            Words corrected by SECDED (saturates)
0x60   ECC_UNCORR      RO      0            Double-bit errors detected (saturates)
0x64   CYC_JOB         RO      0            Cycle count of the last completed job
0x68   CYC_MUL         RO      0            Cycles of the last Montgomery multiplication,
                                            issue to commit
0x70   ELOG_STATUS     RO      0            [4:0] COUNT, valid error log entries (0 to 16)
0x74   ELOG_SEL        RW      0            [3:0] entry to read, 0 is the newest
0x78   ELOG_DATA0      RO      0            Selected entry, bits 31:0
0x7C   ELOG_DATA1      RO      0            Selected entry, bits 63:32
=====  ==============  ======  ===========  ==================================================

Bits outside the listed fields are ignored on write and read as zero. A read
of a write-only register (CTRL, JOB_SUBMIT, CQ_POP) returns zero with OKAY. A
write to ABORT_THRESH whose bits 7:0 are zero is refused with SLVERR. An abort
after which ABORT_COUNT is at or above ABORT_THRESH locks the engine, and a
write of ABORT_THRESH alone never locks. ABORT_COUNT counts an abort when it is
decided, before the job's output region is cleared and its record pushed.
CTRL.ZEROIZE is ignored while the sweep runs or the engine is locked (answered
OKAY). A write to CQ_POP while the completion queue is empty is answered with
SLVERR. A read of CQ_HEAD0 or CQ_HEAD1 has no side effect, and both read zero
while the queue is empty.

Jobs
----

Descriptor
~~~~~~~~~~

========  ==========================================================================
Field     Meaning
========  ==========================================================================
OPCODE    1 MONTMUL, 2 MODEXP, 3 RSA_CRT
KEY_SLOT  Key slot (0 or 1) holding the modulus and exponents
IO_SLOT   I/O slot (0 to 3) holding the inputs and receiving the result
TAG       Returned unchanged in the completion record
NBITS     Bit length of N; the modulus has s = ceil(NBITS/32) words
PBITS     Bit length of p (RSA_CRT); p has s_p = ceil(PBITS/32) words
QBITS     Bit length of q (RSA_CRT); must equal PBITS
EBITS     MODEXP: bit length of the exponent. RSA_CRT: bit length of e
DBITS     RSA_CRT: bit length used for both dp and dq
========  ==========================================================================

A descriptor is valid when the opcode is one of the three,
2 <= NBITS <= 32·MAX_WORDS (4,096 in the product), and:

- MODEXP: 1 <= EBITS <= 32·s + 64;
- RSA_CRT: PBITS = QBITS >= 2, PBITS + QBITS - 1 <= NBITS <= PBITS + QBITS,
  1 <= DBITS <= PBITS + 64 and 2 <= EBITS <= 64.

An invalid descriptor is accepted into the queue and completes with status
INVALID without reading its inputs. NBITS, PBITS and QBITS must be the exact
bit lengths of N, p and q (top bit set), because setup starts from
2^(bitlen-1). EBITS and DBITS may be larger than the length of their
exponents, which then have leading zero bits. The moduli N, p and q must be
odd, and an even modulus ends the job with status FAULT. Of N, p, q, E, dp
and dq, the words above the word count that the length fields give are
ignored, and a set bit above the stated bit length within the top word makes
the result undefined.

Results
~~~~~~~

Every result has s words and is fully reduced (below N). Words of the output
region above the result's s words are left as they were.

=========  =========================================================================
Job        Inputs and result
=========  =========================================================================
MONTMUL    A, B below N. Result A·B·R^(-1) mod N, with R = 2^(32(s+3)).
MODEXP     Base, any value of s words; exponent E of EBITS bits. Result base^E mod N.
RSA_CRT    Message m below 2^NBITS (it may be N or more); p, q, dp, dq, qinv = q^(-1)
           mod p, public exponent e, and N = p·q. Result S = m^d mod N computed by CRT,
           released only if S^e mod N equals m mod N.
=========  =========================================================================

For RSA_CRT, dp and dq may be blinded by adding a multiple of p-1 or q-1, up
to 64 bits longer than p. The engine pads the shorter of the two to the
window count of DBITS, and every job of the same lengths runs the same
sequence of operations in the same number of cycles.

Submission and the job queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to JOB_SUBMIT pushes the four descriptor registers into the
eight-entry job queue and is answered OKAY. It is refused with SLVERR, and the
queue is left unchanged, while the queue holds eight jobs, while the sweep
runs or while the engine is locked. Jobs start in submission order. A job
starts only when the completion queue has room for its record, counting the
record of the job already running, so no completion is ever lost.

Completion queue
~~~~~~~~~~~~~~~~

Each finished job pushes {TAG, STATUS, cycle count} into the eight-entry
completion queue, read at CQ_HEAD0 and CQ_HEAD1 and removed with CQ_POP. The
cycle count runs from the job's start to its completion.

======  ========  =====  =================================================================
Code    Name      Abort  Meaning
======  ========  =====  =================================================================
0x00    OK        no     The result is in the output region, which is now readable
0x01    FAULT     yes    An operation failed three times, no PE was left to retire, or
                         the job made no progress for 8,191 cycles
0x02    VERIFY    yes    RSA_CRT verification mismatch
0x03    CANCEL    no     Cancelled by a zeroize or a lock
0x04    INVALID   no     Invalid descriptor
======  ========  =====  =================================================================

On any status other than OK the output region of the job's I/O slot reads as
zero and stays closed. It is cleared before the record is pushed, or by the
sweep when a zeroize or lock ends the job.

Interrupt
~~~~~~~~~

``irq = (INT_EN.CQ and INT_STATUS.CQ) or (INT_EN.LOCK and INT_STATUS.LOCK)``.
It is a level: it stays high while the completion queue is not empty, and a
lock interrupt stays high until software writes 1 to INT_STATUS.LOCK.

Host bank and the AXI4 window
-----------------------------

Memory map
~~~~~~~~~~

HB holds 4,096 words (16 KiB) at window byte addresses 0x0000 to 0x3FFF.
Words are little-endian and a multiword value is stored least significant word
first. A window beat moves one 64-bit row, the lower word at the lower address.

==================  ===============  =====================================================
Byte address        Region           Contents
==================  ===============  =====================================================
0x0000 + 0x1000·k   Key slot k       Write-only. Word offsets: N at 0, E at 256, p at 512,
                    (k = 0, 1)       q at 576, dp at 640, dq at 712, qinv at 784
0x2000 + 0x800·j    I/O slot j       Input A (MONTMUL A, MODEXP base, RSA_CRT m) at word 0,
                    (j = 0 to 3)     input B (MONTMUL B) at word 128, output region at
                                     words 256 to 383, words 384 to 511 unused
==================  ===============  =====================================================

E holds the MODEXP exponent or the RSA_CRT public exponent.

Transfers
~~~~~~~~~

The window supports INCR bursts of 1 to 256 beats with AxSIZE = 3 (eight
bytes) on eight-byte aligned addresses. A FIXED or WRAP burst, another size or
an unaligned address is answered with SLVERR on every beat, writes nothing and
returns zero data. Each beat is checked on its own address:

=======================================================================  ==========  ===============
Beat address                                                             Read        Write
=======================================================================  ==========  ===============
Key slot of the running job (an INVALID one included, until its record)  0, SLVERR   refused, SLVERR
Other key slot                                                           0, SLVERR   written, OKAY
Input words (0 to 255) of the running job's I/O slot                     data, OKAY  refused, SLVERR
Other input words and unused words                                       data, OKAY  written, OKAY
Output region of an open slot                                            data, OKAY  refused, SLVERR
Output region of a closed slot                                           0, SLVERR   refused, SLVERR
0x4000 and above                                                         0, SLVERR   refused, SLVERR
=======================================================================  ==========  ===============

A write beat whose strobes are not all set (all clear included) is refused
(not written, SLVERR). A sweep closes HB to the window one cycle before
STATUS.SWEEP rises. Every beat of a write or read burst that has not reached
HB by then is refused (SLVERR, a write beat is not written and a read beat
returns zero), including a beat that arrives after the sweep has ended. The
next AW or AR starts a burst that is checked as usual. A write burst is
answered with one B response, SLVERR if any beat was refused and OKAY
otherwise. Bursts are taken one read burst and one write burst at a time, and
responses carry the burst's ID in order. A double-bit SECDED error on a read
beat returns zero data with SLVERR for that beat and counts in ECC_UNCORR.

Output regions
~~~~~~~~~~~~~~

An output region opens when its job completes with status OK, before the
completion record becomes visible. It closes when a later job naming that I/O
slot starts, when a sweep starts (zeroize, lock), and at reset. The state is
sampled for every beat when the beat is issued to HB.

Where requests meet
-------------------

==================================================  ==========================================
Case                                                Outcome
==================================================  ==========================================
Host and engine access HB in the same cycle         The engine goes first. The host beat waits,
                                                    so engine timing never depends on host
                                                    traffic.
Host write to the key slot or the input words of    Refused with SLVERR; the job is unaffected.
the running job
Host write to a slot used by a queued job           Written. The job uses what the slot holds
                                                    when it starts.
Host read and write of one word in flight           The order is free: the read returns the old
together                                            or the new value.
Read of a key slot                                  Zero with SLVERR, always.
Read of an output region before its job completes   Zero with SLVERR.
Submit while the job queue is full, during the      SLVERR; the queue is unchanged.
sweep or while locked
Job ready to start while the completion queue is    The job waits until software pops a record.
full
Zeroize or lock during a job                        The job stops with no commit and no
                                                    release and completes with CANCEL. The
                                                    queued jobs are discarded and counted in
                                                    FLUSH, every output region closes, and the
                                                    sweep runs. Records already in the
                                                    completion queue stay.
Zeroize once the abort of the running job is        The job completes with its abort status
decided (counted in ABORT_COUNT by the cycle of     (FAULT or VERIFY) and stays counted, also
the CTRL write's BVALID)                            while it clears its output region, because
                                                    a CANCEL would let a zeroize hide an abort
                                                    from ABORT_THRESH. The rest is as in the
                                                    row above.
Zeroize as the running job completes                A job whose record is in the completion
                                                    queue when FLUSH.VALID is set keeps it.
                                                    Otherwise its record (CANCEL, or its abort
                                                    status) enters the queue one cycle after
                                                    FLUSH.VALID is set.
Zeroize or lock with the completion queue full      The record of the running job still fits,
                                                    because a job starts only with room for
                                                    its record.
Zeroize written during the sweep or while locked    Ignored.
Abort that reaches ABORT_THRESH                     The job completes with its abort status
                                                    and the engine locks. The queued jobs are
                                                    discarded, every bank is zeroized and
                                                    every submission is refused until reset.
                                                    After the sweep the AXI4 window works as
                                                    usual while locked. LOCKED and ABORT_COUNT
                                                    change two cycles before the record enters
                                                    the completion queue, and FLUSH.VALID,
                                                    STATUS.SWEEP and the lock interrupt one
                                                    cycle before it.
==================================================  ==========================================

Error log
---------

The error log keeps the last 16 alarms and actions. ELOG_SEL selects an entry
(0 is the newest) and ELOG_DATA0 and ELOG_DATA1 return it. Entries at or past
COUNT read as zero.

The entries of the alarms of one cycle are written together, oldest first in
this order: the array's record, the array's record of the other chain, lkb_fadd,
lkb_resid, lkb_seq, ECC, and then a LOCK, FLUSH or ABORT entry. The array's
record names the lowest PE in error. When PE errors of both chains arrive in one
cycle, the second record names the lowest PE in error of the other chain, so
its entry sits at the index one below the first. An alarm entry reads ACTION 0
until lkb_fmgr decides its event, and then gets the event's action. When more
entries arrive than there are free places, the oldest ones are dropped and
COUNT stays at 16. An entry dropped before its event is decided is lost with
its action.

A job that goes 8,191 cycles outside a flush with no operation issued, ended,
committed or retried and no alarm is flushed and completes with FAULT. Its
log entry has ACTION 3 (abort) and SOURCE 0, and the abort counts towards
ABORT_THRESH like any other. A job without a fault stays far below this
limit (see the design document, Progress limit).

A PE is retired (its bit in RETIRED set, and ACTION 2 on its entries of the
deciding event) when the first alarm of an operation and the first alarm of
that operation's first retry both come from PE sources (codes 1 to 4) and
name the same PE, whatever their WORD. Two transient faults that hit one PE
in those two attempts therefore retire it, and the job completes with OK.

=======  ==========  ==============================================================
Bits     Field       Meaning
=======  ==========  ==============================================================
3:0      SOURCE      Alarm source (table below), 0 for a LOCK or FLUSH entry
6:4      ACTION      1 retry, 2 retire, 3 abort, 4 lock, 5 flush, 6 rollback
7        CHAIN       Chain of the failing operation
12:8     PE          PE index, for PE sources
20:13    WORD        Word index
28:21    ITER        Iteration index
47:32    DETAIL      Slot, step, or bank [14:12] and word address [11:0] for ECC.
                     For ARR_CTL, bit 15 or 14 marks a retirement mask copy of
                     the array or of the registers that disagreed with its twin
63:48    TAG         Tag of the running job
=======  ==========  ==============================================================

======  ==========  ================================================
Code    Source      Check
======  ==========  ================================================
1       PE_CSA      Predicted parity of a carry-save layer
2       PE_REG      Parity of a PE pipeline, link or operand register,
                    or of its fix-bus input register when the bus word
                    was good where it was driven and no other PE's
                    input register failed in the same cycle
3       PE_QADD     Checked quotient adder
4       PE_PASS     Per-pass residue of a PE
5       RING        Ring buffer parity
6       FEED        Operand feed parity
7       FIXBUS      Fix bus parity where the bus is driven, at the fix
                    PE's input for a word that was already bad there,
                    and at the input registers of two or more PEs at
                    once
8       FADD        Vector unit lanes, sum parity, shared control, flags,
                    or a disagreement of its two copies
9       RES_MUL     End-of-operation residue check
10      RES_TAG     Slot tag mismatch
11      RES_CTX     Context residue check
12      SEQ         Sequencer counters, state, operation count, or a
                    record of an operation in flight
13      ECC         SECDED double-bit error
14      ARR_CTL     Array iteration and word counts
15      VERIFY      RSA_CRT verification mismatch
======  ==========  ================================================
