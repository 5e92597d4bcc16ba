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
| `dv/` | Top-level testbench (`dv/tb/`), unit testbenches (`dv/unit/`), generated keys (`dv/tests/cases/`), mutant table (`dv/mutants/`) |
| `doc/` | `interface.rst` (ports and registers), `design.rst` (units and algorithm), `design_review.rst`, `verification.rst` |
| `sw/` | `lkb_pka_regs.h`, the register header for software |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Builds

| Build | PEs | MAX_WORDS | Use |
|---|---|---|---|
| full | 32 | 128 | The product, synthesis, target workloads |
| reduced | 4 | 16 | Random regression |
| formal | 2 | 2 | Lint only so far |

## Testing

The test command is

```
make ci
```

which runs `make lint`, `make elab`, `make test` and `make mutants`. It needs
Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with the
`cryptography` package, and OpenSSL's libcrypto headers (`libssl-dev`).
`.ci/run` installs the packages and then runs it.

## Features and status

Working and tested at the top level:

- MONTMUL, MODEXP with a fixed 4-bit window and exponents up to 64 bits past
  the modulus, and RSA_CRT with Garner recombination and verification with the
  public exponent before release, for any length from one word to MAX_WORDS.
  The engine computes N', Ñ, R mod N and R^2 mod N itself.
- The quotient-pipelined PE ring with a fix pass, product mode, predicted
  parity on every carry-save layer, parity on the registers, a checked
  quotient adder, per-pass residue checks that name the PE, and retirement of
  failing PEs.
- Residue end checks of every multiplication and slot tags on every read
  stream, duplicated carry chains in lkb_fadd, SECDED on every word, and a
  sequencer with duplicated counters and lengths, checkpoints and rollback.
- Retry, PE retirement, abort, the abort threshold and lock, zeroize with
  cancel, and the 16-entry error log.
- AXI4-Lite registers with job and completion queues and the interrupt, and
  the AXI4 window onto HB with its access rules. `sw/lkb_pka_regs.h` is the
  register header.

Not built yet: two multiplications in flight, formal proofs, coverage, the
detection-coverage and recovery campaigns, and layout.

## Measured results

| Figure | Measured | Limit | Make target |
|---|---|---|---|
| 2,048-bit multiplication, issue to commit | 228 cycles | 260 | `make test-top` |
| RSA-2048 CRT signature with verification, dp and dq blinded by 64 bits | 384,493 cycles (missed) | 360,000 | `make test-top` |
| RSA-4096 CRT signature | not measured | 1,450,000 | `make test-top-perf` |
| One PE alone, worst slack at 480 MHz, slow corner, before placement | +39 ps | 0 | `make synth-pe` |
| Whole design, worst slack at 480 MHz (timing not closed) | -6,505 ps | 0 | `make synth` |
| Whole design, cells | 2,063,412 | | `make synth` |

`doc/verification.rst` lists every test target and the known issues, and
`doc/synthesis.rst` the timing paths and their fixes.
