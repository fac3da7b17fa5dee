# Grevillea-SLC

Grevillea-SLC is a radiation-tolerant serial link controller for spacecraft
payload networks. It joins five lane PHYs (four active lanes at 5.75 Gbaud and
a hot spare, 18.4 Gbit/s raw) to eight virtual channels and a broadcast
channel, and runs on one 575 MHz clock on ASAP7. Frames are protected by
CRC-16 and resent on a NACK, every RAM carries SECDED, and the link recovers
from lost or corrupted words of any kind.

```
                +------------- MAC <-- i_tick (schedule table)
                | grants        ^ credits from received FCTs, broadcast pending
 AXI4-S x8 --> VC TX buffers --> retry TX --> framer --> ML TX --> lane TX x5 --> PHY
 bcast in  --> bcast unit --^      (retry     ^ RETRY, NACK, ACK, FCT, INIT   (policy, sleep, SKIP)
               (TX queue, fill)    buffer)    | from retry RX, link control and VC RX buffers
 AXI4-S x8 <-- VC RX buffers <-- deframer <-- ML RX (deskew) <-- lane RX x5 <-- PHY
 bcast out <-- bcast unit <-----'  '--> retry RX, link control (INIT, restart), MAC, retry TX (NACK)
               (filter, RX queue)       lane RX x5 --> NACK fast path --> retry TX
 APB4 <--> registers and statistics --> o_irq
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
  health reported to the other, and the spare promoted at an announced row.
- A lane-count policy driven by transmit demand, lanes that sleep and wake
  with the STANDBY word, the wake intent and a join row, a join guard, and
  recovery when the last awake lane breaks.
- SKIP rows that a PHY elastic buffer may drop or repeat, for ends whose
  clocks differ by up to 200 ppm.
- Data, broadcast and idle frames with CRC-16, control words with CRC-8, ACK, NACK, FCT,
  RETRY and INIT embedded inside frames.
- NACK-driven retry with a polarity bit, a 1,024-word retry buffer with SECDED
  in 16 slots, repeated NACKs with a 48-cycle hold-off and ACK coalescing.
- Per-VC flow-control credits in 64-word units with FCT refresh, credit
  violation detection and credit resynchronization.
- A pipelined MAC with eight priority levels, bandwidth credit counters,
  round-robin within a level, a 256-entry schedule table advanced by a tick
  that cancels a granted frame not yet started, per-VC maximum frame length,
  and one free-slot count for the retry buffer shared with broadcasts.
- A broadcast channel with a 4-entry transmit queue and an 8-entry receive
  queue with SECDED, and one acceptance filter for local and link broadcasts
  by port of arrival, minimum interval and time-out, with an age that
  saturates. The filter's 256-entry channel table sits in a register-file RAM
  with SECDED and tripled valid bits, takes one lookup per cycle in arrival
  order with read-modify-write forwarding, and counts its own corrected and
  uncorrectable errors.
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
| `dv/cover/` | Cover properties bound into the RTL, the coverage exclusions with their reasons, and the coverage check |
| `dv/gate/` | Gate-level benches for the synthesized netlist |
| `dv/mutants/` | Mutant table and scripts |
| `dv/tests/cases/` | Test lists with their seeds, and unit test seeds |
| `model/` | Murphi models of the retry protocol |
| `formal/` | SymbiYosys proofs |
| `syn/` | Elaboration check, OpenROAD flow configuration, timing constraints, port budgets and report checks |
| `sw/` | C register header |
| `doc/` | Specification and design documents |

## Building and testing

You need Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys and
eqy with the Yices solver, Python 3, GNU make and a C++ compiler. The test
command, which CI runs through `.ci/run`, is:

```
make -k -j8 JOBS=2 lint elab test coverage formal && make JOBS=8 mutants
```

A test named in `dv/known_failures.txt` runs and is reported as a known
failure without failing the target, and fails it once it passes, so the list
is kept current.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the shipped build, with the waivers and their reasons in the RTL and `rtl/gsl_lint.vlt`, and a check that every SystemVerilog file is in the format of `verible-format.flags` |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test` | Every unit test, the back-to-back tests and the link partner tests, each on a fixed seed from random initial state with assertions on |
| `coverage` | Merges the coverage of every test and fails below 90% of the RTL's lines or branches, on a cover point of `dv/cover` that its test does not hit, or on data it cannot read (see `doc/verification.rst`) |
| `formal` | Runs the SymbiYosys proofs of `formal/` (see `doc/formal.rst`) |
| `mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its test |
| `model` | Runs the Murphi models with rumur (outside CI) |
| `synth` | Synthesizes the full design with the OpenROAD flow named by `FLOW_HOME`, prints the cells of each unit, reports timing at both corners and writes port budgets for the unit layouts (outside CI) |
| `pnr` | Lays out one unit, `make pnr UNIT=gsl_framer`, with the port budgets of `make synth`, and fails on a missing report, an unrouted net, a router DRC violation or a negative slack at either corner (outside CI) |
| `gate` | Starts the synthesized netlist from unknown state in Icarus and checks every control output through reset, then builds the back-to-back bench on it (outside CI) |

## Measured results

Each figure below was printed by the test named beside it, on the design as
committed, from random initial state with assertions on.

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Goodput, eight saturated VCs, 64-word frames, four lanes, both directions at once, 1 KB packets | at least 92% of 18.4 Gbit/s | 94.23% | `make test`, top `goodput` |
| The same with 256-byte packets | reported | 93.13% | `make test`, top `goodput` |
| ACK words per frame under saturation | reported | 0.250 | `make test`, top `goodput` |
| Each VC's share of data words over 100,000 words, eight saturated VCs at one priority, three reservation sets | within 2% of its reservation | worst error 0.78% | `make test`, top `vc_share` |
| NACK's last symbol at the PHY to the first symbol of the resent SDF, one to four lanes, 0 and 32 cycles of skew | at most 24 cycles | 17 cycles worst (one lane), 11 on four lanes | `make test`, top `nack_latency` |
| Lane-cycles in standby at 25% offered load each way, all five lanes, after the policy settles | at least half | 60.0% on each side back to back, 60.0% each way against the partner | `make test`, top `standby_quarter` and partner `partner_standby_quarter` |
| Controller's part of a wake, at the PHY ports, 32 cycles of skew with the intent lane late | at most 64 cycles | at most 64 cycles over 20 wakes back to back, 63 cycles for each of three wakes against the partner, 60 to 63 cycles over 18 wakes with SKIP rows falling due at each step of the wake | `make test`, top `wake_latency`, `skip_in_wake` and partner `partner_wake` |
| Goodput with SKIP words dropped or repeated at +200 and -200 ppm per lane on one clock, 32 cycles of skew | at least 92%, no retry | 94.21% to 94.26% with no NACK or RETRY back to back, 92.59% and 95.57% with no NACK or RETRY against the partner | `make test`, top `clock_offset` and partner `partner_clock_offset` |
| Goodput with each end on its own clock and an elastic buffer per lane between them, four lanes, saturated both ways | at least 92%, no loss, no retry | 94.23% to 94.27% at +100 and -100 ppm, 94.20% to 94.29% at +200 and -200 ppm, no NACK, RETRY or loss | `make test`, top `clock_domains_fast_slow`, `clock_domains_slow_fast`, `clock_domains_wide_fast_slow`, `clock_domains_wide_slow_fast` |
| A local broadcast's wait from its port to its SBF at the PHY, behind saturated VC frames | the bound the specification's steps give (395 cycles on one lane, 128 on four) | worst 366 and mean 228 cycles on one lane, worst 101 and mean 60 on four | `make test`, top `bcast_wait` |
| Goodput on three lanes after a data lane and the spare are lost | reported against three quarters of the link | 70.60% and 70.49% of 18.4 Gbit/s, 94.14% and 93.98% of three quarters | `make test`, top `degraded_three` |
| One VC alone, four lanes, 1 KB packets, channel latency 5 cycles (the least the PHY model gives) | fills the link | 93.81% at 0 and at 32 cycles of skew | `make test`, top `single_vc` |
| One VC alone at the specification's stated limit, channel latency 17 cycles, 32 cycles of skew | fills the link (92%) | 87.56% | `make test`, top `single_vc` (known failure) |
| Line and branch coverage of the RTL, merged over every unit, back-to-back and partner test | at least 90% each | 99.6% of lines (3,012 of 3,025), 98.6% of branches (1,231 of 1,248), 68 of 71 cover points hit | `make coverage` |
| Time of the CI test command on 8 cores, with 68 mutant rows (64 killed, 3 proved equivalent by eqy, 1 waived); one killed row left the table afterwards with the copied FIFO it was drawn in | at most 30 minutes | 21 min 10 s | `.ci/run` |
| Worst setup slack, ASAP7 slow corner, 575 MHz, synthesized netlist before placement, ideal clock | at least 0 | +89 ps (+669 ps at the fast corner) | `make synth` |
| Worst hold slack, same netlist before placement and hold repair | at least 0 | −17 ps slow, −49 ps fast, on lane receive and register-file macro write-data pins | `make synth` |
| Synthesized size | reported | 197,156 cells and 42 register-file macros | `make synth` |

The synthesis figures come from the design with the broadcast filter in its
RAM. They were taken before the last one-line change to the multi-lane
transmitter's SKIP placement and before the broadcast wait queues moved onto
the shared small FIFO, and have not been rerun since.

Cells of each unit, from `make synth`, before and after the filter table moved
into its RAM:

| Unit | Cells before | Cells now |
|---|---|---|
| Lane units (5) | 5,292 | 5,337 |
| Multi-lane | 23,672 | 23,682 |
| Framer | 867 | 864 |
| Deframer | 1,241 | 1,244 |
| Retry transmitter | 10,193 and 8 macros | 10,188 and 8 macros |
| Retry receiver | 743 | 717 |
| Link control | 520 | 520 |
| MAC | 18,203 | 18,066 |
| VC buffers (both banks) | 83,710 and 32 macros | 83,570 and 32 macros |
| Broadcast unit without its filter | 9,943 | 12,537 |
| Broadcast filter | 41,508 | 5,052 and 2 macros |
| Registers and statistics | 35,268 | 35,360 |
| Block | 231,179 and 40 macros | 197,156 and 42 macros |

The units below have been laid out alone with `make pnr UNIT=<module>`, with
the port budgets that `make synth` derives from the whole block. Each passed
on its second run, after the first missed setup at the slow corner by 60 ps
and 45 ps. No other unit has been laid out yet.

| Unit | Cells | Setup slack, slow / fast | Hold slack, slow / fast | Router DRC | Unrouted nets |
|---|---|---|---|---|---|
| `gsl_retry_rx` | 884 | +10 / +135 ps | +48 / +8 ps | 0 | 0 |
| `gsl_framer` | 1,089 | +82 / +238 ps | +49 / +10 ps | 0 | 0 |

## Known issues

| Issue | Reason |
|---|---|
| One VC alone gets 87.56% of the link at a one-way channel latency of 17 cycles and 32 cycles of skew, not the full link the specification states. | The design's credit loop is about 6 cycles longer than the specification's count. The registered fill port, added to meet timing, costs one of them. A receive word also counts against the credits until the sink takes it, and the last word of a frame inside a packet waits in the stream stage for the next frame's first word, because only that word shows whether the beat is the packet's last. The top test `single_vc` is listed in `dv/known_failures.txt`. |
| Only the retry receiver and the framer have been laid out. Every other unit, the RAM units among them, still has to pass `make pnr`, and the one-VC layout of `gsl_vc_tx` has no port budget from `make synth` yet. | A layout of about 1,000 cells took 11 to 16 minutes on a shared machine. A one-VC layout stopped with 1,213 router violations left. |
| No top-level test has run on the synthesized netlist. `make gate` passes its reset check from unknown state in Icarus, but its Verilator build of the back-to-back bench on the netlist did not finish. | The build had not left Verilator's front end after 72 minutes. The reset check has not been rerun on a netlist with the flow's own hierarchy since the VC FIFO change that removed its unknown outputs. |
| Hold slack is negative before placement (−17 ps and −49 ps) at the lane receive flops and the register-file macros' write data. | Hold is repaired in layout, and both laid-out units meet hold at both corners. The units that hold these paths have not been laid out. |
| Three cover points are not hit: a NACK taken while a RETRY is owed, a link restart between a processed NACK and its RETRY, and a full VC receive RAM. | The first cannot happen with a partner that follows the specification. No test places the second. The third needs a new definition, because the receive RAM never holds 256 words. They are listed in `dv/cover/cover_points.tsv`. |
| Four cover statements of the INIT handshake message model are not hit at any setting of `make model`, so each setting leaves them out. | They need the partner to leave UP without a reset while this end waits in INIT, which no disturbance of the model causes. The protocol model document names the directed tests for those cases. |
| A double-bit fault that stays in one entry of the broadcast filter table lets every broadcast on that channel through that finds no lookup of the channel in the four cycles before it, so the channel's rate limit is lost. | BCAST_ECC_DOUBLE counts every such lookup, but no register names the failing channel. |
| The formal proofs of the retry transmitter and the broadcast filter run at reduced sizes, and the equivalence of the default-size retry transmitter with its form before it took parameters is not proven. | Yosys cell counts of the flattened retry transmitter are identical before and after, and every retry test runs the default size with the same properties as assertions. |
| The back-to-back suite runs the broadcast filter with a 16-cycle time unit and a 12-bit stamp, so the age wrap fits in a short test. The link partner suite runs the default 256-cycle unit and 18-bit stamp, so no partner test crosses a wrap. | The broadcast unit test runs idle channels across one, two and three wraps with a 4-cycle unit and a 10-bit stamp, and runs a second instance at the default setting. |
| In two of seven seeds of the broadcast flood with resets, the link restarts a second time about 100 cycles after a reset, and the first broadcast taken after the reset is dropped with the restart. | The specification allows the drop. Why the link restarts twice has not been looked into. |
| Broadcasts granted but not yet acknowledged are dropped at a link restart, as specified, and no counter counts them. | Not built. |
| The link partner bench runs both ends on one clock, and the separate-clock tests run 24 cycles of PHY skew, the specification's limit with elastic buffers. | The back-to-back bench runs the ends on separate clocks. |
| At full load after a step up, `partner_load_steps` measures 92.19% of the link to the partner and 91.80% to the block, and a one-cycle shift of the test's timing once gave 89.06% to the partner. | The test steps the load and the lane count, and the 92% goodput target is measured by `goodput` on a settled link. The margin after a step has not been studied. |
| The CRC-16 misses a lost data word about once in 65,536 cases, because the end word carries no length. | Inherent in the frame format. The framer unit test counts such misses. |
| Unit tests were written by the designers of their units. The top-level and partner testbenches were written from the specification alone. | Only the top-level environments are independent. |
