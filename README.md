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
retry protocol, `doc/formal.rst` the proofs, and `doc/verification.rst` the
tests and what each covers.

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

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and eqy with
the Yices solver, GNU make and a C++ compiler. The test command, which CI runs
through `.ci/run`, is:

```
make -k -j8 JOBS=2 lint elab test formal && make JOBS=8 mutants
```

A test named in `dv/known_failures.txt` runs and is reported as a known
failure without failing the target, and fails it once it passes, so the list
is kept current.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the shipped build, with the waivers and their reasons in `rtl/gsl_lint.vlt` |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test` | Every unit test, the back-to-back tests and the link partner tests, each on a fixed seed from random initial state with assertions on |
| `formal` | Runs the SymbiYosys proofs of `formal/` (see `doc/formal.rst`) |
| `mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its test |
| `model` | Runs the Murphi models with rumur (outside CI) |
| `synth` | Synthesizes the full design with the OpenROAD flow named by `FLOW_HOME` and reports timing at both corners (outside CI) |

## Measured results

Each figure below was printed by the test named beside it, on the design as
committed, from random initial state with assertions on.

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Goodput, eight saturated VCs, 64-word frames, four lanes, both directions at once, 1 KB packets | at least 92% of 18.4 Gbit/s | 94.42% | `make test`, top `goodput` |
| The same with 256-byte packets | reported | 93.35% | `make test`, top `goodput` |
| ACK words per frame under saturation | reported | 0.249 | `make test`, top `goodput` |
| NACK's last symbol at the PHY to the first symbol of the resent SDF, 0 and 32 cycles of skew | at most 24 cycles | 17 on one lane, 13 on two, 11 on three and four | `make test`, top `nack_latency` |
| One VC alone, four lanes, 1 KB packets, channel latency 5 cycles (the least the PHY model gives) | fills the link | 94.00% at 0 skew, 93.98% at 32 cycles | `make test`, top `single_vc` |
| One VC alone at the specification's stated limit, channel latency 17 cycles, 32 cycles of skew | fills the link (92%) | 91.16%, full only up to 12 cycles | `make test`, top `single_vc` (known failure) |
| Worst setup slack, ASAP7 slow corner, 575 MHz, synthesized netlist before placement, ideal clock | at least 0 | +286 ps (+756 ps at the fast corner) | `make synth` |
| Worst hold slack, same netlist before placement and hold repair | at least 0 | −17 ps slow, −49 ps fast, on register-file macro write-data pins | `make synth` |
| Synthesized size | reported | 110,756 cells, including 40 register-file macros | `make synth` |
| Each VC's share within 2% of its reservation over 100,000 words | within 2% | not measured | bandwidth counters not built |
| Lane-cycles in standby at 25% offered load | at least half | not measured | lane-count policy not built |
| Controller's share of the wake time | at most 64 cycles | not measured | wake not built |

## Known issues

| Issue | Reason |
|---|---|
| The broadcast unit is not built. `o_bc_tx_tready` and `o_bc_rx_tvalid` are held low, and broadcast input is ignored. | Not built yet. The top test `resets` fails its broadcast TREADY checks in the first cycle after reset and is listed in `dv/known_failures.txt`. |
| The lane-count policy, lane sleep and wake with the wake intent and join row, and the join guard are not built. Lanes outside the map are never put to standby. The rules of the second review on waking the only broken direction, the join guard and the wake lead are in the specification only. | Not built yet. The partner test `partner_block_standby` fails and is listed in `dv/known_failures.txt`. The standby and wake targets are not measured. |
| The bandwidth credit counters, the schedule table's effect on grants and the tick are not built. `i_tick` is ignored, so a tick cancels no grant. | Not built yet. The VC share target is not measured. |
| One VC alone keeps the link full only up to a one-way channel latency of 12 cycles at 32 cycles of skew, not the 17 cycles the specification states. | The design's credit loop is about 10 cycles longer than the specification's count. The top test `single_vc` fails and is listed in `dv/known_failures.txt`. |
| Spare promotion and three-lane operation follow from the map taking the lowest usable lanes. They are tested in the multi-lane unit test only, not at the top level. | No top-level test fails a lane yet. |
| A double-bit error in the retry buffer sends that word as EEP, but the rest of the packet is still sent and arrives as a new packet. | The retry transmitter does not drop the remainder of the packet, as the specification requires. This is a known data corruption on a double upset. |
| No word may be dropped or repeated to absorb a clock difference between the two ends. | The block assumes a common reference clock, as the specification states. No skip word is defined. |
| The INIT handshake as specified (each side's own toggle with a filter on the partner's last toggle) is not the scheme the protocol model checked (the acknowledge echoing the requester's toggle). | The specified handshake is checked by the link control unit test and the top-level and partner tests, not by a model. |
| The retry transmitter's formal check is bounded at depth 16, which reaches three outstanding frames, not a full window. | Deeper runs passed the time limit. |
| In rare cases the framer can send an SIF with the new polarity in the cycles between a processed NACK and its RETRY, which costs one extra NACK episode. | The framer learns of a processed NACK only from the RETRY request. |
| After a credit resynchronization, a NACK that restarts the resend of charged frames can stop the send side for good, because the MAC counts charged frames by their starts and a resent frame is counted twice. | Needs a resend-restart signal from the retry transmitter to the MAC. Found by reading, no test shows it. |
| The MAC's wait time-out runs from the last grant to the VC, not from the arrival of the oldest waiting word. | Approximation in the MAC. |
| The ignored-NACK counter counts at most one per cycle, and the statistics count one ECC event per cycle when both VC buffers of a direction see one. The lane-unhealthy event is not driven. | Event paths carry one pulse per cycle. |
| The CRC-16 misses a lost data word about once in 65,536 cases, because the end word carries no length. | Inherent in the frame format. The framer unit test counts such misses. |
| Unit tests were written by the designers of their units. The top-level and partner testbenches were written from the specification alone. | Only the top-level environments are independent. |
| Coverage is not measured, `make pnr` is not set up, and no gate-level simulation has been run. Hold slack is only known before placement. | Not done yet. |
