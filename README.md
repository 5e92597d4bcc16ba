# Lakebed-PKA

Lakebed-PKA is a fault-detecting public-key engine for RSA and finite-field
Diffie-Hellman. It runs Montgomery multiplication, modular exponentiation with
a fixed 4-bit window and RSA-CRT signing with verification on a ring of 32
Montgomery processing elements, for moduli of 1,024 to 4,096 bits. Every
arithmetic path carries concurrent error detection, failed operations are
retried, and a CRT signature is verified before the host can read it. The RTL
is Verilog-2005 for ASAP7 at 480 MHz.

```
 AXI4-Lite --+                      +----------- lkb_fmgr <-- alarms from every unit
 AXI4 64b ---+ lkb_regs -- job --> lkb_seq -- op/commit --+--> lkb_mmarray --CS words--> lkb_fadd --> bank write
 irq <-------+    |                    |                  |        ^  | q, qf                 |
                  +-- host port --> lkb_opmem <-----------+--------+  +------> lkb_resid <----+
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `lkb_full.f`, `lkb_reduced.f`, `lkb_formal.f`, bound checkers in `rtl/checkers/`, the SRAM simulation model in `rtl/models/` |
| `dv/` | Top-level testbench (`dv/tb/`), unit testbenches (`dv/unit/`), SymbiYosys harnesses (`dv/formal/`), gate-level testbenches (`dv/gate/`), generated keys and cases (`dv/tests/cases/`), mutant table (`dv/mutants/`) |
| `doc/` | `interface.rst` (ports and registers), `design.rst` (units and algorithm), `design_review.rst`, `verification.rst` |
| `sw/` | `lkb_pka_regs.h`, the register header for software |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Builds

| Build | PEs | MAX_WORDS | Use |
|---|---|---|---|
| full | 32 | 128 | The product, synthesis, target workloads |
| reduced | 4 | 16 | Random regression |
| formal | 2 | 2 | Lint, elaboration and the release-gating checks of `make formal` |

## Testing

The test command is

```
make ci
```

which runs `make lint`, `make elab`, `make test` and `make mutants` side by
side. It needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
the `cryptography`, `kyupy` and `numba` packages, OpenSSL's libcrypto headers
(`libssl-dev`), ccache, and the OpenROAD flow scripts with the ASAP7 platform
in `$FLOW_HOME`, because the detection sample synthesizes one PE, and
lkb_fadd with the units that check it.
`.ci/run` installs the packages and then runs it. The full-size datapath
test (`make test-datapath-full`) and the mutants that silence each checker
(`make mutants-checkers`) run outside CI.

## Features and status

Working and tested at the top level:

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
  SECDED on every word and on the job state, and a
  sequencer with complemented copies of its counters, step frame and flight
  records, checkpoints and rollback.
- Retry, PE retirement (a PE named by the first alarms of an operation and
  of its first retry is retired, whatever the word), abort, the abort
  threshold and lock, zeroize with cancel, and the 16-entry error log, which
  records PE errors of both chains of one cycle. An alarm that names one of
  two multiplications in flight (PE, ring buffer, feed and forwarded operand
  words, fix bus, result word, tag and ECC alarms) retries that one alone
  while the other commits.
- Registered copies of the retirement mask at the array and at the
  registers, each checked against a complemented twin.
- AXI4-Lite registers with job and completion queues and the interrupt, and
  the AXI4 window onto HB with its access rules. `sw/lkb_pka_regs.h` is the
  register header.
- Synthesis keeps every duplicate and checker, and `make synth` checks the
  netlist for them.

Fault campaigns, outside CI with a small sample of each in CI:

- `make campaign-recovery` flips 2,000 single bits of array, accumulator,
  residue and sequencer state during RSA-2048 jobs, each run forked from the
  fault-free simulation at its flip. Its last complete run, on the RTL
  before the changes listed under Measured results, classified all 2,000:
  339 of the 342 alarmed runs recovered, three ended in FAULT, and none
  released a wrong output or hung. A run on the final RTL did not finish:
  stopped after 90 minutes on a loaded machine, it had classified 179 of
  the 2,000 flips, the short runs first, and the 28 of them that raised an
  alarm recovered.
- `make detect` measures stuck-at detection coverage of one synthesized PE,
  and of lkb_fadd together with the units that check its results, with
  kyupy. The runs on the whole fault lists of the final RTL did not finish.
  The PE meets the 99% target on the random sample of its faults that was
  done, and lkb_fadd misses it on its small sample, with two misses in the
  held write data (`doc/verification.rst`).

`make coverage-ci` measures line coverage of every RTL module and the
functional coverage bins at the reduced size, with every uncovered line and
every hole listed in `doc/verification.rst`. Its one run was on the RTL
before the latest changes, and the full-size merge, `make coverage`, is
defined but has not been run yet.

`make pnr` lays out one PE as a block on ASAP7 at 480 MHz, with setup at
the slow and hold at the fast corner. Its one run has not produced a routed
result, and the top level (about 2.2 million cells) is too large to lay out
on these machines (`doc/synthesis.rst`).

`make gate` simulates the netlists of one PE and of the reduced top level
from X in Icarus. The PE gives the RTL's outputs on every compared cycle of
four datapath tests. The top level fails: control flops and the AXI4
window's READY outputs go X, so no job runs (`doc/verification.rst`).

SymbiYosys proves the job queue, release gating without a depth bound
(the retry of one chain included), the checker lemmas of the PE trees and
the residue arithmetic, and one mutant's equivalence (`make formal`, outside
CI). `make formal-ci` runs the release gating and the faster lemmas and is
not yet part of `make ci`. The composition of the lemmas into the end check
is argued in `doc/verification.rst`, not proved.

## Measured results

| Figure | Measured | Limit | Make target |
|---|---|---|---|
| 2,048-bit multiplication, issue to commit | 229 cycles | 260 | `make test-top` |
| RSA-2048 CRT signature with verification, dp and dq blinded by 64 bits | 324,742 cycles | 360,000 | `make test-top` |
| RSA-4096 CRT signature, blinded likewise | 1,178,165 cycles | 1,450,000 | `make test-top-perf` |
| 2,048-bit multiplication, one PE retired | 234 cycles | 520 | `make test-top-perf` |
| RSA-2048 CRT signature, one PE retired | 335,427 cycles | 720,000 | `make test-top-perf` |
| RSA-4096 CRT signature, one PE retired | 1,210,619 cycles | 2,900,000 | `make test-top-perf` |
| Retry of one chain of a pair after a PE alarm, s = 32 and s = 64 | 128 and 230 cycles | 227 and 329 (one multiplication, 127 and 229 cycles, plus 100) | `make test-datapath-full` |
| Retry of one chain after a ring buffer, feed, fix bus, result word, tag or ECC alarm, s = 32 and s = 64 | at most 129 and 231 cycles | 227 and 329 | `make test-datapath-full` |
| Retry of both multiplications after a full flush, s = 32 and s = 64 | 143 and 235 cycles | 227 and 329 | `make test-datapath-full` |
| Transient recovery after an alarm, RSA-2048, 2,000 flips (earlier RTL; the run on the final RTL did not finish) | 339 of 342 (99.1%) | 95% | `make campaign-recovery` |
| Retry cost in the recovery campaign, worst run (earlier RTL) | 210 cycles | 226 | `make campaign-recovery` |
| Stuck-at detection coverage, one PE (random sample of 57,294 of 308,458 faults in 73 minutes; the whole-list run was stopped there) | 99.95% | 99% | `make detect-pe` |
| Stuck-at detection coverage, lkb_fadd with its downstream checks (random sample of 4,095 of 134,132 faults in 72 minutes; the whole-list run was stopped there) | 96.15% (2 misses) | 99% | `make detect-fadd` |
| One PE alone, worst slack at 480 MHz, slow corner, before placement | +172.6 ps | 0 | `make synth-pe` |
| Reduced top level (4 PEs), worst slack at 480 MHz | +215.9 ps | 0 | `make synth-reduced` |
| Whole design, worst slack at 480 MHz | +88.7 ps | 0 | `make synth` |
| Whole design, cells | 2,189,729 | | `make synth` |

The held write of lkb_fadd adds one cycle to every operation, and so to the
retry limits. The figures of `test-top-perf`, `campaign-recovery` and `synth` above were
measured on the RTL before it and before the PE-local checks, the
retirement rule, the mask copies and the chain bit of forwarded words. The
run of `campaign-recovery` on the final RTL did not finish, and the others
have not been measured again.

`doc/verification.rst` lists every test target and the known issues, and
`doc/synthesis.rst` the timing paths and their fixes.
