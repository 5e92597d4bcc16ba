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

This section is filled in from measured results.

## Known issues

See `doc/verification.rst`.
