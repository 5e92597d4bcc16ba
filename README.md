# Lakebed-PKA

Lakebed-PKA is a fault-detecting public-key engine for RSA and finite-field
Diffie-Hellman. It runs Montgomery multiplication, modular exponentiation with
a fixed 4-bit window and RSA-CRT signing with verification on a ring of 32
Montgomery processing elements, for moduli of 1,024 to 4,096 bits. Every
arithmetic path carries concurrent error detection, failed operations are
retried, and a CRT signature is verified before the host can read it. The RTL
is Verilog-2005 for ASAP7 at 480 MHz.

## Block diagram

```
             +------------+   job    +------------+  op, commit  +--------------------------+
AXI4-Lite -->|            |--------->|            |------------->|  lkb_mmarray             |
AXI4 64b --->|  lkb_regs  |          |  lkb_seq   |              |  32 PEs in a ring        |
irq <--------|            |<---------|            |              |                          |
             +------------+  record  +------------+              +--------------------------+
                   |                       ^                       ^        |           |
                   | host port             | exponent rows         |        | CS        | q, qf
                   v                       |              operands |        v           v
             +--------------------------------------------------------+ +----------+ +-----------+
             |  lkb_opmem: seven banks of SRAM with SECDED,           | | lkb_fadd | | lkb_resid |
             |  engine and host ports, zeroize sweep                  |<| 2 copies | | residues, |
             |                                                        | |          | | slot tags |
             +--------------------------------------------------------+ +----------+ +-----------+
                                                          result writes

lkb_fmgr takes the alarms of every unit and decides retry, PE retirement, abort and lock.
```

| Unit | Job |
|---|---|
| `lkb_regs` | AXI4-Lite registers, job and completion queues, interrupt, AXI4 window onto the host bank |
| `lkb_seq` | Job sequencer: setup, window precompute, exponentiation, CRT, verification, release |
| `lkb_mmarray` | PE ring, operand feed, ring buffer, fix pass, product mode, bypass of retired PEs |
| `lkb_fadd` | Word-serial adder that resolves the array's carry-save result and runs every vector operation, in two copies compared every cycle |
| `lkb_resid` | Residues modulo 2^16-1, slot tags and the end check of every operation |
| `lkb_opmem` | Seven banks of SRAM macros with SECDED, slot clear, zeroize sweep, ECC counters |
| `lkb_fmgr` | Alarm collection, retry policy, PE retirement, abort, lock, error log |

`doc/design.rst` describes the units and the algorithm, and
`doc/interface.rst` everything seen at the ports and registers.

## Features

These work and are tested at the top level:

- MONTMUL, MODEXP with a fixed 4-bit window and exponents up to 64 bits past
  the modulus, and RSA_CRT with Garner recombination and verification with the
  public exponent before release, for any length from one word to MAX_WORDS.
  The engine computes N', Ñ, R mod N and R^2 mod N itself, and joins R^2 mod N
  of an RSA_CRT key from its prime contexts.
- The quotient-pipelined PE ring with a fix pass, product mode and two
  multiplications in flight, so the p and q chains of RSA_CRT overlap. A
  retired PE is bypassed through registers outside it.
- Predicted parity on every carry-save layer, parity on the registers, a
  checked quotient adder, per-pass residue checks (the fix pass included) that
  name the PE, parity on every pipeline, link, operand and fix-pass quotient
  register of the PE, and predicted valid flags and copied word counts in its
  control. The fix bus is checked where it is driven and at every PE's input
  register, and names a PE only when that PE's register fails alone.
- Residue end checks of every multiplication, residue prediction of every
  vector result, a residue check of every written word at the SECDED encoder,
  slot tags on every read stream, two copies of lkb_fadd in lockstep with
  every output compared and every write held until the compare has passed,
  SECDED on every word and on the job state, and a sequencer with
  complemented copies of its counters, step frame and flight records,
  checkpoints and rollback.
- Retry, PE retirement (a PE named by the first alarms of an operation and
  of its first retry is retired, whatever the word), abort, the abort
  threshold and lock, zeroize with cancel, and the 16-entry error log, which
  records PE errors of both chains of one cycle. An alarm that names one of
  two multiplications in flight (PE, ring buffer, feed and forwarded operand
  words, fix bus, result word, tag and ECC alarms) retries that one alone
  while the other commits.
- A complemented copy of each array scheduler's operation state, and a
  progress limit in lkb_fmgr that aborts a job with FAULT when nothing is
  issued, ended, committed or alarmed for 8,191 cycles, so a control fault
  that stops a job ends it instead of hanging it.
- Registered copies of the retirement mask at the array and at the
  registers, each checked against a complemented twin.
- AXI4-Lite registers with job and completion queues and the interrupt, and
  the AXI4 window onto the host bank with its access rules.
  `sw/lkb_pka_regs.h` is the register header for software, and
  `make test-regmap` checks it against `doc/interface.rst`, the RTL's
  defines and the registers as the bus shows them.
- Synthesis keeps every duplicate and checker, and `make synth` checks the
  netlist for them.

## Measured results

Each figure was measured by the make target in its row, on the RTL named in
the last column. The limits are the specification's, and
`doc/verification.rst` describes each run.

| Figure | Measured | Limit | Make target | Measured on |
|---|---|---|---|---|
| 2,048-bit multiplication, issue to commit | 229 cycles | 260 | `make test-top` | current RTL |
| RSA-2048 CRT signature with verification, dp and dq blinded by 64 bits | 324,742 cycles | 360,000 | `make test-top` | current RTL |
| RSA-4096 CRT signature, blinded likewise | 1,178,165 cycles | 1,450,000 | `make test-top-perf` | RTL before the held write |
| 2,048-bit multiplication, one PE retired | 234 cycles | 520 | `make test-top-perf` | RTL before the held write |
| RSA-2048 CRT signature, one PE retired | 335,427 cycles | 720,000 | `make test-top-perf` | RTL before the held write |
| RSA-4096 CRT signature, one PE retired | 1,210,619 cycles | 2,900,000 | `make test-top-perf` | RTL before the held write |
| Retry of one chain of a pair after a PE alarm, s = 32 and s = 64 | 128 and 230 cycles | 227 and 329 (one multiplication, 127 and 229 cycles, plus 100) | `make test-datapath-full` | current RTL |
| Retry of one chain after a ring buffer, feed, fix bus, result word, tag or ECC alarm, s = 32 and s = 64 | at most 129 and 231 cycles | 227 and 329 | `make test-datapath-full` | current RTL |
| Retry of both multiplications after a full flush, s = 32 and s = 64 | 143 and 235 cycles | 227 and 329 | `make test-datapath-full` | current RTL |
| Transient recovery of alarmed runs, RSA-2048, 2,000 flips | 357 of 357 (100%), none in FAULT, wrong or hung | 95% | `make campaign-recovery` | current RTL |
| Retry cost in the recovery campaign, worst of the 337 recovered runs that converged | 144 cycles | 227 | `make campaign-recovery` | current RTL |
| Stuck-at detection coverage, one PE, whole list of 311,276 collapsed faults | 99.94% of 70,948 faults that corrupt a result (40 misses) | 99% | `make detect-pe` | current RTL |
| Stuck-at detection coverage, lkb_fadd with its downstream checks, whole list of 135,060 collapsed faults | 99.12% of 2,152 faults that corrupt a result (19 misses) | 99% | `make detect-fadd` | current RTL |
| Line coverage at the reduced size, all modules together (three modules of constant functions are under 90%) | 96.4% (1,410 of 1,462 lines) | 90% | `make coverage-ci` | current RTL |
| Coverage points on blocks and branch arms at the reduced size | 97.8% (697 of 713) | 90% | `make coverage-ci` | current RTL |
| Drawn mutant rows that are killed (the table holds 31) | 30 of 31, and row 29 waived | every row killed or waived, at most two waived | `make mutants` | current RTL |
| Release-gating properties of lkb_seq proved without a depth bound | 6 of 6 | all | `make formal` | current RTL |
| Checker mutants that silence one alarm source each, killed by a test | 36 of 36 | all | `make mutants-checkers` | current RTL |
| Tasks of `make formal` decided (proofs unbounded, covers reached) | 48 of 48 | all | `make formal` | current RTL |
| One PE alone, worst slack at 480 MHz, slow corner, before placement | +263.4 ps | 0 | `make synth-pe` | current RTL |
| lkb_fadd alone, worst slack at 480 MHz | +280.4 ps | 0 | `make synth-fadd` | current RTL |
| Reduced top level (4 PEs), worst slack at 480 MHz, before placement | +129.8 ps | 0 | `make synth-reduced` | current RTL |
| Whole design, worst slack at 480 MHz, before placement, `rst_n` timed | +129.1 ps | 0 | `make synth` | current RTL |
| Whole design, worst slack from `rst_n` at its 625 ps budget | +187.6 ps | 0 | `make synth` | current RTL |
| Whole design, cells | 2,202,661 | | `make synth` | current RTL |
| Layout of one PE: routed, no DRC violation, no negative setup or hold slack | not routed; after global routing, setup -8.1 ps at WC on one input path (478 MHz) and hold +14.6 ps at BC; detailed routing stopped after its first iteration with 9,541 violations | routed, clean | `make pnr` | PE of the current RTL without the reset of `n_acc_reg` |
| Netlist of one PE from X against the RTL, four datapath tests | fails: no mismatch on 10,017 compared rows and no X on an output, but 352 of 1,696 flops are X after reset, and X later reaches known flops (cause not traced) | same, every flop known after reset | `make gate-pe` | current RTL |
| Netlist of the reduced top level from X: known control outputs after reset, one MONTMUL and one MODEXP against the reference model | passes, no X on an output or a known flop in 6,208 cycles | passes | `make gate-top` | current RTL |
| Cold CI run from a clean clone with an empty HOME, eight cores | 13 minutes 30 seconds (102 CPU-minutes) | 30 minutes (aim) | `make ci` (through `.ci/run`) | current RTL |

The RTL before the held write of lkb_fadd also lacks the PE-local checks, the
retirement rule, the mask copies and the chain bit of forwarded words, and
the held write adds one cycle to every operation. The PE of the layout row
lacks only the synchronous reset of `n_acc_reg`, which changes no cycle after
reset (`doc/design.rst`, "Reset and sweep").

## Open issues

The known issues of `doc/verification.rst` list every test that fails,
every missed target and every weakness found by reasoning. The main open
items are these:

- `make gate-pe` fails on the current RTL. The PE netlist matches the RTL on
  every compared cycle, but X reaches flops that reset had made known (the
  check names the chain bits of forwarded words, `op1_chain_reg`,
  `m_op_chain` and `err_op_chain`). The cause has not been traced.
- `make pnr` has not produced a routed PE. After global routing the PE
  misses 480 MHz by 8.1 ps on one input path. The top level (about 2.2
  million cells) is too large to lay out on these machines, so only the PE
  is laid out, as a block.
- Before placement, two groups of paths outside the PE (in lkb_seq and
  into the array's second alarm record) have less margin than the PE's
  layout lost to wires and the clock tree, and the top level is not laid
  out.
- A flip of lkb_seq's step state or checkpoint in the cycle of an issue or
  commit ends the job in FAULT or VERIFY (nothing is released) instead of
  recovering, and one such case ends only at the progress limit.
- Three rows of `doc/design_review.rst` have no test, and coverage holes
  marked "missing test" have none yet.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `lkb_full.f`, `lkb_reduced.f`, `lkb_formal.f`, bound checkers in `rtl/checkers/`, the SRAM simulation model in `rtl/models/` |
| `dv/` | Top-level testbench (`dv/tb/`), unit testbenches (`dv/unit/`), SymbiYosys harnesses (`dv/formal/`), gate-level testbenches (`dv/gate/`), generated keys and cases (`dv/tests/cases/`), mutant table (`dv/mutants/`) |
| `doc/` | `interface.rst` (ports and registers), `design.rst` (units and algorithm), `design_review.rst`, `verification.rst`, `synthesis.rst` |
| `sw/` | `lkb_pka_regs.h`, the register header for software |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `scripts/` | Scripts that drive the tools and check their reports |

## Builds

| Build | PEs | MAX_WORDS | Use |
|---|---|---|---|
| full | 32 | 128 | The product, synthesis, target workloads |
| reduced | 4 | 16 | Random regression |
| formal | 2 | 2 | Lint, elaboration and the proofs of `make formal` |

## Testing

The test command is

```
make ci
```

which runs `make lint`, `make elab`, every test of `make test`,
`make mutants`, `make coverage-ci` and `make formal-ci` side by side. The
unit tests and the reduced top-level tests run once, on the coverage models
of `make coverage-ci`. It needs Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with yices and bitwuzla, Python 3 with the
`cryptography`, `kyupy` and `numba` packages, OpenSSL's libcrypto headers
(`libssl-dev`), ccache, and the OpenROAD flow scripts with the ASAP7 platform
in `$FLOW_HOME`, because the detection sample synthesizes one PE, and
lkb_fadd with the units that check it. `.ci/run` installs the packages and
then runs it. `make test` also checks the register header (`test-regmap`)
and that every test named in `doc/design_review.rst` exists
(`test-review`). The full-size datapath test (`make test-datapath-full`),
the long top-level runs (`make test-top-perf`), the checker mutants
(`make mutants-checkers`), the campaigns, the whole detection runs, the
longer proofs (`make formal`), full-size coverage (`make coverage`), the
layout and the gate-level check run outside CI, and `doc/verification.rst`
lists every target.
