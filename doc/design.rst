Lakebed-PKA design
==================

Lakebed-PKA computes Montgomery products, modular exponentiations and RSA-CRT
signatures on one array of processing elements (PEs) joined in a ring. All
arithmetic works on 32-bit words. A modulus has ``s`` words, with ``s`` from 32
to 128 in the product (1,024 to 4,096 bits) and from 1 to ``MAX_WORDS`` in the
RTL, so that the small builds can be simulated and proved. There is one clock
(480 MHz) and one synchronous, active-low reset.

This page is the contract between the units. What the host sees is in
``interface.rst``. Widths, codes and field positions are in
``rtl/lkb_defs.vh``, and the port lists of every unit are fixed by
``rtl/lkb_top.v``.

Units
-----

.. code-block:: text

    AXI4-Lite --+                      +----------- lkb_fmgr <-- alarms from every unit
    AXI4 64b ---+ lkb_regs -- job --> lkb_seq -- op/commit --+--> lkb_mmarray --CS words--> lkb_fadd --> bank write
    irq <-------+    |                    |                  |        ^  | q, qf                 |
                     +-- host port --> lkb_opmem <-----------+--------+  +------> lkb_resid <----+

=============  ====================================================================
Unit           Job
=============  ====================================================================
lkb_regs       AXI4-Lite registers, job queue, completion queue, interrupt, AXI4
               window onto HB
lkb_opmem      Seven banks of SRAM macros with SECDED, engine and host ports, slot
               clear, zeroization sweep, ECC counters
lkb_seq        Job sequencer: setup, window precompute, exponentiation, CRT,
               verification, release
lkb_mmarray    PE ring, operand feed, ring buffer, fix pass, product mode, retirement
               bypass
lkb_fadd       Word-serial ALU: resolves the array's carry-save result and runs every
               vector operation
lkb_resid      Residues modulo 2^16-1, slot tags, end-of-operation checks
lkb_fmgr       Alarm collection, retry policy, PE retirement, abort, lock, error log
=============  ====================================================================

Reset and sweep
---------------

Every control register is reset synchronously by ``rst_n``. Most datapath
registers are not. They are loaded before they are read, under a valid bit
or a state that reset clears, so their value out of reset does not matter.
We reset a datapath register where its value reaches a reset register or
an output in every cycle, valid or not, because an unknown value there would
make that register or output unknown in a gate-level simulation from X. These
are:

- the read data and side fields of lkb_opmem and its host read data
- the destination slot of each schedule and of each chain in lkb_resid, and
  the head word of the ring buffer, which feed the alarm records
- the storage of every lkb_fifo, whose head is an output while the FIFO is
  empty (the AXI4 read data among others)
- the burst address, ID, refusal and read pipeline registers of the AXI4
  window, and the address, data and strobe holding registers of the AXI4-Lite
  slave

The residue of N in the fix-pass check of the PE (``n_acc_reg`` of
lkb_mmpe_res) is reset as well. Its load ignores the old value, but in the
netlist the load shares one adder with the accumulation, so an unknown old
value would never clear in a gate-level simulation.

Memory contents are not reset by the flop reset. Instead lkb_opmem starts its
zeroization sweep in the first cycle after reset ends. The sweep writes zero to every row
of every bank in 2,048 cycles and owns every bank port while it runs
(``sweep_busy`` is high). While ``sweep_busy`` is high lkb_seq takes no job,
lkb_resid holds every slot tag invalid and lkb_regs refuses submission and holds
the AXI4 window's READY signals low. The zeroize command and a lock start the
same sweep through ``sweep_req``, and lkb_opmem refuses the host port already
in the cycle of the request.

A window burst can outlive the sweep. The master may hold back the rest of a
write burst whose AW was taken before it, or leave a read burst waiting for
RREADY, and those beats would then reach the swept bank once ``sweep_busy``
falls. The window therefore sets ``wr_swept_reg`` or ``rd_swept_reg`` when a
sweep meets an active burst of that direction, and refuses every remaining
beat of the burst like an out-of-range one. The next AW or AR clears the flag.

A zeroize or lock also pulses ``cancel`` and ``seq_stop`` from lkb_fmgr.
lkb_regs empties the job queue in that cycle and loads FLUSH with the queue
level and with lkb_seq's ``stop_cancels``, which is high exactly when the stop
ends the running job with CANCEL (see Release, under the sequencer).
RUNNING therefore tells software whether a CANCEL record is still to come.

Memory
------

Banks and rows
~~~~~~~~~~~~~~

Each bank is two ``fakeram7_2048x39`` macros, each behind ``lkb_ram_2048x39``.
Word ``w`` of a bank lives in macro ``w[0]`` at row ``w >> 1``, so one row
holds an aligned word pair. Every port of lkb_opmem moves one row (64 bits, the
even word in bits 31:0) per access. Every slot starts on an even word.

=====  =======  ==================================================================
Bank   Code     Holds
=====  =======  ==================================================================
W0     0        Working values of the main chain (the p chain of RSA_CRT)
W1     1        Working values of the main chain
W2     2        Working values of the second chain (the q chain) and temporaries
W3     3        Working values of the second chain and temporaries
TB     4        Window tables (one per chain), R mod N and R^2 mod N of every context
MD     5        Modulus streams only: N, Ñ and N' of the contexts N, p and q
HB     6        Host bank: key slots and I/O slots, the only bank the host sees
=====  =======  ==================================================================

Engine ports
~~~~~~~~~~~~

lkb_opmem has eight engine read ports, one engine write port, one host port
and one slot-clear writer. A request is presented for one cycle
(``rd_req`` with bank, row and sideband). The row's data and the sideband come
back on ``rd_valid``/``rd_data``/``rd_side_out`` exactly ``LKB_RD_LAT`` (3)
cycles later, after SECDED correction. A write request carries a row of data
and the word mask in its sideband, and a read issued in the cycle after a write
request sees the written data.

===========  ====  =======================================================
Port         Code  User
===========  ====  =======================================================
ARR_A        0     lkb_mmarray, multiplier words a_i
ARR_B        1     lkb_mmarray, B stream at PE 0, re-read every round
ARR_NT       2     lkb_mmarray, Ñ stream at PE 0, re-read every round
ARR_N        3     lkb_mmarray, N' and the N stream of the fix bus
FADD_A       4     lkb_fadd, first operand
FADD_B       5     lkb_fadd, second operand
FADD_N       6     lkb_fadd, modulus
SEQ_E        7     lkb_seq, exponent words
===========  ====  =======================================================

A bank serves one row access per cycle, which is its budget of two words per
cycle. lkb_opmem does not arbitrate between engine ports: the units and the
placement rules below keep every bank within budget, and a bound assertion
flags any cycle in which two engine requests name one bank. The host port is
granted (``host_gnt``) only in a cycle in which no engine port and no writer
names HB, so engine timing never depends on host traffic.

A stream that consumes one word per cycle therefore reads one row every other
cycle. Every unit keeps a phase bit that toggles every cycle from reset, so all
units agree on it, and places its streams on fixed phases:

==========================  ==========  =========
Stream                      Phase of    Phase of
                            chain 0     chain 1
==========================  ==========  =========
ARR_B, ARR_NT               0           1
ARR_A, ARR_N                1           0
FADD_A                      0
FADD_B, FADD_N              1
==========================  ==========  =========

The write port and SEQ_E take any cycle in which their bank has no other
access. Placement rules, which lkb_seq follows and assertions check:

- No operation writes a slot it reads, so every operation can be retried from
  its sources.
- An operation never writes a bank that it reads.
- MD carries only N, Ñ and N'. They enter either as modulus streams or, in the
  N'·N product of setup, as the A and B operands.
- SEQ_E reads only while no operation that reads or writes HB is in flight.

Sideband
~~~~~~~~

Every read and write carries an 11-bit sideband ``{chain, slot, first, last,
wmask}`` that lkb_opmem returns unchanged with the data. ``wmask`` marks the
valid words of the row (bit 0 the even word), ``first`` and ``last`` mark the
first and last row of one stream and ``slot`` names the slot whose tag the
stream must match. lkb_resid taps every returned read and the write port and
uses the sideband to check tags.

SECDED
~~~~~~

Every 32-bit word is stored with seven check bits (extended Hamming). A
single-bit error is corrected on read and counted. A double-bit error on an
engine read raises an ``ECC`` alarm naming the bank and word address, and the
returned data is then undefined. On a host read it gives SLVERR and is counted
in the uncorrectable counter, and it raises no alarm.

The alarm also carries the chain bit of the read's sideband. ``alarm_one`` is
set when every failing word of the cycle was read on one of the four array
ports (ARR_A to ARR_N) and they all name one chain, because those words go to
one multiplication of that chain and nowhere else. A failing word on an
lkb_fadd port or on SEQ_E clears it. The exponent words drive the windows of
both chains, so an error there always flushes both.

Write residue
~~~~~~~~~~~~~

For every engine write request lkb_opmem returns, one cycle later, the
residue modulo 2^16-1 of each of the two words as they leave the encoders
(``wr_res_valid``, ``wr_res_chain``, ``wr_res``). The residue is taken from
the data field of the codes, which is the data that the macros store. A word
that the word mask leaves out, or a write that no bank took because the
sweep or a slot clear held the bank, counts as zero. lkb_resid compares the
sum of these rows with the write stream before the operation commits.

The slot-clear writer and the sweep write a constant zero code and have no
such check. A fault there can only leave a wrong value in a slot that nothing
reads unchecked: the sweep leaves every tag invalid, and a cleared output
slot never opens to the host.

Slot clear
~~~~~~~~~~

``clr_req`` with a bank, first row and row count makes lkb_opmem write zero
rows there, one per cycle, outside lkb_fadd and the retry path. ``clr_busy``
is high from the request until the last row is written. lkb_seq uses it to
clear the output slot on every ending other than success and a stop.

Slots and tags
--------------

lkb_seq names every value by a slot id (0 to 63) as well as a bank and word
address. lkb_resid keeps a tag per slot: the residue modulo 2^16-1 of the value
last committed there, stored with SECDED of its own (22 bits) and written back
corrected when a single error is found on read. A tag becomes valid when an
operation writing that slot commits and invalid on ``tags_clear`` (job start)
and during the sweep.

Every read stream is checked against its slot's tag at its last row. The
residue of a stream is the sum of its 16-bit halves modulo 2^16-1 (with 0xFFFF
read as 0), so a stream must read exactly the words that were written: every
slot is read with the length it was written with. A stream of a slot whose tag
is not valid raises ``RES_TAG``, except on HB, whose inputs are written by the
host. The output region of the running job in HB is slot 63, and its tag is
set when the engine writes the result there. HB has that one tag, so every
read of the job's key and input words comes before the result is written.

=========  =====================================================================
Slots      Use
=========  =====================================================================
0 to 15    Working slots, four per bank W0 to W3 (id = bank * 4 + n)
16 to 31   Window table of chain 0 (entry 0 to 15)
32 to 47   Window table of chain 1
48 to 56   N, Ñ and N' of the contexts N (48 to 50), p (51 to 53) and q (54 to 56)
57 to 62   R mod N and R^2 mod N of the contexts N, p and q
63         HB: key, input and output regions of the running job
=========  =====================================================================

Addresses of a slot are chosen by lkb_seq. MD is laid out as context base
(1,024 words per context) plus 0 for N, 256 for Ñ and 512 for N'.

Operations
----------

lkb_seq issues one operation with ``op_issue`` for one cycle and the descriptor
``op_desc``. It issues an array operation (MM, PROD, PRODNT) only while
``arr_ready`` is high and a vector operation only while ``fadd_ready`` is high.
Every datapath unit snoops the same issue. The descriptor holds the opcode, the
chain, the modulus context, four lengths in words (``len_a``, ``len_b``,
``len_n`` and ``len_d``) and three operands (A, B, D), each a bank, word address
and slot id.

Lengths must lie in 1 <= ``len_a`` <= MAX_WORDS + 2, 1 <= ``len_b`` <=
MAX_WORDS + 1 and 1 <= ``len_n`` <= MAX_WORDS. lkb_mmarray raises ``ARR_CTL``
for a length outside that range instead of computing with it.

========  =========================================================================
Opcode    Result
========  =========================================================================
MM        D = A·B·2^(-32(len_a+2)) mod N, with 0 <= D < 2N, len_d = len_n + 1.
          B < 2N, A any value of len_a words. Any len_a from 1 (long A reduces).
PROD      D = A·B, len_d = len_a + len_b
PRODNT    D = (A·B + 1) / 2^64, len_d = len_a + len_b - 2. The low 64 bits of A·B
          must be all ones, or lkb_fadd raises an alarm. Used for Ñ = (N'·N+1)/2^64.
ADD       D = A + B mod 2^(32 len_d); flag_neg is the carry out
SUB       D = A - B mod 2^(32 len_d); flag_neg is the borrow out
CMP       No write. flag_lt = (A < B), flag_eq = (A == B)
DBL       A is a signed value of len_d = len_n + 1 words with \|A\| < N.
          D = 2A - N if A >= 0, else 2A + N, so \|D\| < N again
NORM      A signed as for DBL. D = A + N if A < 0, else A; len_d = len_n
CANON     0 <= A < 2N. D = A - N if A >= N, else A; len_d = len_n
MSUB      0 <= A, B < N. D = A - B mod N; len_d = len_n
COPY      D = A, zero-extended to len_d
CLEAR     D = 0 over len_d words (reads nothing)
POW2      D = 2^k over len_d words, with k taken from the address field of operand
          B (reads nothing)
NINV      D = -A^(-1) mod 2^64 from the low two words of A (odd); len_d = 2.
          A is read whole so that its tag is checked.
========  =========================================================================

Operands are read with their own lengths and zero-extended inside the
operation. Every operation takes a fixed number of cycles for its lengths,
whatever the values. lkb_fadd's vector operations run at one word per cycle.
DBL is one pass of ``len_n + 1`` words, and with the read latency, the phase
alignment, the last write and the cycle for which lkb_fadd holds it, it takes
``len_n + 12`` cycles from issue to ``done``. Operations that need the sign of
a whole subtraction before writing (CANON, MSUB) make two passes. An array
operation is never issued while a vector operation runs, and the result
streams of the two chains never interleave.

End, commit and retry
~~~~~~~~~~~~~~~~~~~~~

lkb_fadd pulses ``done`` (with the chain) when an operation's last word is
written, or for CMP when its flags are final. lkb_resid finishes the
operation's end checks and pulses ``op_end`` with ``op_end_ok`` a fixed two
cycles later. Every alarm of an operation is raised no later than its
``op_end``.

lkb_fmgr decides at ``op_end``. With no alarm since the operation was issued it
pulses ``op_commit``: lkb_resid writes the tag of D and lkb_seq advances. On an
alarm it pulses ``dp_flush``, and lkb_mmarray, lkb_fadd and lkb_resid drop
every operation in flight and are idle again (``*_idle``) within 40 cycles.
lkb_fmgr then pulses ``op_retry``, and lkb_seq issues the same operation again
from its sources, or ``op_abort`` to end the job with a fault status. The flags
of CMP, SUB and ADD are valid from ``done`` until the next issue.

With two multiplications in flight, an alarm that names one chain only is
handled without ``dp_flush``. That chain's multiplication runs on to its
``op_end``, which is not committed, and lkb_fmgr then pulses ``op_retry`` with
``retry_one`` and ``commit_chain`` naming the chain. lkb_seq issues that
operation again and leaves the other one in flight. Commits still come in
issue order (see the fault manager section below).

Montgomery algorithm
--------------------

We use quotient pipelining with one iteration of delay, so that each quotient
is a single word and the array never waits for a multiplication by N'. The
per-modulus constants are computed by the engine:

- N' = -N^(-1) mod 2^64 (two words).
- Ñ = (N'·N + 1) / 2^64, which is exact and below N, so Ñ has ``s`` words.
- R = 2^(32(s+3)), R mod N and R^2 mod N.

A multiplication scans A one word per iteration (a_i, zero past the end of A)
for m = len_a + 2 iterations, starting from T_0 = 0:

.. code-block:: text

    q_i     = T_i mod 2^32
    T_(i+1) = floor(T_i / 2^32) + 2^32 · (q_i·Ñ + a_i·B)

then one fix step with a two-word quotient:

.. code-block:: text

    q_f = T_m · N' mod 2^64
    T'  = (T_m + q_f·N) / 2^64

T' is congruent to A·B·2^(-32m) modulo N, and with B < 2N it is below 2N for
any A of len_a words, so intermediate values need no conditional subtraction.
An ordinary operand has s+1 words, so m = s+3 and T' = A·B·R^(-1) mod N.

Word 0 of T_(i+1) is word 1 of T_i, so q_(i+2) depends on q_i only through the
word-0 products of iteration i. The quotient loop therefore spans two
iterations, which sets the start spacing of the array.

With Q = sum of q_i·2^(32i) a multiplication obeys
2^64·A·B + (Q·N' + 2^(32m)·q_f)·N = T'·2^(32m+64). Every power of 2^16 is 1
modulo 2^16-1, so lkb_resid checks

.. code-block:: text

    |A|·|B| + (|Q|·|N'| + |q_f|)·|N| = |T'|        (mod 2^16-1)

where \|Q\| is the sum of the q_i. This identity holds for any iteration count,
so lkb_mmarray also checks, before its last result word leaves, that exactly m
iterations ran and that every pass and the fix pass emitted the word count
their lengths give (``ARR_CTL`` alarm). Each pass of a PE obeys

.. code-block:: text

    |T_out| = |T_in| - |q_i| + |q_i|·|Ñ| + |a_i|·|B|

and that per-pass check runs in the PE, so it names the PE.

Product mode turns the quotient products off. The dropped low words are then
the product's low words: with q_i forced to zero, word 0 of T_i for i = 2 to
m-1 is word i-2 of A·B, and T_m holds the rest. PROD emits those len_a words,
then the len_b words of T_m, and has no fix pass. PRODNT emits the same
product into lkb_fadd, which checks the two lowest words and adds one.

Array
-----

lkb_mmarray holds the slots, the two schedules and the retirement mask. The
rest sits in modules of its own:

=================  ==============================================================
Module             Contents
=================  ==============================================================
``lkb_mmsched``    Schedule of one chain's operation (one per chain)
``lkb_mmpe``       Processing element, one per slot
``lkb_mmbypass``   Retirement bypass, one per slot
``lkb_mmring``     Feed into slot 0, fix bus register and ring buffer with its head
``lkb_mmstream``   Result, quotient and q_f streams
``lkb_mmalarm``    Alarm gather, source selection and the chain tie
=================  ==============================================================

Slots and passes
~~~~~~~~~~~~~~~~

The ring has NUM_PE slots. Each slot holds a PE and a retirement bypass
(``lkb_mmbypass``), and a registered mask picks the output of one of them, so a
word never crosses more than one slot in a cycle. One iteration is one pass of
a PE over the words of T. T words travel from slot to slot in carry-save form
through the link register of each PE. The operand words b_j and ñ_j travel
beside them through two registers per hop, and a_i is latched by the PE at the
start of its pass.

A PE has three register stages:

============  ============================================================================
Stage         Work
============  ============================================================================
Resolve       Word 0 of the upstream link goes through a checked 32-bit adder that gives
              q_i (and, in product mode, the dropped word) and the overflow into word 1.
Product       Both 32x32 partial-product arrays (a_i·b_j and q_i·ñ_j) and the whole
              carry-save tree, written layer by layer with predicted parity per layer.
Accumulate    Adds the T word from the upstream link and the carried high part of the
              previous product. Its register is the link to the next PE.
============  ============================================================================

PE k resolves q_k at cycle x_k, forms its output word 0 at x_k + 1 and has the
word-0 products in its product register at the end of x_k + 1. Output word 1
leaves at the end of x_k + 2, so PE k+1 resolves q_(k+1) at x_k + 2 and PE k+2
resolves q_(k+2) at exactly x_k + 4. The start spacing is two cycles.

Inside a PE
~~~~~~~~~~~

``lkb_mmpe`` holds the resolve and product stages and every pipeline
register. The accumulate stage, the control, the checks and the redundant
copies sit in modules of their own:

=====================  ==========================================================
Module                 Contents
=====================  ==========================================================
``lkb_mmpe_acc``       Accumulate and high trees, their operand muxes and the
                       fix-pass delay line
``lkb_mmpe_ctl``       Pass counters and every flag that steers the datapath,
                       decoded from the next state and registered
``lkb_mmpe_ctl_dup``   Complemented copy of the pass counters and word counts,
                       and the prediction of the valid flags
``lkb_mmpe_res``       Per-pass residue checks of normal and fix passes
``lkb_mmqadd``         Second quotient adder, built as a complemented subtraction
``lkb_mmcsa``          Carry-save tree with a parity check on every layer
``lkb_mmpe_csa_chk``   Sum, majority and equivalence-tester parities of one tree
=====================  ==========================================================

Synthesis can prove a duplicate equal to the logic it checks and fold the
compare away, so ``lkb_mmqadd``, ``lkb_mmpe_ctl_dup`` and ``lkb_mmpe_csa_chk``
must stay separate hierarchies in the netlist. The datapath never sees a
compare against the pass length. For example, ``link_use`` for cycle j+1 is
formed in cycle j from the next value of the word counter.

Each 3:2 layer of a tree is checked on its own. The parity of the layer's
three inputs must equal the parity of its sum outputs, and the parities of
the sum, the majority and the equivalence tester ((x | y | z) & ~(x & y & z),
which equals sum XOR majority bit by bit) must add up to zero. Layer 0 takes
its input parities from the operands (a partial-product row has the parity of
its select bit times the operand parity), and every later layer takes them
from the checker of the layer before. No parity is carried through the whole
tree, so the deepest check is only a few gates longer than the tree itself.
The last layer of the product tree is the exception. It passes predicted
parities of its two outputs to the product register, and the register's
parity check in the next cycle covers that layer, which keeps the 65-bit
parity trees of the product out of the product cycle.

The PE reports on its own outputs, each registered and each quiet while the
PE is retired:

==============  ===============================================================
Output          Raised when
==============  ===============================================================
``err_csa``     A layer of the product, accumulate or high tree fails its
                check. The flags of the three trees are registered
                before they are combined, so the alarm comes one cycle later
                than the other register checks, with the word of the cycle in
                which the tree worked.
``err_reg``     A pipeline, link, operand, delay-line, result or fix-pass
                quotient register fails its parity, link word 0 fails its
                parity as a pass starts, a valid flag differs from its
                prediction, or a word count differs from its copy
``err_qadd``    The two quotient adders disagree
``err_pass``    A normal pass or a fix pass fails its residue check
``err_ctl``     A pass emits the wrong word count, a pass starts without the
                first link word, or the counter copy disagrees
``err_fix``     A fix-bus word of the PE's own fix pass fails its parity at
                the PE's fix input register
``err_fix_in``  The fix input register fails its parity in any cycle, whether
                the PE runs a fix pass or not
``err_op``      The register errors of this report are all operand words of
                one chain, which ``err_op_chain`` names
==============  ===============================================================

The fix pass is checked with

.. code-block:: text

    |T'| = |T_m| + |q_f|·|N|        (mod 2^16-1)

which holds because T_m + q_f·N is exactly T'·2^64. \|T_m\| is summed from the
link words as they arrive, \|N\| from the fix-bus words, and \|q_f\| from the two
multiplier registers once they hold q_f. The residues are kept in carry-save
form (the carry out of bit 15 goes to bit 0), and the check adds the
complement of the expected value and tests the pair for zero, so no 16-bit
adder is in the path. The last word of T' is still in the link register when
the check is made, one cycle after the last accumulate cycle, so
``err_pass`` of a fix pass is asserted in the cycle of the array's last
result word and the array needs no extra cycle.

The product stage uses the fix-bus word in the cycle it arrives, and
``fix_prev_reg`` holds the same word one cycle later, which is when the
registered tree flags of that cycle are looked at. When ``err_fix`` fires,
the PE drops ``err_csa``, the ``err_reg`` of its own registers and the
fix-pass ``err_pass`` for the rest of the pass, because a bad N word makes
all of them fire too. The operand word checks stay on, because those words
never come from the bus and may belong to the other multiplication in flight.

A bad word on ``fix_prev_reg`` is either the bus's fault or a fault of that
register, and only the second should retire the PE. The array checks the
parity of ``fix_word_reg`` where it drives the bus, and every PE checks its
own ``fix_prev_reg`` in every cycle and reports it on ``err_fix_in``, two
cycles after the array's check of the same word. The bus is taken to be at
fault when the array's check failed for that word, or when two or more PEs
report ``err_fix_in`` in the same cycle, because a fault on the bus wires
past the driver's check spoils the word in every PE at once. The array then
raises FIXBUS with no PE named, so a stuck bus bit ends in an abort and never
in a retirement. A lone ``err_fix_in`` or ``err_fix`` with a good bus is a
fault of that PE's input register, and the array raises PE_REG naming the
PE, so a stuck bit there retires the PE like any other register fault
(``test-top-fault`` ``fixin_pe``). A lone report from a PE that runs no fix
pass checks no chain's data, so that alarm flushes both chains. With a single
active PE left, a bus fault past the driver's check cannot be told from that
PE's register fault, but lkb_fmgr never retires the last active PE.

Every operand register of the PE and of the bypass carries a chain bit
beside the word. The feed register sets it to the chain of the schedule that
loaded the word, and each slot passes it on with the word, so a PE knows the
chain of the B and Ñ words it forwards even while it runs no pass or runs a
pass of the other chain. The PE raises ``err_op`` when every register error
of a cycle is an operand word of one chain. An operand word error together
with an error of another register, or two bad operand words of different
chains, leaves ``err_op`` low and counts as an error of the PE's own
registers.

The counter copy counts down in complemented form from its own start and
stop conditions. It compares the run flags every cycle and the counter values
while a pass runs. An idle counter is reloaded by the next start, so a flip in
it does no harm, and an alarm for it would repeat on every operation until
this PE happened to start that kind of pass again. The copy keeps its own
complemented pass and emit word counts, loaded from the start inputs, and
stops on them, so a fault on the main control's ``words`` shows as a
disagreement of the run flags. Both word counts are also compared with the
main control's while a pass that uses them runs, and a difference raises
``err_reg``, which names the PE.

The valid flags that leave the PE or gate its own checks are predicted one
cycle ahead inside the copy: the link valid and first flags, both operand
valid stages, and the result, quotient and fix-pass quotient flags as they
leave the retirement gate. The predictions use the main counters, which the
counter compare covers, the copy's own emit count and the start inputs. A
flag that differs from its prediction raises ``err_reg``. Because the copy is
a kept hierarchy, none of these compares can be merged with the flags they
check.

Link word 0 is taken only by the quotient adder, and both adders read the
same word, so a bad word 0 would give a wrong quotient that no check in the
PE sees. The PE therefore checks the parity of the word as its pass starts.
The alarm is held one cycle, like the accumulate tree's alarm for the later
words, so that a word spoilt in a retired slot's bypass is reported by the
bypass (RING) and not by the PE after it. The fix-pass quotient register
``qf_data`` carries a parity bit, checked while ``qf_valid`` is asserted.

Each of these checks names its PE. The check of link word 0 names word 0,
and the others name the pass cycle in which the flag, count or quotient
register was found wrong, so a fault present from the start of an operation
names the same word on every try.

Schedule
~~~~~~~~

Every operation has its own schedule (``lkb_mmsched``, one per chain). A
schedule walks the physical slots in rounds. Slot k of a round comes up at the
round start plus 2k, and an active slot then starts the next pass while a
retired slot starts none. Iterations therefore go to the active slots in ring
order, and the fix pass goes to the next active slot after the last iteration,
in a new round if the last iteration took the last active slot. Rounds are
max(2·NUM_PE, W) cycles apart whatever the mask, where W is the pass length
(s+3 words for MM, len_b+2 for PROD and PRODNT). Round 0 of every operation
starts at slot 0, seven cycles after the operation starts, which leaves time
for the first reads.

A slot event is decoded one cycle ahead, by comparing the cycle count plus one
with the next start, and the whole start bundle is registered in the schedule:
the slot's start bit, the mode, the A word with its parity and the emit counts.
The compare and the A queue read are therefore out of the resolve cycle, and
only the two-way chain select in the array sits between these flops and the
PEs. The decode sees the same state as the event itself, because two events are
at least two cycles apart and the mask changes only while both schedules are
idle. The price is that the A word must be in its queue one cycle before its
pass starts. With the three-cycle read latency the first A row is in the queue
by the cycle in which the first start is decoded, with no cycle to spare, so a
longer read latency needs a later round 0. A start decoded with an empty A
queue raises ``ARR_CTL``.

Round r reads B and Ñ again and feeds them into slot 0 from the round start
plus one. Its T words enter slot 0 from the ring head at the round start: zeros
in round 0, the ring buffer output after that.

Ring buffer
~~~~~~~~~~~

The ring input is always the output of slot NUM_PE-1 and the head is always
slot 0. Word j of a round leaves slot NUM_PE-1 at the round start plus
2·NUM_PE + j, and the next round reads it at the round start plus the period
plus j. The buffer takes words only in that window of a round that a later
round reads, and it holds at most W − 2·NUM_PE words, or
MAX_WORDS + 3 − 2·NUM_PE (67 in the full build) for every mask the array
accepts. While it is empty, words pass straight through, so a period of
2·NUM_PE needs no storage.

PE 0 resolves its quotient from the head word in the cycle it arrives, so
everything slot 0 takes from the head comes from flops. The oldest stored word
is read into a head register a cycle before it is needed, and the schedules
give their head outputs (active, first word, zero round) one cycle early. The
array registers them, together with one select for the fall-through word and
one for the stored word, so the head word is one AND-OR gate behind the output
of slot NUM_PE-1 and the head register.
Each of these flops is compared every cycle with the signal it copies (the
empty flag with the count, the head outputs with the schedules' own, the
selects with the head state), and a mismatch raises ``ARR_CTL``. The stored
words keep their parity through the head register, which is checked when the
word is taken.

Retirement
~~~~~~~~~~

A retired PE may keep a permanent fault in its registers, so its slot forwards
the link and operand words through the registers of the bypass instead, two
stages on each lane. That is one start spacing, so to the ring a retired slot
looks like an active one that starts no pass. The bypass keeps the parity of
every word and checks it at its output stage. A failure there raises RING for a
link word and FEED for an operand word, and never names a PE. The bypass
registers hold zero while the slot is active.

``retired_mask`` is registered into the array while neither chain has an
operation in flight, and ``ready`` waits one cycle after a change. lkb_fmgr
changes the mask only while the array is idle and never leaves fewer than one
PE active. A mask with no active PE makes every operation raise ``ARR_CTL``
and run no pass.

The mask reaches the array and lkb_regs (the RETIRED register) through a copy
of its own next to each of them (``lkb_mask_copy``, instances ``u_arr_mask``
and ``u_regs_mask`` of lkb_top), so no path from lkb_fmgr's mask register
crosses the chip into logic. Each copy is reloaded every cycle together with
a complemented twin, and a copy that disagrees with its twin raises
``ARR_CTL`` one cycle later, with DETAIL bit 15 for the array's copy and bit
14 for the registers' copy. The alarm names no chain, so it flushes the
datapath and the operations in flight are retried, and between jobs it is
only logged. An alarm of the array in the same cycle goes to lkb_fmgr in its
place and flushes the datapath just the same.

A copy lags the mask by one cycle. lkb_fmgr changes the mask in the cycle
before it pulses ``op_retry``, and lkb_seq issues nothing in the cycle of
``op_retry``, so the first issue after a retirement meets the new mask in the
array's copy and waits for ``ready``. A flipped copy lasts one cycle. In that
cycle ``ready`` is low, and if the array is idle its ``mask_reg`` takes the
wrong mask for one cycle and then the right one again, so no operation runs
on a wrong mask. The copies do not cover a fault in lkb_fmgr's own mask
register or on the wire to them, which both copy and twin would load alike.

A retired PE costs one iteration per round. A 2,048-bit MM with one PE retired
runs 67 iterations in rounds of 31, 31 and 5 and then the fix pass, against
32, 32 and 3 with every PE, because the round length stays at 67 cycles.

Fix pass and output
~~~~~~~~~~~~~~~~~~~

The PE after the last iteration computes q_f from the two low words of T_m
with its own multipliers. It then takes N from the fix bus, which reaches
every PE, with the second multiplier fed N one word later, and emits s+1
words of T'. Those words leave on the result stream to lkb_fadd, one per cycle
at most, as a sum word and a 33-bit carry word whose total is the word's value
(``LKB_CSW``). lkb_fadd resolves them with a carry chain and writes them.

The array also sends every q_i (``q_valid``/``q_data``) and the two words of q_f
(``qf_valid``/``qf_data``, low word first) to lkb_resid. Every stream names the
chain of the operation that owns the word in ``res_chain``, ``q_chain`` and
``qf_chain``.

Two in flight
~~~~~~~~~~~~~

The p and q chains of RSA_CRT are independent, so the array runs one
operation of each at once. ``ready`` is high while at least one schedule is
free, and while one operation is in flight lkb_seq issues only an operation of
the other chain. The second operation is accepted at once and waits in its
schedule until the ring can take it.

A pass holds its PE from its start for W + 3 cycles (the words, then the
per-pass residue check), and a fix pass for W + 8 cycles (its own residue check
included). Both operations start at slot 0 with the same slot offsets, so if
the first starts a pass at cycle t on slot k that holds the PE for o cycles,
the second must start its round 0 at slot 0 no earlier than t + o − 2k. Its later rounds come later still, so round
0 is the only one to check. The schedule of the first operation keeps the
number of cycles until the latest of these bounds (``free_in_reg``).

The streams must not meet either. The second operation goes only when the
first has placed every pass and issues its last read in that cycle, and its own
first B and Ñ reads come at least two cycles later. All reads of the second
operation therefore come after those of the first, so the two never compete
for a port or a bank, and their quotient streams never interleave. An MM sends
result words only in its fix pass, after the first operation's last result
word. A product operation sends them from its third pass on, so it also waits
for the other chain's last result word.

The second operation goes when both hold and ``free_in_reg`` is at most 7.
For s = 32 with every PE active, say the first operation starts round 0 at
cycle S. Round 1 starts at S + 64 with iterations 32 to 34 on slots 0 to 2 and
the fix pass on slot 3 at S + 70. Slot 0 is free at S + 64 + 38 = S + 102, and
slot 3 at S + 70 + 43 = S + 113, which is S + 107 in slot-0 time. The 16 rows
of N for the fix bus are read from S + 70 to S + 100, so the second operation
goes at S + 100 and starts round 0 at S + 107, which is the architecture's 107
cycles. For s = 64 the fix pass starts on slot 3 at S + 140, slot 3 is free at
S + 209 in slot-0 time, the last N row is read at S + 202 and the second
operation starts at S + 209. The datapath test ``inflight``
(``make test-datapath-full``) measures 232 and 436 cycles from the first issue
to the second operation's end, which is 107 and 209 cycles more than one
multiplication alone.

Checks of the array
~~~~~~~~~~~~~~~~~~~

============================  ======================  ==============================
Check                         Alarm source            Names
============================  ======================  ==============================
Parity of each CSA layer      PE_CSA                  PE, word, iteration, chain
Parity of pipeline and link   PE_REG                  PE, word, iteration, chain
registers
Checked quotient adder        PE_QADD                 PE, iteration, chain
Per-pass residue              PE_PASS                 PE, iteration, chain
Ring buffer parity, bypass    RING                    chain
link parity
Feed register parity, A       FEED                    chain
word parity, bypass operand
parity
Fix bus parity at the array,  FIXBUS                  chain
at the fix PE's input when
the array's check failed for
the same word, and at two or
more PEs' inputs at once
A lone PE's input register    PE_REG                  PE, word, iteration, chain
parity with a good bus word
Iteration and word counts,    ARR_CTL                 chain
duplicated counters,
lengths, issue to a busy
chain, retirement mask
copies (in lkb_top)
============================  ======================  ==============================

Only the first four may lead to retirement. The chain of a PE alarm is the
chain of the pass the PE runs, taken when the pass starts. The alarm's detail
field holds the slot of D of that chain's operation. PE_CSA and PE_REG name
word j when the faulty tree worked, or the faulty register was loaded, in cycle
x + 1 + j of the pass (x is the resolve cycle), which is the cycle in which the
product stage takes operand word j and the accumulate stage forms output word
j. In the fix pass j counts from the first word of T + q_f·N. PE_QADD and
PE_PASS name word 0.

Besides ``len_a`` and ``len_n``, the array checks 1 <= ``len_b`` <=
MAX_WORDS + 1 for every array operation, MM included (B below 2N counts as s+1
words). An operation with a length out of range raises ``ARR_CTL`` and runs no
pass. So does an operation issued for a chain whose schedule is busy, and it is
dropped.

The iteration and result word counts of each schedule are kept twice, the
second copy in complement (``iter_inv_reg``, ``res_count_inv_reg``) so that
synthesis cannot merge the two, and compared every cycle.

The operation state (``state_reg``: idle, waiting or running) has a
complemented copy as well (``state_inv_reg``). The copy steps from its own
value on the same inputs, and ``ARR_CTL`` is raised while the two differ or
either holds the unused code 3. Without it, a flip from run to idle, or to the
unused code that the default arm sends back to idle, would drop the operation
with no alarm. The copies stay apart until the flush, and the array passes
this alarm on even when neither schedule is running or waiting, so it is
raised after the operation has gone.

Flush
~~~~~

``dp_flush`` is one signal for every datapath unit and drops both operations.
The datapath is idle five cycles after it. lkb_fmgr uses it for every alarm
that cannot be tied to one chain and for any alarm with one operation in
flight.

An alarm of one chain while both chains are in flight does not flush. The
array keeps running the failing multiplication to its end and lkb_fmgr drops
its result, so no unit needs a flush of one chain: the passes, ring-buffer
words, fix pass, pending result words, residue sums and tag reads of that
operation all finish as usual, and the next issue of the chain starts them
afresh. Its result is written to its D slot, which no operation in flight
reads, and the tag of D is not written because it does not commit.

Dropping a multiplication at its end costs no more than dropping it at once
in the worst case, because the worst alarm comes at the end of the operation
anyway. At s = 32, for example, the second multiplication of a pair ends
about 232 cycles after the first issue. An alarm at its last word drops it
there, and the retry runs alone for one multiplication (126 cycles) plus the
decision and the issue, so the pair commits about 130 cycles late against
the 226 cycles that the specification allows. An alarm in the first
multiplication lets the second one run on, and the retry follows it into the
ring as the second of a new pair, about 107 cycles after it started. The
worst cases measured by ``chainretry`` (``make test-datapath-full``) are
given in ``verification.rst``.

The array ties an alarm to one chain with ``alarm_one``. It is set when every
error of the cycle checks data that belongs to one operation of the named
chain:

=================================  ============================================
Error                              Chain it belongs to
=================================  ============================================
PE_CSA, PE_REG, PE_QADD, PE_PASS   The chain of the PE's pass, if the PE ran
                                   that pass in both cycles the error reports
                                   on
RING, ring buffer word parity      The chain whose round pops the word
FEED, feed register parity         The chain whose schedule loaded the B and Ñ
                                   words
FEED, A word parity                The schedule that holds the word
FIXBUS, at the array register      The chain of the fix pass, if a fix word
                                   was loaded (``fix_live_reg``)
FIXBUS or PE_REG, at a PE's fix     The chain of that PE's fix pass
input
ARR_CTL, result word parity        The chain that emitted the word
PE_REG and FEED, operand word      The chain bit that travels with the word
parity in a PE or a bypass
PE errors in the first two cycles  The chain whose schedule ran, if only one
of a pass or between passes, and   schedule ran in this cycle and the two
RING from a retired slot's bypass  before
=================================  ============================================

Every other error clears ``alarm_one`` for the cycle, so that alarm flushes
both chains. These are a fix-bus word with no fix pass, a fix input register
error of a PE outside its own fix pass, every other ARR_CTL
check, and the errors of the last row while both schedules run. A PE between
passes holds its other registers under the chain of its last pass, and a
retired slot's link lane records no chain at all. While one schedule runs
alone, every word in the ring belongs to its operation, or to the last round
of the other operation after all its passes have ended, where nothing reads
it any more. A tied alarm carries the chain it is tied to, not the slot's
recorded chain. A bad feed word keeps its wrong parity as it travels on, so
every PE and bypass further down the ring reports it again, and the chain
bit beside the word ties each of those reports to the chain whose schedule
loaded it, whichever schedules run. Once a schedule has placed every pass,
such a report is dropped unless a PE further down the ring is still busy with
that chain. Nothing else reads the word, and a PE that does read it checks
it at its own input. Without this, the reports of the last slots would come
after the operation had ended, and lkb_fmgr would then flush the other chain
as well. The ARR_CTL checks watch the schedules, the ring buffer
pointers, the result stream and the issue, which both chains share. A wrong
count there can place a pass, a read or a result word of the other
operation, and a shift by whole words does not
change a residue, so the other chain's own end check could miss it.

The words that the tied errors check are used by the one operation only.
The ring buffer holds the words of one operation's rounds at a time, each
round's B and Ñ words and A words reach only that round's passes, and only
one fix pass uses the bus. A pointer fault of the ring buffer or a fault in
one schedule can still reach the other operation, but it does so whether or
not a parity error is seen, and the other operation's own checks (its PE
checks, its end check and its ARR_CTL counts) stop it from committing either
way.

Because one alarm record is sent per cycle, the flag also covers the errors
that lost the priority selection.

The record names the lowest PE in error. When PE errors of both chains
arrive in one cycle, the array also sends a second record (``alarm2``) with
the lowest PE in error of the other chain. lkb_fmgr writes it to the error log
right after the first and does not use it for its decision, because the first
record already flushes both chains.

Vector unit (lkb_fadd)
----------------------

lkb_fadd runs at one word per cycle. Every carry and borrow chain spans one
32-bit word per cycle and is duplicated. Each word is checked by comparing
the two chains (equivalence) and by a predicted parity of the sum, as in the
carry-select adder scheme of *Concurrent Error Detecting Carry Select Adders*.
An alarm (``FADD``) names the word index in ``word`` and the operation's D slot
in the detail field. N' is computed bit-serially (64 steps of a shift and a
conditional add), which takes a fixed 64-plus-read cycles.

The lane compare cannot see a fault in what both lanes share, so that state
is checked on its own in ``lkb_fadd_guard``:

- The control registers that both lanes use (the copy of the descriptor, the
  pass configuration, the state, pass and word counters, the pending array
  results and the phase bit) carry one parity bit per byte. The parity is
  predicted from the next values and compared every cycle.
- The flags and branch bits (the sign of A, ``ge`` of CANON, the borrow of
  MSUB, the carry flag, the zero accumulator, ``flag_lt``, ``flag_eq`` and
  ``flag_neg``) are derived a second time from the check lane's carries and
  sum, kept complemented, and compared with the unit's own copies every
  cycle. A flush clears both copies.

Either failure raises ``FADD`` naming the current word. CMP writes nothing,
so it has no residue check, and this second derivation of its flags is what
covers it.

The zero accumulator takes a zero flag that each lane detects from its adder
inputs without the carry chain (the sum is zero exactly when the carry into
every bit equals that bit's propagate). A zero detect after the 32-bit adder
did not fit in the cycle.

A lane mismatch or a parity error of one result word belongs to the chain of
that word, and lkb_fadd sets ``alarm_one`` with such an alarm. The guard, the
N' engines, a pending-result clash and the extra-word and zero checks come
from control that both chains share, and their alarms never set it.

Everything above is one copy of the unit, ``lkb_fadd_core``, and lkb_fadd runs
two of them in lockstep on the same inputs. The main copy drives every output.
The check copy drives nothing, and its outputs are compared with the main
copy's every cycle. The compare sees what the lane compare cannot, because both
lanes of one copy share it: the control registers and the logic that computes
their next values, the lane selects, the read requests, the N' operand
registers, the flags, ``vec_branch``, ``vec_high`` and the write path after the
lane compare (check stage, row packer and write register). It reads the
copies' output ports themselves, so a stuck output flop of a copy is seen too.
The second copy doubles the unit: ``make synth-fadd`` gives 12,337 cells for
each copy and 918 for the compare, the phase vote and the held write described
below.

=====================================================  ==========================================
Compared output                                        When
=====================================================  ==========================================
``rd_req``, ``wr_req``, ``done``, ``done_chain``,      Every cycle
flags, ``vec_branch``, ``vec_high``, ``ready``,
``idle``
``rd_bank``, ``rd_row``, ``rd_side`` of one port       When either copy requests on that port
``wr_bank``, ``wr_row``, ``wr_side``, ``wr_data``      When either copy writes
=====================================================  ==========================================

Addresses and data hold their last values between requests, which is why they
are compared only with a request. The compare is registered, so its verdict on
a cycle's outputs is known one cycle later. A write must not reach a bank
before that, so lkb_fadd holds the main copy's write, and ``done`` with it, for
one cycle:

=====  =============================================  =================================
Cycle  Copies                                         lkb_fadd port
=====  =============================================  =================================
t      Both copies emit write k, the compare reads
       it
t+1    Copies emit write k+1                          Write k goes out if the compare
                                                      of cycle t passed and the two
                                                      held writes agree, else it is
                                                      dropped and FADD is raised
t+2    Last write emitted at t+1, copies pulse        Write k+1
       ``done``
t+3                                                   ``done``
=====  =============================================  =================================

The compare that gates a write covers its request, bank, row, side and data.
The check copy's write is held as well, data included, next to the main
copy's, and the two are compared again at the port (``hold_split``). A flip or
a stuck bit in either hold register therefore also stops the write, and FADD
follows a cycle later. We need the data half as well because NINV has no
residue prediction, so a wrong N' written past the compare would be committed
before any check outside lkb_fadd saw it. A split of the held write is treated
like shared control and flushes both chains. A dropped write is never made
up. Its operation is not committed, because the compare alarm reaches
lkb_fmgr four cycles before the commit, and the retry writes every row of the
destination again.
Note that a dropped row of zero residue is invisible to lkb_resid, so the
compare alarm, not the residue, is what stops such an operation.

Because ``done`` is held with the writes, it still follows the last write at
the port by one cycle. lkb_resid's write-stream residue and the residue of the
rows that lkb_opmem encoded therefore line up with the end check exactly as
before. Every operation that lkb_fadd ends takes one cycle more from issue to
``done``, and so does every multiplication, whose result stream ends in
lkb_fadd. The write takes its bank a cycle later than before, while the
operation is still in flight. The placement rules name banks per operation,
not per cycle, so the shift adds no clash, and the bank-budget assertion of
lkb_opmem checks this in every top-level test. A later operation that reads
the destination is issued only after the commit, which comes after ``done``,
so read-after-write order is unchanged. The 2,048-bit multiplication takes 229
cycles from issue to commit, one more than before, and the RSA-2048 CRT
signature 324,742 cycles, 683 more (``make test-top``, ``mul_target`` and
``rsa2048``).

lkb_resid pulses ``op_end`` two cycles after ``done`` and lkb_fmgr commits one
cycle after ``op_end``. The compare of an operation's last write is registered
at t+2 in the table above and the commit comes at t+6 at the earliest. Two
bound checkers watch this. ``lkb_fadd_hold_chk`` asserts that every write at
the port was emitted alike by both copies in the cycle before, leaves exactly
as they emitted it, and does not follow a flush, that a held write of either
copy that does not go out raises an alarm in its own cycle or the next, and
that ``done`` is the copies' ``done`` of the cycle before.
``lkb_fadd_commit_chk`` asserts that no ``op_commit`` comes within two cycles
of a write of its chain by either copy, which is the least margin at which
lkb_fmgr has the compare alarm in hand when it decides the commit.

The alarm of the compare is a ``FADD`` record with the chain and slot of the
check copy's write, or of its A read, or else its ``done_chain``, and word 0.
Written data that differs while the request, address and side agree belongs to
the chain of that word, as a lane mismatch does, and sets ``alarm_one``. Any
other difference comes from control that both chains share. Either copy's own
checks still raise their alarms. lkb_fadd passes the main copy's record first,
then the check copy's, then the compare's, and sets ``alarm_one`` only when
every alarm of the cycle sets it and all of them name the same chain. For
example, a stuck carry in the main copy's main lane gives a lane mismatch with
``alarm_one`` in the cycle of the write and a data difference with
``alarm_one`` in the next, so the retry stays with that chain.

The phase bit is repaired rather than only detected. lkb_fadd keeps a third
copy of it, complemented, next to the two copies in the cores. A flipped phase
bit in one core raises ``FADD`` through its guard and the compare, and when
the three disagree at the flush that follows, every copy takes the majority.
The cores load the vote only while the copies disagree, so a fault in the
voter alone cannot move both phases together.

For the residue prediction in lkb_resid, lkb_fadd reports two values that are
valid from ``done`` until the next issue:

================  ==================================================================
Output            Value
================  ==================================================================
``vec_branch``    The branch of the writing pass: the sign of A for DBL and NORM,
                  ``ge`` (A >= N) for CANON, the borrow (A < B) for MSUB, otherwise 0
``vec_high``      Residue of the sum words at and past ``len_d`` in the writing pass
                  (computed but not written), plus the carries out of the last word
                  (0 to 2, because MSUB adds three operands)
================  ==================================================================

The two copies of ``lkb_fadd_core``, and inside each the two lanes, the two N'
engines and ``lkb_fadd_guard``, are modules of their own that synthesis must
keep as separate hierarchies, so that no copy is merged with the logic that it
checks.

The rest of a copy is split into plain submodules that synthesis may flatten.
``lkb_fadd_read`` issues the row reads of a pass and holds the operand rows
with their parity, ``lkb_fadd_decode`` turns the opcode and the results of a
first pass into the setup of the next pass and the lane controls,
``lkb_fadd_flags`` keeps the sign, the results of a first pass and the flags,
``lkb_fadd_pend`` keeps the pending array result of each chain and counts the
words of the result stream, and ``lkb_fadd_out`` checks, packs and writes the
result words and raises the alarm.

Residues (lkb_resid)
--------------------

lkb_resid accumulates residues of every read stream and of the write stream,
sums the q_i of each chain and checks at ``op_end``:

- MM: \|A\|·\|B\| + (\|Q\|·\|N'\| + \|q_f\|)·\|N\| = \|T'\|, with \|N\| and \|N'\| the tags of
  the context's N and N' slots;
- PROD: \|A\|·\|B\| = \|D\|; PRODNT: \|A\|·\|B\| + 1 = \|D\|;
- every tag check of every stream of the operation.

- every vector operation other than CMP and NINV: the predicted residue of
  D, below;
- every operation that writes: the residue of its write stream, which becomes
  the tag, equals the residue of the rows that lkb_opmem encoded.

Vector operations are predicted from the residues of the operand streams on
FADD_A, FADD_B and FADD_N, which are also tag-checked, and from ``vec_branch``
(b) and ``vec_high`` (h) of lkb_fadd. A pass over W words adds up to three
word streams and a carry in, V = P + Q + R + c_in, writes the low ``len_d``
words of V as D and leaves the rest in h. Every power of 2^16 is 1 modulo
2^16-1, so a word stream that is complemented over its W words has the negated
residue, and a doubling that shifts out the top bit s has residue 2\|A\| - s.
Hence:

=========  =====================================================
Opcode     Predicted \|D\| (modulo 2^16-1)
=========  =====================================================
ADD        \|A\| + \|B\| - h
SUB        \|A\| - \|B\| + 1 - h
DBL        2\|A\| - 1 + \|N\| - h if b, else 2\|A\| - \|N\| + 1 - h
NORM       \|A\| + \|N\| - h if b, else \|A\| - h
CANON      \|A\| - \|N\| + 1 - h if b, else \|A\| - h
MSUB       \|A\| - \|B\| + 1 + \|N\| - h if b, else \|A\| - \|B\| + 1 - h
COPY       \|A\| - h
CLEAR      0
POW2       2^(k mod 16) if k < 32·len_d, else 0
=========  =====================================================

For example, an ADD of two 4-word values that carries out of the top word has
h = 1, and \|D\| = \|A\| + \|B\| - 1. In DBL a negative A has its sign
shifted out, which is the -1 of the first form. The opcode, ``len_d`` and k of
POW2 are lkb_resid's own copies from the issue, so an opcode fault in lkb_fadd
does not move the prediction. The branch itself comes from lkb_fadd and is
covered by ``lkb_fadd_guard``. A wrong word that leaves lkb_fadd after the lane
compare (the check stage, the row packer or the write register) fails this
check, and so does a wrong word in the unwritten part, which is safe.

The write-path check compares the write stream as lkb_resid taps it at the
port with the residue that lkb_opmem takes after its encoders. A flip between
the port and the encoders, or an engine write that a bank did not take, fails
the check before the commit, so the operation that produced the data is the
one retried. Both sums have the same two-stage timing, so they are complete
when the end check is taken.

Alarms are ``RES_MUL`` (end check, naming the D slot) and ``RES_TAG`` (naming
the slot whose tag failed). The detail field of ``RES_MUL`` gives the reason
in bits 15:12 (1 product identity, 2 vector prediction, 3 write path) and the
slot in bits 5:0.

``alarm_one`` is set when every check that fails in the cycle names the same
chain. The end check belongs to the operation that just ended. A tag check
belongs to the operation that read the stream, whose chain the sideband
carries, because each stream is summed and checked on its own. A bank or
address select that both chains use can fail reads of both, but every read
of the other chain is checked against its own tag, so that chain alarms for
itself before it can commit. A flipped chain bit in a sideband moves one
row's residue to the other chain's sum, which then fails as well.

The 64 valid bits of the slot tags share one extended Hamming word (64 data
and 8 check bits) that is decoded every cycle. Readers get the corrected bits,
and a single error is written back in the next cycle. A double error makes
every tag check fail (``RES_TAG`` on the next read) until the next
``tags_clear``, because the valid bits can no longer be trusted.

lkb_resid also gives lkb_mmarray the tags of the B slot and of the context's
Ñ slot for each chain (``ctx_res_b``, ``ctx_res_nt``), valid two cycles after
the issue, for the per-pass check.

Sequencer (lkb_seq)
-------------------

A job is taken when it is offered and lkb_seq is idle and not held by the
sweep. lkb_seq pulses ``tags_clear`` and ``job_start``, checks the lengths and
runs its steps, then pulses ``cpl_valid`` with the status and the job's cycle
count and ``job_end``.

==========  ===================================================================
Job         Steps
==========  ===================================================================
MONTMUL     Setup of N' and Ñ, one MM of A and B, CANON into a working slot,
            release. Returns A·B·R^(-1) mod N with R = 2^(32(s+3)).
MODEXP      Setup, to-Montgomery of the base, 16-entry table (table[0] = R mod
            N), then for every 4-bit window four squarings and one multiplication
            by the table entry, from-Montgomery, CANON into a working slot,
            release.
RSA_CRT     Setup for p and q, N' and Ñ of N, R^2 mod N from the p and q
            constants, m mod p and m mod q, both exponentiations in lockstep,
            m_q reduced mod p by one CANON, Garner h = qinv·(m_p - m_q) mod p,
            S = m_q + q·h, verification S^e mod N == m mod N with S read back
            from the output slot, release.
==========  ===================================================================

The program of each job is a table of steps in ``lkb_seq_ucode``. A step is
either an operation template (opcode, context, chain, operands and lengths by
code) or a control step (call, return, window start, end of program).
``lkb_seq_desc`` turns a template into a descriptor, and ``lkb_seq_len`` holds
the lengths and the expected operation count.

Setup
~~~~~

Setup of a context computes N' with NINV, Ñ with PRODNT (whose check of the
low two words also checks N'), and R mod N and R^2 mod N from 2^(bitlen-1) by
DBL steps, NORM and a chain of MM squarings. A prime context also gets the
constant KL = 2^(32(s+s_p)+160) mod p, which brings the s-word message into the
Montgomery domain of p with one long-A MM.

For RSA_CRT the N context does not repeat the doublings, which cost about
s+83 DBL steps of s+11 cycles each. Its R^2 slot must hold
2^(64s+160) mod N. In the p context one MM of KL with itself gives
2^(64s+32s_p+224) mod p, and one more MM with A = 2^32 removes
2^(32s_p+64), so two MMs per prime give the value mod p and mod q, exactly and
for any s and s_p. The two primes run as pairs, and Garner joins the results:

.. code-block:: text

    x_p = CANON_p(MM_p(2^32, MM_p(KL_p, KL_p)))      likewise x_q
    h   = MM_p(qinv·R_p, MSUB_p(x_p, CANON_p(x_q)))  canonical, then
    K   = x_q + q·h                                 (PROD, ADD), below N

R mod N then follows from K with POW2 and one MM, as in every setup. qinv·R_p
is formed once here and used again by the Garner step of the signature. At
s = 64 this replaces about 150 DBL steps and five 2,048-bit squarings with four
1,024-bit MMs in pairs, two 1,024-bit MMs and a few vector operations.

The sequence of operations depends only on the public lengths: every window
multiplies, even by table[0], and the shorter of dp and dq is padded to the
longer's window count.

Working slots
~~~~~~~~~~~~~

Each chain keeps its running value, the accumulator, in one slot of its own
pair of working slots: slots 0 (W0) and 4 (W1) for chain 0, and slots 8 (W2)
and 12 (W3) for chain 1. An operation that takes the accumulator and writes
its chain's pair writes the other slot of the pair, and that slot then holds
the accumulator. A result therefore never lands on its own source, and a
retry finds the source in place. An operation that takes the accumulator and
writes anywhere else (a table entry, K1, R mod N, slot 12 in MODEXP) leaves
it where it is. While a chain has an accumulator, a read of a slot of its
pair reads the accumulator or a side result (below). In the step templates the two slots are the
operand codes ``ACC`` and ``NXT``, and ``lkb_seq_step`` holds the choice of
each chain (``acc0_reg``, ``acc1_reg``).

The accumulator is placed at the start of each phase:

===============================================  ==============================
Phase start                                      Accumulator
===============================================  ==============================
POW2 of 2^(bitlen-1) in a setup                  Slot 8c of the setup's chain c
MM into the Montgomery domain of the MODEXP      Slot 0
base, and of S in the verification
MM into the Montgomery domain of m mod p and     Slot 4 (chain 0) and slot 12
m mod q                                          (chain 1)
Window loop                                      The R slot of the context, so
                                                 the first squaring writes slot
                                                 8c
===============================================  ==============================

For example, MODEXP brings the base into slot 0 and copies it to table entry
1. The MM for entry 2 then writes slot 4, the one for entry 3 writes slot 0,
and so on. The window loop starts again from R mod N in slot 57, and its first
squaring writes slot 0.

Two results of Garner do not move the accumulator: m_q mod p, which chain 1
reduces in context p, and m_p - m_q (the MSUB). In general an MSUB, and an
operation in a context that its chain does not own (chain 0 owns N and p,
chain 1 owns q), write the other slot of the pair as a side result and leave
the accumulator in place, and the next operations read the side result there.
An MM, DBL or NORM that writes a pair slot while the pair's chain has an
accumulator always takes that accumulator. A vector operation that writes a
pair slot without taking the accumulator ends the phase of the chain that owns
the pair, and the program then names fixed slots until that chain's next phase
start. MONTMUL and the joining of R^2 mod N in RSA_CRT work on fixed slots
only.

Issue
~~~~~

``lkb_seq_step`` holds the program counter, the return address, the loop
counters, the working-slot choice and the window position, and it runs ahead
of the datapath. When an operation issues, the control of its step is applied
at once (loop counts, jumps, the working slot it writes), the control steps
after it are walked, and the next descriptor is built while the operation is
in flight. lkb_seq then issues the next operation in the first cycle after the
commit of its predecessor in which the datapath is ready, so the gap is one
cycle, and never more than the two that the budget allows.

An MM may also join an MM of the other chain that is in flight, in either
order, when ``arr_ready`` allows it and the one in flight writes neither of its
sources. In the lockstep exponentiation this lets the p chain's next MM start
as soon as its own previous MM commits, while the q chain's MM is still
running. Vector operations and PROD issue only with nothing in flight.

Exponent rows
~~~~~~~~~~~~~

A window decoder (``lkb_seq_win``) takes its 4-bit digit from a 64-bit row of
the exponent. There are two decoders, each with its own copy of the rows, read
separately over SEQ_E, and each indexed by its own window counter. The rows
are read by ``lkb_seq_exp`` in the background: the first row when the window
loop starts, and each further row as the loop crosses into it, while the
squarings of the new window run. A read goes out only while no operation that
reads or writes HB is in flight. A window multiplication waits until its row
is in, which in a fault-free job it always is, so no cycle is spent on reads.
The row of e for the verification is read at the start of RSA_CRT, and again
by a rollback from outside a window (below).

Rollback
~~~~~~~~

The step state at the issue of the oldest operation in flight is saved with
parity, and that of the second one while two are in flight. When the oldest
commits the second becomes the oldest, and when none is left the state ahead
of the datapath is all committed and becomes the restart point. On
``op_retry`` lkb_seq restores this state, drops the operations in flight and
issues again from the oldest. With a window active it first reads the current
rows again in line. In RSA_CRT a rollback from outside a window reads the row
of e again instead. That row is read once, at the start of the job, and is
first used at the top window of the verification. A flip of it made before
that window is seen as soon as the window starts, before any operation of the
window has issued, so the restart point lies outside the window. Without the
second read, such a flip (bit 16 for e = 65537, the whole digit of the top
window) raised SEQ again after every rollback and the job ended in FAULT.

The count of operations in flight decides which checkpoint an issue or a
commit writes, so there it is read from both of its copies. An operation
issues only while the two copies agree. lkb_fmgr never commits with nothing
in flight, so at a commit one flipped bit can be decoded: the count is two
when either copy says two, and one otherwise. A flipped count therefore
raises SEQ but never moves the restart point past an operation that has not
committed.

lkb_seq takes a commit only while it runs. Its alarm leaves through a
register, so lkb_fmgr can still commit in the cycle the alarm reaches it,
when lkb_seq has already halted. lkb_seq drops that commit, and the rollback
issues the operation again. The second run gives the same result because no
operation writes a slot it reads, and the count of committed operations
stays right because the dropped commit was never counted.

A retry of one chain (``op_retry`` with ``retry_one``) restores nothing. The
descriptor of each operation in flight is kept with a parity bit beside its
checkpoint, and lkb_seq issues the named chain's descriptor again as soon as
the datapath is ready, before any new operation. The step engine stays where
it is and the other operation stays in flight. A parity error in the saved
descriptor raises SEQ reason 6, and a retry of one chain that names no
operation in flight raises reason 7, after which lkb_fmgr flushes and rolls
back as usual. The commits still come in issue order, so the checkpoints keep
their meaning.

Release
~~~~~~~

The result is written into the job's output slot first. For RSA_CRT the
verification reads S back from that slot. lkb_seq opens the slot
(``slot_open``) only after the compare succeeds and its count of committed
operations equals the count that the lengths give. Every other ending clears
the output slot with the slot-clear writer before the completion is pushed,
except a stop, which leaves the slot to the sweep that follows it.
MONTMUL and MODEXP release by copying the canonical result from its working
slot (slot 12) into the output slot and comparing the output slot against the
working slot with CMP. Both streams are tag-checked, and a mismatch ends the
job like a verification mismatch. So every job reads its output slot back
before the slot opens.

A failed compare is final. lkb_fmgr aborts on VERIFY, but lkb_seq does not
rely on it: a retry that arrives after a failed compare ends the job with
status VERIFY and a cleared slot instead of rolling back, because the
rollback would land after the failed compare and the program could still
reach its release. An abort that arrives together with a retry wins.

A stop (``seq_stop``, from a zeroize or a lock) wins over everything else.
From any state but IDLE and DONE lkb_seq goes to DONE in the next cycle, with
no commit, no release and no slot clear, because the sweep that follows clears
every bank. The job normally completes with CANCEL. It keeps FAULT or VERIFY
when the stop comes with ``op_abort`` (the abort that reaches the lock
threshold) or finds that status already held in CLEAR or CLRW, because
lkb_fmgr counts an abort when it decides it, and a CANCEL would hide the abort
from the threshold. A stop in DONE leaves the record as it is.
``stop_cancels`` is high in exactly the cycles in which a stop ends the job
with CANCEL, and lkb_regs loads FLUSH.RUNNING from it.

The R^2 slots (58, 60 and 62) hold R^2·2^(-32) mod N of their context, which
brings an s-word value into Montgomery form with one MM. The entry-0 slots of
the window tables (16 and 32) hold the constant 1, and table entry 0 is read
from the context's R slot.

Protection
~~~~~~~~~~

Job state that is written once per job is held under SECDED in
``lkb_seq_hold`` words: the four bit lengths, the word and window counts, the
doubling counts, the validity and the expected operation count. The job's
identity (tag, key slot, I/O slot and job opcode) shares one word with the
completion status and the failed-verification flag, and that word is written
again whenever the status changes. The count of committed operations is held
the same way and re-encoded at every commit. A single flipped bit is corrected
on read and the corrected word is written back in the next cycle, so the job
goes on unchanged. Two flipped bits in one word raise a SEQ alarm in every
cycle, so the retries fail and the job ends with a fault status.

The identity word also has a complemented copy (``u_job_mirror``), which
follows every write of the word and stops while the word reads as a double
error. Every user of the word then reads the copy, so a job that loses its
identity word still ends with FAULT under its own tag, clears its own output
slot, and issues nothing that names another job's slots before it halts.

The step state is checked by copies in other encodings, kept in their own
instances or held inverted so that synthesis cannot merge them:

================================  ==================================================
Copy                              Check
================================  ==================================================
``lkb_seq_twin``                  Program counter, doubling, table and window
                                  counters held inverted and counted the other way,
                                  with their own microcode port addressed by the
                                  inverted counter. Both counters and both microcode
                                  words are compared every cycle.
``u_frame_mirror``                The frame of the running step: return address,
                                  subroutine context, working slot of each chain,
                                  window mode and window-active flag, held inverted
                                  in ``lkb_seq_mirror`` and compared every cycle.
                                  The twin takes the return address and the context
                                  from the frame, so it cannot see them flip.
``u_win_a``, ``u_win_b``          Two window decoders with their own rows and
                                  counters, compared while a window is active and
                                  its rows are in. The reads for the second decoder
                                  take the kind and row index from a complemented
                                  copy in ``lkb_seq_exp``.
``desc_bad_reg``                  The prepared descriptor against the one the step
                                  engine presents, which holds still until the
                                  issue. The compare is registered, so an operation
                                  issued in the cycle of a flip is flushed by the
                                  alarm one cycle later.
``inflight_b_reg``                The count of operations in flight, held inverted.
                                  An issue needs both copies to agree (see Rollback).
``u_flight_mirror``               The record of each operation in flight (chain,
                                  MM or not, HB access, destination slot), held
                                  inverted in ``lkb_seq_mirror`` and compared for
                                  the operations in flight. A record that differs
                                  from its copy also holds back a join and the
                                  exponent reads in the cycle of the flip.
``fl_veri_b_reg``, ``eq_b_reg``   The verification flag of each operation in flight
                                  and the captured ``flag_eq``, held inverted and
                                  compared while an operation is in flight. A
                                  mismatch raises SEQ instead of VERIFY, because a
                                  VERIFY ending is never rolled back.
``state_reg``                     State codes at Hamming distance 3 or more, kept
                                  as written (``fsm_encoding`` none).
================================  ==================================================

Every check but the checkpoint parity is evaluated while the job runs (states
PREP, ISSUE and EREAD). A mismatch raises SEQ, and the retry of lkb_fmgr
restores the step state from the checkpoint, which holds the whole frame and
all the counters, and writes both copies from the restored values. For
example, a flip of bit 2 of the chain 0 working slot in the window loop of a
MODEXP would otherwise make the next squaring read the other slot of the
ping-pong pair, whose tag is valid, and give a wrong result with no alarm.
With the frame copy the flip raises SEQ with reason 9 in the next cycle, the
operations in flight are flushed and issued again from the checkpoint, and
the job ends with the right result.

A state code with one flipped bit is one bit away from exactly one valid
code, because the codes are at distance 3. Where no operation is in flight
(IDLE, CHK, HALT, CLEAR, CLRW, OPEN and DONE) lkb_seq goes to that code in the
next cycle instead of raising SEQ, because lkb_fmgr answers an alarm outside a
job with a flush alone, and lkb_seq would then stay halted. The step of that
state is one cycle late, so a completion may be pushed a cycle later. A code
next to HALT takes a retry or abort of its own cycle as HALT would. In PREP,
ISSUE and EREAD a flip still raises SEQ, because a commit arriving in that
cycle would otherwise be lost.

An abort is never lost. lkb_fmgr sends nothing after it, so lkb_seq takes it
in every state that takes a retry (PREP, ISSUE, EREAD, HALT, a code next to
HALT and a code that cannot be put right), and the abort wins over an alarm
raised in the same cycle, which is then not reported.

The exponent reader counts its requests but not its returns. It is busy while
requests are pending or in its return pipeline, so a flipped counter bit can
cost some extra reads or lose a row, which the decoder compare then finds,
but it cannot leave the reader busy for good.

The SEQ alarm's detail field gives the reason in bits 15:12 and the program
step in bits 6:0:

======  ===============================================================
Reason  Cause
======  ===============================================================
1       Counter copies differ, the count of operations in flight, or
        the verification flags
2       Two flipped bits in a held word (lengths, identity and status,
        operation count)
3       Window decoders differ
4       Invalid state code
5       Operation count at the end of the program
6       Checkpoint parity on a rollback, or the parity of the saved
        descriptor on a retry of one chain
7       Commit chain differs from the oldest operation in flight, or a
        retry of one chain names no operation in flight
8       Microcode words differ
9       Frame copies differ
10      Prepared descriptor differs from the step engine
11      Record of an operation in flight differs from its copy
======  ===============================================================

One flipped bit in any lkb_seq register has the outcome below. The tests
that flip each protected register are ``seq_frame``, ``seq_job``,
``seq_issue`` and ``seq_state`` of ``make test-top-fault``, and the
``upset-inflight``, ``flip-fl-*`` and ``halt-flip-*`` cases of
``make test-seq``.

======================================  ==============================================
Register                                Outcome of one flipped bit
======================================  ==============================================
``state_reg``                           SEQ (4) and rollback in PREP, ISSUE and
                                        EREAD. Put right silently in the other
                                        states, one cycle late, and in HALT the
                                        retry or abort of that cycle is taken.
``pc_reg``, ``dbl_reg``, ``tab_reg``,   SEQ (1 or 8), rollback
``win_reg`` and their twin copies
Frame registers and their copy          SEQ (9), rollback
``desc_reg``                            SEQ (10) if it lands before the issue,
                                        rollback. No effect after the issue.
``inflight_reg``, ``inflight_b_reg``    SEQ (1), rollback to the oldest operation
                                        in flight
``fl_chain_reg``, ``fl_mm_reg``,        SEQ (11) in the cycle of the flip, rollback
``fl_hb_reg``, ``fl_dst0_reg``,
``fl_dst1_reg`` and their copy
``fl_veri_reg``, ``eq_reg`` and         SEQ (1), rollback
their copies
Held words, the identity copy           Corrected in place, no alarm
Window rows, the reader's kind and      SEQ (3) when a digit in use differs,
row index and their copies              rollback and the rows read again
Reader counters and return pipeline     Extra reads of the same row, or a lost row
                                        that the decoders then disagree on
``ck0_reg``, ``ck1_reg`` and parity     No effect unless a rollback uses the
                                        checkpoint before the next commit writes it.
                                        Then SEQ (6), and the job ends with FAULT.
``al_valid_reg``, ``al_reg``            A spurious alarm, recovered by its retry
``phase_reg``                           Later jobs start one cycle later
``cyc_reg``, ``mc0_reg``, ``mc1_reg``,  A wrong cycle count in the completion or in
``mcv_reg``, ``mcy_reg``                the multiplication counter, nothing else
``clr_seen_reg``, ``step_reg`` of       No effect
``lkb_seq_len``
======================================  ==============================================

Fault manager (lkb_fmgr)
------------------------

================================  ======================================================
Event                             Action
================================  ======================================================
Alarm during an operation         Flush, then retry the operation; at most two retries
Alarm of one chain, two in        Drop that chain's operation at its end and retry it
flight                            alone (below); the other chain runs on
First retry alarms at the same    Retire that PE before the second retry (at most four,
PE as the original                at most P-1 in small builds)
Third failure, or a PE failure    Abort the job with status FAULT
with no PE left to retire
VERIFY alarm                      Abort with status VERIFY
Sequencer alarm                   Roll lkb_seq back, count as a failure of the operation
No progress for 8,191 cycles      Flush, then abort the job with status FAULT
during a job (below)
Every abort                       Abort counter + 1; at the threshold, lock
Zeroize command or lock           Stop lkb_seq, discard the queued jobs, sweep every
                                  bank, refuse submission until the sweep ends (zeroize)
                                  or until reset (lock)
================================  ======================================================

Only the PE sources can retire a PE. Every alarm and every action goes into
the 16-entry error log.

Retirement rule
~~~~~~~~~~~~~~~

A PE is retired when the first alarm of an operation's original attempt and
the first alarm of its first retry both come from PE sources and name the same
PE. The word index is not compared. The requirements retire "a PE that fails
twice at the same position", and we take the position to be the PE's place in
the ring, which is what retirement removes. The word index only tells where in
a pass the fault was seen, and a permanent fault need not show at the same word
twice. A stuck bit that appears in the middle of a pass shows this: the
original fails at the word where the fault appeared (word 3 in
``retry_permanent``), the retry meets the fault from its start and fails at
word 0, and a rule that compared words would never retire the PE. The second
retry would fail in the same way and the job would abort. The second retry
does not take part in the rule, because a retirement after it would need a
third attempt, and the requirements allow two retries.

The rule costs something when two transients hit the same PE of one
operation, one in the original and one in its first retry, at any words. That
PE is then retired although it is sound. The job still ends with the right
result, and the engine runs on one PE fewer until reset (one iteration per
round, see Retirement) with one of its four retirements used. A rule that
compared words as well would retire it only when both transients hit the same
word.

Retry of one chain
~~~~~~~~~~~~~~~~~~

When both chains have a multiplication in flight and every alarm of a cycle
names the same chain with its source's ``alarm_one`` set (``arr_alarm_one``,
``fadd_alarm_one``, ``resid_alarm_one``, ``mem_alarm_one``), lkb_fmgr opens a
chain flush (``ST_CHAIN``) instead of pulsing ``dp_flush``. The failing operation runs on
to its ``op_end``, which is not committed, and further alarms of that chain
until then join the event. The other chain runs on and commits. When the
dropped operation has ended, lkb_fmgr counts the failure for that chain,
records the first alarm for the retirement rule as usual, and pulses
``op_retry`` with ``retry_one``. The error log marks the event's entries RETRY.

Everything else falls back to the full flush of the table above, with the
event kept open so that both chains' failures count:

- an alarm of the other chain, or one without ``alarm_one``, or a SEQ or
  VERIFY alarm, while the chain flush is open;
- any alarm while a retried operation has not been issued again yet;
- a decision that is not a plain retry: a third failure (abort), a VERIFY
  event, or a PE to retire, because the mask changes only with the array idle;
- a dropped operation that has not ended after 4,095 cycles.

Commits come in issue order. lkb_fmgr keeps the chain of the oldest operation
in flight. An operation of the other chain that ends cleanly while the oldest
is being retried alone is held and committed in the cycle after the oldest
commits. A retry is never pulsed in the same cycle as a commit.

A retried operation goes into the array as the second of a pair when the
other chain still runs, so it waits for the ring as any second operation does.

These alarms never set ``alarm_one``, and they always flush both chains:

=====================================  =========================================
Alarm                                  Why it is not tied to one chain
=====================================  =========================================
SEQ                                    The sequencer's state decides what both
                                       chains issue next
VERIFY                                 Always an abort
ARR_CTL other than the result word     Shared control of the array (above)
parity
FIXBUS with no fix pass                No operation owns the word
PE errors in the first two cycles of   The PE may have forwarded words of the
a pass or between passes, and bypass   other chain
parity, while both schedules run
FADD from the guard, the N' engines,   Control that both chains share, in
the pending-result clash and the       lkb_fadd
extra-word and zero checks
ECC on a read of lkb_fadd or of the    No chain owns the word (the exponent)
exponent                               or no pair is in flight
Tag and end checks of both chains in   Both chains failed
one cycle
=====================================  =========================================

Progress limit
~~~~~~~~~~~~~~

A fault in control can also leave a job waiting with no further alarm, so
that no operation is issued or ends again. lkb_fmgr therefore counts the
cycles of a running job (outside a flush) since its last issue, operation
end, commit, retry or alarm. At 8,191 cycles it flushes the datapath, logs
an ABORT entry with no source, and aborts the job with status FAULT after
the flush, as it does at the flush limit.

The longest legal gap at MAX_WORDS = 128 is about 1,200 cycles. The longest
operation is a 128-word multiplication, which ends about 680 cycles after
its issue (Budgets, below) and takes five rounds of the ring with 32 PEs or
with four retired, and an operation issued behind the other chain's waits at
most until that one has placed its last pass, about 530 cycles. The other
steps of a job between two issues, such as the 64-row slot clear, are
shorter. The limit is more than six times that gap. The checker of lkb_fmgr
asserts in every simulation that the count stays at or below a quarter of
the limit (2,047 cycles). The full-size gap is argued here and not measured.

Budgets
-------

One multiplication, issue to commit, including the first bank read and SECDED:

=====================  ===========  ===================  =========  ===================
s                      Iterations   Last pass starts     Commit     CRT pair
=====================  ===========  ===================  =========  ===================
32 (1,024 bits)        35           68                   ~122       ~214
64 (2,048 bits)        67           138                  ~227       ~418
128 (4,096 bits)       131          528                  ~677       not used
=====================  ===========  ===================  =========  ===================

The specification's limits are 260 cycles for one 2,048-bit multiplication,
360,000 cycles for an RSA-2048 CRT signature with verification and 1,450,000
for RSA-4096, each with dp and dq blinded by 64 bits, and no worse than twice
these with one PE retired.
