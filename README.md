# Grevillea-SLC

Grevillea-SLC is a radiation-tolerant serial link controller for spacecraft
payload networks. It joins five lane PHYs (four active lanes at 5.75 Gbaud and
a hot spare, 18.4 Gbit/s raw) to eight virtual channels and a broadcast
channel, and runs on one 575 MHz clock on ASAP7. Frames are protected by
CRC-16 and resent on a NACK, every RAM carries SECDED, and the link recovers
from lost or corrupted words of any kind.

```
 AXI4-S x8 --> VC TX buffers --> MAC --> retry TX --> framer --> ML TX --> lane TX x5 --> PHY
 bcast in  --> bcast filter, TX queue -/  (retry buffer)  ^          |  (policy, sleep, SKIP)
 i_tick    --> schedule table ---/                        | ACK, NACK, FCT    | NACK fast path
 AXI4-S x8 <-- VC RX buffers <-- deframer <-- ML RX (deskew) <-- lane RX x5 <-- PHY
 bcast out <-- bcast RX queue <-- filter <-/    |--> retry RX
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
  saturates.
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
make -k -j8 JOBS=2 lint elab test coverage formal && make JOBS=8 mutants
```

A test named in `dv/known_failures.txt` runs and is reported as a known
failure without failing the target, and fails it once it passes, so the list
is kept current.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the shipped build, with the waivers and their reasons in `rtl/gsl_lint.vlt` |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test` | Every unit test, the back-to-back tests and the link partner tests, each on a fixed seed from random initial state with assertions on |
| `coverage` | Merges the coverage of every test and fails below 90% of the RTL's lines or branches, on a cover point of `dv/cover` that its test does not hit, or on data it cannot read (see `doc/verification.rst`) |
| `formal` | Runs the SymbiYosys proofs of `formal/` (see `doc/formal.rst`) |
| `mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its test |
| `model` | Runs the Murphi models with rumur (outside CI) |
| `synth` | Synthesizes the full design with the OpenROAD flow named by `FLOW_HOME` and reports timing at both corners (outside CI) |

## Measured results

Each figure below was printed by the test named beside it, on the design as
committed, from random initial state with assertions on.

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Goodput, eight saturated VCs, 64-word frames, four lanes, both directions at once, 1 KB packets | at least 92% of 18.4 Gbit/s | 94.23% | `make test`, top `goodput` |
| The same with 256-byte packets | reported | 93.15% | `make test`, top `goodput` |
| ACK words per frame under saturation | reported | 0.250 | `make test`, top `goodput` |
| Each VC's share of data words over 100,000 words, eight saturated VCs at one priority, three reservation sets | within 2% of its reservation | worst error 0.78% (the two 2% VCs got 1,984 and 2,016 words) | `make test`, top `vc_share` |
| NACK's last symbol at the PHY to the first symbol of the resent SDF, 0 and 32 cycles of skew | at most 24 cycles | 17 cycles worst (one lane), 11 on four lanes | `make test`, top `nack_latency` |
| Lane-cycles in standby at 25% offered load each way, all five lanes, after the policy settles | at least half | 60.0% on each side back to back, 60.0% each way against the partner | `make test`, top `standby_quarter` and partner `partner_standby_quarter` |
| Controller's part of a wake, at the PHY ports, 32 cycles of skew with the intent lane late | at most 64 cycles | at most 64 cycles over 19 wakes back to back, 49 to 63 cycles against the partner | `make test`, top `wake_latency` and partner `partner_wake` (its later wakes are a known failure) |
| Goodput with SKIP words dropped or repeated at +200 and -200 ppm per lane, 32 cycles of skew | at least 92%, no retry | 94.21% to 94.27% with no NACK or RETRY back to back, 92.59% and 95.57% with no NACK or RETRY against the partner | `make test`, top `clock_offset` and partner `partner_clock_offset` |
| Goodput on three lanes after a data lane and the spare are lost | reported against three quarters of the link | 70.60% and 70.49% of 18.4 Gbit/s, 94.14% and 93.98% of three quarters | `make test`, top `degraded_three` |
| One VC alone, four lanes, 1 KB packets, channel latency 5 cycles (the least the PHY model gives) | fills the link | 93.81% at 0 and at 32 cycles of skew | `make test`, top `single_vc` |
| One VC alone at the specification's stated limit, channel latency 17 cycles, 32 cycles of skew | fills the link (92%) | 91.55% | `make test`, top `single_vc` (known failure) |
| Worst setup slack, ASAP7 slow corner, 575 MHz, synthesized netlist before placement, ideal clock | at least 0 | +11 ps (+705 ps at the fast corner) | `make synth` |
| Worst hold slack, same netlist before placement and hold repair | at least 0 | −17 ps slow, −49 ps fast, on lane receive and register-file macro write-data pins | `make synth` |
| Synthesized size | reported | 231,818 cells, including 40 register-file macros (the broadcast filter table in flops is 41,508 of them) | `make synth` |

## Known issues

| Issue | Reason |
|---|---|
| One VC alone gets 91.55% of the link at a one-way channel latency of 17 cycles and 32 cycles of skew, not the full link the specification states. | The design's credit loop is about 6 cycles longer than the specification's count. The registered fill port, added to meet timing, costs one of them. The top test `single_vc` is listed in `dv/known_failures.txt`. |
| In the partner test `partner_wake`, a write of 0x103 to LANE_COUNT reads back 0x102, so the block is never asked for a third lane and only its first wake is measured against the partner. | Not found yet. The register unit test stores the same write correctly with the same access pattern. The test is listed in `dv/known_failures.txt`. |
| `make model` fails. The message model of the fixed INIT handshake finds no error in 29.2 million states at its cut-down setting, but that run takes 373 s, past the five-minute limit, and seven cover statements that need resets or a start from block reset are not hit, so liveness is not checked. | The model needs a further cut that still reaches those covers. The directed unit and partner tests cover those cases (see the protocol model document). |
| The back-to-back suite runs the broadcast filter with a 16-cycle time unit and a 12-bit stamp, so the age wrap fits in a short test. The link partner suite runs the default 256-cycle unit and 18-bit stamp, with which a wrap takes about 67 million cycles, so no partner test crosses one. | The broadcast unit test runs idle channels across one, two and three wraps with a 4-cycle unit and a 10-bit stamp, and runs a second instance at the default setting. |
| No test measures how long a broadcast waits behind VC frames under saturated traffic on one lane. | The MAC unit test checks that a broadcast is granted ahead of every waiting VC, not the wait at the link. |
| A SKIP row that falls due during a wake lead, and a damaged SKIP on the only mapped lane or on a waking lane, are not tested. | No test places them yet (design review rows 18 and 19). |
| No testbench runs the two ends from separate clocks. | The clock offset tests model an elastic buffer that drops or repeats SKIP words on one clock. |
| The broadcast filter table is held in flops without ECC. An upset in it can change decisions on its channel until the next accepted broadcast rewrites the entry. | Two lookups and two updates per cycle do not fit a 1R1W RAM. The architecture lists it as a RAM. |
| The retry transmitter's formal check is bounded at depth 16, which reaches three outstanding frames, not a full window. | Deeper runs passed the time limit. |
| The CRC-16 misses a lost data word about once in 65,536 cases, because the end word carries no length. | Inherent in the frame format. The framer unit test counts such misses. |
| The RTL and the testbenches are not in Verible's output format. | Formatting would rewrite most lines and move every mutant line. |
| Unit tests were written by the designers of their units. The top-level and partner testbenches were written from the specification alone. | Only the top-level environments are independent. |
| Coverage is not measured, `make pnr` is not set up, and no gate-level simulation has been run. Hold slack is only known before placement. | Not done yet. |
