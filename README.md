# Grevillea-SLC

Grevillea-SLC is a radiation-tolerant serial link controller for spacecraft
payload networks. It joins five lane PHYs (four active lanes at 5.75 Gbaud and
a hot spare, 18.4 Gbit/s raw) to eight virtual channels and a broadcast
channel, and runs on one 575 MHz clock on ASAP7. Frames are protected by
CRC-16 and resent on a NACK, every RAM carries SECDED, and the link recovers
from lost or corrupted words of any kind.

```
 AXI4-S x8 --> VC TX buffers --> MAC --> retry TX --> framer --> ML TX --> lane TX x5 --> PHY
 bcast in  --> (not built)          (retry buffer)      ^                    |
                                                        | ACK, NACK, FCT     | NACK fast path
 AXI4-S x8 <-- VC RX buffers <-- deframer <-- ML RX (deskew) <-- lane RX x5 <-- PHY
 bcast out <-- (not built)    |--> retry RX
 APB4 <--> registers and statistics
```

The specification is `doc/interface.rst`. It describes the ports, the words and
frames on the link, the retry protocol, credits, lanes, the MAC, broadcast, the
register map (`doc/registers.rst`) and the resets, and it is the document to
verify against. `doc/design_review.rst` lists the faults found in the plan and
what covers each. `doc/protocol_model.rst` describes the Murphi models of the
retry protocol.

## Features

- Five lane units with the PHY standby handshake, comma alignment, LANE_STATE
  initialization with crossed-lane detection, a leaky-bucket error counter and
  a NACK fast path ahead of the deskew.
- Multi-lane striping over one to four lanes, ALIGN rows every 256 rows and on
  every change, deskew of up to 32 cycles between lanes, each side's receive
  health reported to the other, and the spare standing in for a lost lane.
- Data and idle frames with CRC-16, control words with CRC-8, ACK, NACK, FCT,
  RETRY and INIT embedded inside frames.
- NACK-driven retry with a polarity bit, a 1,024-word retry buffer with SECDED
  in 16 slots, repeated NACKs with a 48-cycle hold-off and ACK coalescing.
- Per-VC flow-control credits in 64-word units with FCT refresh, credit
  violation detection and credit resynchronization.
- A pipelined MAC with eight priority levels, round-robin within a level,
  per-VC maximum frame length and one free-slot count for the retry buffer.
- 256-word TX and RX buffers per VC with SECDED and a 32-bit AXI4-Stream port
  each way.
- APB4 registers with per-lane, per-VC and link statistics, and a C header in
  `sw/gsl_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `gsl.f` (design) and `macros.f` (simulation models of the ASAP7 register-file macros) |
| `dv/unit/` | Unit testbenches, one folder per unit with its file list |
| `dv/top/` | Top-level testbench with two blocks back to back, reference model and scoreboard |
| `dv/partner/` | Top-level testbench with a link partner written from the specification |
| `dv/mutants/` | Mutant table and scripts |
| `dv/tests/cases/` | Seeds and test inputs |
| `model/` | Murphi models of the retry protocol |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration check, OpenROAD flow configuration and timing constraints |
| `sw/` | C register header |
| `doc/` | Specification and design documents |

## Building and testing

You need Verilator 5, slang, Yosys with `read_slang`, GNU make and a C++
compiler. The test command, which CI runs through `.ci/run`, is:

```
make -j8 lint elab test && make mutants
```

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the shipped build, with the waivers and their reasons in `rtl/gsl_lint.vlt` |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test` | Every unit test and every top-level test, each on a fixed seed from random initial state with assertions on |
| `mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its test |
| `model` | Runs the Murphi models with rumur (outside CI) |
| `synth` | Synthesizes the full design with the OpenROAD flow and reports timing at both corners (outside CI) |

## Measured results

Results are filled in from the runs named in each row.

## Known issues

The known issues are listed here with their reasons.
