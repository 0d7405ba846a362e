# Ballater-LDPC

Ballater-LDPC is a GF(64) non-binary LDPC codec subsystem for the NAND read
path of an SSD controller. It decodes with Extended Min-Sum over messages of
n_m (LLR, symbol) couples, using pre-sorted forward-backward check nodes built
from S-bubble elementary nodes, and encodes systematic codes with a closed
staircase parity part. Firmware drives it through AXI4-Lite registers and
descriptor rings in memory, and all data moves through its own AXI4 master.

```
 AXI4-Lite --> bal_regs -----------------------------------+--> irq
                 | doorbells          completion records ^  |
                 v                                      |  |
             bal_ring_fetch --> bal_job_table ----------+--+--> re-read port (held idle)
                                  |         |         |
                             bal_encoder  bal_core 0  bal_core 1 (large build)
                                  |         |         |
                                  +---------+---------+--> bal_dma --> AXI4 256-bit master
```

There are two builds with the same ports, register map and 16 code slots.

| Build | Cores | CNPs per core | n_m |
|-------|-------|---------------|-----|
| large | 2     | 16            | 16  |
| small | 1     | 4             | 12  |

## Layout

| Path | Contents |
|------|----------|
| rtl/ | SystemVerilog RTL, `rtl/bal.f` and `rtl/bal_check.f` file lists, bound checkers in `rtl/check/` |
| include/bal_regs.h | register and descriptor header for firmware and the testbench |
| doc/ | specification and user guide (reStructuredText), starting at `doc/index.rst` |
| dv/ | C reference model, unit and subsystem testbenches, protocol model, formal proofs, mutants |
| syn/ | OpenROAD flow configuration and constraints |

## Running

| Command | What it runs |
|---------|--------------|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad drivers |
| `make test BUILD=large SEED=7` | every unit and subsystem suite of one build |
| `make test BUILD=small TEST=cnp` | one suite (a unit name or a subsystem test name) |
| `make mutants` | the drawn RTL mutants of the units whose tests pass |
| `make model` | the Murphi model of the re-read protocol (needs the rumur package) |
| `make fer BUILD=small FRAMES=2000` | frame error rate of the fixed-point model against the floating-point decoder |
| `make formal` | SymbiYosys proofs |
| `make ci` | what continuous integration runs |

The test command of this repository is `make ci`.

## Features

STATUS_TABLE

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
