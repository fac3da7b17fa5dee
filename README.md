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
- A start guard that keeps a lane entering ACTIVE in use until the partner's
  report names it or the join guard runs out, so a reset of either end
  restarts the link once.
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
  uncorrectable errors. A broadcast that finds its entry uncorrectable is
  rejected and the entry is rewritten with no port, so a stuck entry never
  lets a babbling source past the rate limit.
- 256-word TX and RX buffers per VC with SECDED and a 32-bit AXI4-Stream port
  each way. A word with an uncorrectable error ends its packet with EEP, none
  of its bytes is delivered, and each word's packet end is kept in three
  copies beside its code word, so the cut ends where the packet does.
- APB4 registers with per-lane, per-VC and link statistics, an ECC error
  capture register that names the RAM and word of an error, a count of the
  broadcasts a restart drops, and a C header in `sw/gsl_regs.h` that a unit
  test compares with the register package.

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
| `test` | Every unit test, the back-to-back tests, the link partner tests and a few back-to-back tests built with the smallest broadcast time unit and stamp (`narrow`), each on a fixed seed from random initial state with assertions on |
| `coverage` | Merges the coverage of every test and fails below 90% of the RTL's lines or branches, on a cover point of `dv/cover` that its test does not hit, or on data it cannot read (see `doc/verification.rst`) |
| `formal` | Runs the SymbiYosys proofs of `formal/` (see `doc/formal.rst`) |
| `mutants` | Applies each mutant of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its test |
| `model` | Runs the Murphi models with rumur (outside CI) |
| `synth` | Synthesizes the full design with the OpenROAD flow named by `FLOW_HOME`, prints the cells of each unit, reports timing at both corners and writes port budgets for the unit layouts (outside CI) |
| `pnr` | Lays out one unit, `make pnr UNIT=gsl_framer`, with the port budgets of `make synth`, and fails on a missing report, an unrouted net, a router DRC violation or a negative slack at either corner (outside CI) |
| `gate` | Starts the synthesized netlist from unknown state in Icarus and checks every control output through reset, then runs link partner tests on the netlist flattened into the cells' logic functions in Verilator, with the project's own models of the register-file macros (outside CI) |

## Measured results

Each figure below was printed by the test named beside it, on the design as
committed, from random initial state with assertions on.

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Goodput, eight saturated VCs, 64-word frames, four lanes, both directions at once, 1 KB packets | at least 92% of 18.4 Gbit/s | 94.23%, and 94.26% against the partner at full load after a step up from 75% | `make test`, top `goodput` and partner `partner_load_steps` |
| The same with 256-byte packets | reported | 93.15% | `make test`, top `goodput` |
| ACK words per frame under saturation | reported | 0.249 to 0.250 | `make test`, top `goodput` |
| Each VC's share of data words over 100,000 words, eight saturated VCs at one priority, three reservation sets | within 2% of its reservation | worst error 0.78% | `make test`, top `vc_share` |
| NACK's last symbol at the PHY to the first symbol of the resent SDF, one to four lanes, 0 and 32 cycles of skew | at most 24 cycles | 17 cycles worst (one lane), 11 on four lanes, 18 cycles worst over 160 NACKs that each meet a wake, and 21 cycles worst over 528 NACKs swept across the joins of lanes woken together, with up to four lanes joining before the resent SDF, and 24 cycles worst over 336 NACKs placed around a planned ALIGN row with a join one to three rows after it, reached with the NACK taken in the cycle after the ALIGN row was planned and the join sent between RETRY and the resent SDF | `make test`, top `nack_latency` and partner `partner_wake_after_nack`, `partner_nack_joins`, `partner_nack_joins_skewed`, `partner_nack_align_join` |
| Lane-cycles in standby at 25% offered load each way, all five lanes, after the policy settles | at least half | 60.0% on each side back to back, 60.0% each way against the partner | `make test`, top `standby_quarter` and partner `partner_standby_quarter` |
| Controller's part of a wake, at the PHY ports, 32 cycles of skew with the intent lane late | at most 64 cycles | at most 64 cycles over 18 wakes back to back, 62 cycles for each of three wakes against the partner, 60 to 63 cycles over 18 wakes with SKIP rows falling due at each step of the wake, 60 to 63 cycles over 160 wakes that each follow a NACK by 0 to 120 cycles. On raises of the lane count by up to four lanes, every lane's request falls in the same cycle, and each lane carries data at most 63 cycles after its own PHY wake time, counted from that cycle, over 37 wakes, 19 of them in raises with another lane's PHY that never wakes. Lanes that join one row early with another take 56 to 59 cycles | `make test`, top `wake_latency`, `skip_in_wake` and partner `partner_wake`, `partner_wake_after_nack`, `partner_wake_raise`, `partner_wake_raise_stuck`, `partner_nack_joins` |
| Goodput with SKIP words dropped or repeated at +200 and -200 ppm per lane on one clock, 32 cycles of skew | at least 92%, no retry | 94.21% to 94.27% with no NACK or RETRY, back to back and against the partner | `make test`, top `clock_offset` and partner `partner_clock_offset` |
| Goodput with each end on its own clock and an elastic buffer per lane between them, four lanes, saturated both ways | at least 92%, no loss, no retry | 94.23% to 94.27% at +100 and -100 ppm, 94.20% to 94.29% at +200 and -200 ppm, no NACK, RETRY or loss | `make test`, top `clock_domains_fast_slow`, `clock_domains_slow_fast`, `clock_domains_wide_fast_slow`, `clock_domains_wide_slow_fast` |
| A local broadcast's wait from its port to its SBF at the PHY, behind saturated VC frames | the bound the specification's steps give (395 cycles on one lane, 128 on four) | worst 355 and mean 225 cycles on one lane, worst 94 and mean 60 on four | `make test`, top `bcast_wait` |
| Goodput on three lanes after a data lane and the spare are lost | reported against three quarters of the link | 70.60% and 70.49% of 18.4 Gbit/s, 94.14% and 93.98% of three quarters | `make test`, top `degraded_three` |
| One VC alone, four lanes, 1 KB packets, channel latency 5 cycles (the least the PHY model gives) | fills the link | 93.81% at 0 and at 32 cycles of skew | `make test`, top `single_vc` |
| One VC alone at the specification's stated limit, channel latency 17 cycles, 32 cycles of skew | fills the link (92%) | 91.61% | `make test`, top `single_vc` (known failure) |
| Line and branch coverage of the RTL, merged over every unit, back-to-back and partner test | at least 90% each | 99.6% of lines (3,368 of 3,380), 98.9% of branches (1,423 of 1,439), 71 of 71 cover points hit | `make coverage` |
| Mutant rows, each judged by its test's own verdict after every named test survived on the unmutated RTL | every survivor killed or proved equivalent by a tool, at most two waived | 121 rows: 114 killed, 4 proved equivalent by eqy (M22, M26, M29, M47) and 3 by miter proofs from reset (M63, M74, M82), none waived. The whole table ran on the final RTL in `.ci/run` | `make mutants` |
| Time of the CI test command on 8 cores | at most 30 minutes | 17 min 39 s for `.ci/run` on a clean clone of `977e1ce` with an empty HOME | `.ci/run` |
| Worst setup slack, ASAP7 slow corner, 575 MHz, synthesized netlist before placement, ideal clock | at least 0 | −84 ps (+616 ps at the fast corner), on paths from `i_rst_n`, whose net has no buffers before placement. The paths from every other start point keep +231 ps (+782 ps fast) | `make synth` |
| Worst hold slack, same netlist before placement and hold repair | at least 0 | −14 ps slow, −49 ps fast, on lane receive and register-file macro write-data pins | `make synth` |
| Synthesized size | reported | 213,896 cells and 42 register-file macros | `make synth` |
| Control outputs through reset, netlist started from unknown state in Icarus | every one known | all known in the last reset cycle, the first cycle after it and 64 idle cycles | `make gate`, `gate_reset` |
| Link partner tests on the synthesized netlist | pass | 5 of 5 pass (`partner_four_lanes`, `partner_one_lane`, `partner_lost_nack`, `partner_reset`, `partner_bcast`) | `make gate` |

The synthesis figures come from `make synth` of commit `f96d974`, whose RTL
is the RTL as committed, and `make gate` ran on that netlist. `make synth` of
`2828c6b`, with the same RTL, printed the same figures and wrote the budgets
of the layouts that name it. The cells of each unit follow, with each VC
buffer kept as a module of its own:

| Unit | Cells |
|---|---|
| Lane units (5) | 5,650 |
| Multi-lane | 24,845 |
| Framer | 858 |
| Deframer | 1,331 |
| Retry transmitter | 10,687 and 8 macros |
| Retry receiver | 757 |
| Link control | 496 |
| MAC | 22,533 |
| VC buffers (both banks) | 89,749 and 32 macros |
| Broadcast unit without its filter | 12,909 |
| Broadcast filter | 5,210 and 2 macros |
| Registers and statistics | 38,053 |
| Sent-frame counting (`gsl_tx_count`) | 772 |
| Top level | 4 |
| Block | 213,896 and 42 macros |

`make synth` also lists every path that enters a unit from one neighbour and
leaves it towards another without a flop. At `f96d974` there are 92 such port
pairs, 50 of them between two other units (35 through the framer, 6 through
the retry transmitter, 5 through the retry receiver and 4 through the VC
receive bank). The SDC gives each its reason. The pair added since `ba895f4`
runs from the framer's INIT request to its FCT sent flag. The framer's RTL
did not change, and the SDC's framer entry already covers every input to
every output. A path that ends at a flop of the top level counts as
registered there.

Each unit below was laid out alone with `make pnr UNIT=<module>`, with the
port budgets that `make synth` derived from the whole block at the commit
named. The RTL of each unit at the commit named is the RTL as committed, and the
constraints are those committed, with block outputs that must hold 20 ps
after the edge, a 4 fF output load and a BUFx2 input driver. The VC buffers
were laid out one VC at a time, and the lane as lane 0. These units passed,
with every net routed, no router DRC violation and no negative slack at
either corner, the block outputs included:

| Unit | RTL and budgets | Cells | Setup slack, slow / fast | Hold slack, slow / fast | Block output hold slack, slow / fast | Router DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|
| `gsl_vc_rx`, one VC and 2 macros | `2c099e2`, budgets of `2c099e2` | 3,097 | +157 / +264 ps | +58 / +8.5 ps | +95 / +9.2 ps | 0 | 0 |
| `gsl_vc_tx`, one VC and 2 macros | `2c099e2`, budgets of `2c099e2` | 8,935 | +98 / +263 ps | +28 / +6.1 ps | +118 / +20 ps | 0 | 0 |
| `gsl_bc` with its filter and 2 macros | `d5c4e1d`, budgets of `8ac2851` | 21,559 | +178 / +411 ps | +48 / +4.2 ps | +91 / +9.4 ps | 0 | 0 |
| `gsl_lane` | `2828c6b`, budgets of `2828c6b` | 1,611 | +225 / +329 ps | +22 / +6.8 ps | +115 / +17 ps | 0 | 0 |
| `gsl_framer` | `2828c6b`, budgets of `2828c6b` | 1,162 | +47 / +139 ps | +47 / +7.0 ps | none | 0 | 0 |
| `gsl_deframer` | `2828c6b`, budgets of `2828c6b` | 1,757 | +93 / +203 ps | +51 / +6.7 ps | none | 0 | 0 |
| `gsl_retry_tx` with 8 macros | `2828c6b`, budgets of `2828c6b` | 12,168 | +15 / +216 ps | +43 / +7.4 ps | none | 0 | 0 |
| `gsl_retry_rx` | `2828c6b`, budgets of `2828c6b` | 835 | +47 / +168 ps | +52 / +9.6 ps | none | 0 | 0 |
| `gsl_link_ctrl` | `2828c6b`, budgets of `2828c6b` | 660 | +199 / +301 ps | +52 / +9.0 ps | none | 0 | 0 |
| `gsl_mac` | `2828c6b`, budgets of `2828c6b` | 23,775 | +50 / +279 ps | +49 / +7.0 ps | none | 0 | 0 |
| `gsl_ml_tx` | `2828c6b`, budgets of `2828c6b` | 6,773 | +29 / +454 ps | +54 / +6.3 ps | none | 0 | 0 |
| `gsl_ml_rx` | `3c91e3c`, budgets of `3c91e3c` | 22,306 | +49 / +514 ps | +55 / +4.6 ps | none | 0 | 0 |
| `gsl_regs` with `gsl_stats` | `1fa526b`, budgets of `8ac2851` | 45,236 | +20 / +315 ps | +37 / +3.8 ps | +98 / +9.0 ps | 0 | 0 |

Cells are counted after layout. The detailed routes of the MAC and the
broadcast unit were each killed once by the kernel's out-of-memory killer
while other layouts ran, and restarted from their global route. The registers'
detailed route alone took 12.6 GB of memory and the whole layout 1 h 46 min on
two threads. The multi-lane receiver took 33 min and 7.0 GB and the one-VC
transmit buffer 51 min beside other builds. On three threads the MAC took 39
min and 7.7 GB, the retry transmitter 21 min and 5.3 GB, the multi-lane
transmitter 9 min and 3.8 GB, and the lane, framer, deframer, retry receiver
and link control 3 to 5 min and at most 1.7 GB each. The budgets of `8ac2851`
come from a synthesis before the MAC schedule and retry transmitter timing
changes, which kept every port. The budgets of `3c91e3c` come from a synthesis
before the simultaneous wake and the sent-frame counting, which kept the
multi-lane receiver's ports. The budgets of `2c099e2` come from the synthesis
of the RTL before the counting moved into `gsl_tx_count`, and those of
`2828c6b` from the synthesis after it, which gives each port a somewhat
different budget. The RTL of every unit listed is unchanged at `2828c6b`. The
retry transmitter's worst setup path ends at `o_nack_taken` with 15 ps. The
multi-lane transmitter's worst path runs from the `join_guard` setting through
the count of usable lanes and the pick of lanes to wake into the lead
counters, and keeps 29 ps.

The MAC passed once its schedule formed both following slot masks ahead of
the tick, which arrives late from its pin, so the tick only selects between
them. This costs about 3,600 cells in synthesis. The retry transmitter passed
once each NACK source was compared with the newest frame sent beside its
window check, so the pick of the lowest source only selects finished terms on
the way to the flush. Neither change moves a cycle at the ports, and the NACK
response stays at 17 cycles worst.

Units with register-file macros repair hold at the macro inputs with more
margin than elsewhere. The macros sit on a short clock branch of their own,
and the flops that drive them sit at the end of the deeper register tree. The
global route estimate of clock wire delay is higher than the extracted
parasitics, and more so on the deeper tree. After detailed route the clock
reached the driving flops about 16 ps (`gsl_vc_tx`) and 27 ps (`gsl_bc`)
earlier than estimated, but the macro clock pins only 9 and 12 ps earlier.
The macro inputs therefore lost up to 18 and 32 ps of fast-corner hold slack,
while paths between flops lost about 5 ps. A larger `HOLD_SLACK_MARGIN`
applies to every flop, and at 30 ps it stopped clock tree synthesis of
`gsl_bc` at the resizer's buffer limit, which the flow does not let you
raise.

While global route repairs timing, `syn/macro_hold_add.tcl` raises the hold
uncertainty at every macro clock pin (`wclk`, `rclk`) by
`GSL_MACRO_HOLD_MARGIN` (25 ps) and sets the setup uncertainty there to the
clock's own 50 ps, so repair leaves at least 35 ps at the macro inputs.
`syn/macro_hold_remove.tcl` removes the pin uncertainty before the stage
writes `5_1_grt.sdc`, so detailed route and sign-off use the constraints as
committed. Note that the global route report in the flow's log is printed
before the removal and shows the macro inputs 25 ps worse. `pnr_report.tcl`
compares the clock uncertainty of `6_final.sdc` with that of `1_synth.sdc`,
the flow's copy of `constraints.sdc`, and `make pnr` fails unless they are
the same. In a unit without macros the hooks change nothing, which was
checked on the database of an earlier multi-lane receiver layout. Clock tree
synthesis and the stages before it are unchanged in every unit. The VC
receive buffer, which has macros, was laid out again with them at `2c099e2`.
If a layout
loses more than 35 ps at a macro input, raise `GSL_MACRO_HOLD_MARGIN`.

## Known issues

| Issue | Reason |
|---|---|
| One VC alone gets 91.61% of the link at a one-way channel latency of 17 cycles and 32 cycles of skew, not the full link the specification states. | The design's credit loop is about 6 cycles longer than the specification's count, and the registered fill port, added to meet timing, costs one of them. Only the words in the receive RAM count against the credits, with the stream stage's six further words outside the promise. The top test `single_vc` is listed in `dv/known_failures.txt`. |
| The VC banks' own logic outside their VC buffers (about 3,000 cells) and the sent-frame counting unit `gsl_tx_count` (772 cells in `make synth`) are in no layout, and no layout of the whole block has been run. Every other unit was laid out alone with port budgets from `make synth`. | The budgets split a path's slack between its two end units only, so a unit that a path merely crosses gets its delay before placement and no margin for buffers and wire. The smallest margins left are the retry transmitter's 15 ps and the registers' 20 ps of setup slack at the slow corner, and 3.8 to 4.6 ps of hold slack at the fast corner in the registers, the broadcast unit and the multi-lane receiver, which leaves little room in a later run. |
| `make pnr UNIT=gsl_vc_rx` with the budgets of `2828c6b` stops in clock tree synthesis at the resizer's buffer limit (RSZ-0060). Its 587 hold buffers had brought the worst hold slack from −40 ps, at the register-file macro's write data, to +5.3 ps, short of the 10 ps margin. | The table's row for `gsl_vc_rx` is the layout of the same RTL with the budgets of `2c099e2`, which passed. The flow does not let you raise the buffer limit, and a smaller hold margin for this unit alone has not been tried. `gsl_vc_tx`, `gsl_bc`, `gsl_ml_rx` and `gsl_regs` were not laid out again with the budgets of `2828c6b`. |
| 50 combinational paths cross a unit between two other units without a flop (35 through the framer's requests and sent flags, 6 through the retry transmitter's NACK acceptance and grant window, 5 through the retry receiver's frame accept and 4 through the VC receive bank's frame violation and FCT request). | `make synth` lists them and the SDC gives each its reason. Registering them changes the framer's and the retry units' handshakes, which has not been designed or reviewed. Design review row 43. |
| eqy, as the mutant scripts run it, passed a fault in a reset value that shows at the ports, so its proof of M63 proved nothing. | M63 is now proved by a miter proof from reset, and no eqy script is used for a reset value. The four eqy proofs left (M22, M26, M29, M47) are of loop bounds and compares. eqy failed, as it must, on a non-equivalent fault beside the rows of M26, M29 and M47, and on the one beside M22 it was undecided after 15 minutes. These checks ran by hand and are not in CI, and the cause inside eqy was not found. |
| In `make gate` the flat netlist takes each cell's logic from its liberty function rather than the library's Verilog model, and runs in two-state logic, so only the Icarus reset check looks for unknown values. | A Verilator build of the bench on the library's cell models did not finish in 72 minutes. The RTL's own assertions are not part of a netlist. |
| Setup slack is negative before placement (−84 ps) on paths from `i_rst_n`, and hold slack (−14 ps and −49 ps) at the lane receive flops and the register-file macros' write data. | The reset net has no buffers before placement, and the paths from every other start point keep +231 ps. Hold is repaired in layout, and every unit that passed layout meets setup and hold at both corners. The lane passed with its receive flops, and the one-VC receive buffer with its macros. |
| Four cover statements of the INIT handshake message model are not hit at any setting of `make model`, so each setting leaves them out. | They need the partner to leave UP without a reset while this end waits in INIT, which no disturbance of the model causes. The protocol model document names the directed tests for those cases. |
| The formal proofs of the retry transmitter and the broadcast filter run at reduced sizes, and the equivalence of the default-size retry transmitter with its form before it took parameters is not proven. | Yosys cell counts of the flattened retry transmitter are identical before and after, and every retry test runs the default size with the same properties as assertions. |
| The back-to-back suite runs the broadcast filter with a 16-cycle time unit and a 12-bit stamp, so the age wrap fits in a short test. The link partner suite runs the default 256-cycle unit and 18-bit stamp, so no partner test crosses a wrap. | The broadcast unit test runs idle channels across one, two and three wraps with an 8-cycle unit and a 10-bit stamp, and runs a second instance at the default setting. The narrow suite runs three back-to-back tests with an 8-cycle unit and a 10-bit stamp. |
| One restart per reset rests on the start guard at both ends. The link partner model keeps no start guard, and its reset tests keep a fixed map, so only the block's side of the rule is tested against it. Above a one-way channel latency of about 190 cycles at 32 cycles of skew the default join guard ends before the partner's first healthy report can return, and a reset can again restart the link twice. | The specification makes the guard a rule that a link partner must follow. `restart_per_reset` checks both ends back to back, and `partner_bcast_flood_reset` restarted once after each reset on all 30 seeds of the start guard's change before the other changes were merged, and `partner_bcast_flood_reset_strict` passes on its two seeds after the merge. No reset test runs above 190 cycles of channel latency. |
| In 12 of 30 seeds the link stays in INIT for about 1,024 extra cycles after the block's reset, until the partner's INIT time-out. | The link partner model drops the block's request when it arrives in the cycle the partner's lanes come up, before its state machine leaves DOWN. The specification allows this, but a real partner probably would not behave so. Changing the order would affect every partner test. |
| The link partner bench runs both ends on one clock, and the separate-clock tests run 24 cycles of PHY skew, the specification's limit with elastic buffers. | The back-to-back bench runs the ends on separate clocks. |
| A double-bit error that meets a VC transmit word whose packet end copies were upset twice ends the cut at the wrong word. | Each read of such a word now counts as a corrected error and is shown in ECC_CAPTURE, so software sees the upset, but the cut follows the vote. Design review row 27. |
| After a RETRY has gone out, the framer lets a waiting frame item go ahead of a second owed RETRY, so the order of RETRY and resent frame rests on the retry transmitter holding its item back while a RETRY is owed. No liveness property covers an owed RETRY whose head item is not a frame start. | Every resend reloads the item queue with a frame start at its head, and the retry transmitter's assertion that a RETRY comes before a resend fired in no test after the fix. |
| In an orderly sleep with skewed lanes, a sleeping lane whose own ALIGN word of the row that unmaps it fails its CRC-4 counts a health loss and raises `irq_lane_unhealthy`. | The specification names the last good ALIGN word on the lane as the one that decides, and the lane has also counted a word error. Design review row 46. |
| With a count of 1 to 3, a lane whose transmit PHY never acknowledges its wake still counts as a lane for 64 rows, so the lane that replaces it starts its wake about 256 cycles late. With a count of 4 every sleeping lane wakes at once and no lane waits. A lane put to sleep less than 12 rows before a raise is woken when its hold ends, up to 11 rows after the others. | The specification gives no bound on the PHY's wake time from which a shorter time-out could be set, and the top test `wake_latency` runs PHY wakes of up to 226 cycles. The sleep hold keeps a wake intent from passing the lane's STANDBY word. Design review rows 53 and 59. |
| The NACK response on one lane meets the specification's limit of 24 cycles with no margin. A NACK taken in the cycle after an ALIGN row was planned, with a join sent between RETRY and the resent SDF, gives exactly 24 cycles, and so does a SKIP row planned in that cycle with the ALIGN row behind it. With `wake_lead` below 5 rows, a SKIP row and a join could fall in one NACK window and give 28 cycles. | `partner_nack_align_join` measures the first case at 24 cycles at the pins on seeds 63 and 64. A join planned before the framer takes RETRY costs no time, because the joined lane carries the second word of each following row. No test places the SKIP case or a short `wake_lead`, and the 28 cycles were worked from the RTL, not simulated. At the default `wake_lead` of 13 rows no SKIP row is planned while a waking lane's PHY is awake, and its lead cannot end inside the window. Design review rows 53, 55, 56 and 67. |
| After a `LANE_ENABLE` write clears a mapped lane, the ALIGN row with the new map goes two rows later, and the words handed to the lane in those two rows are lost and resent. | The new map passes two registers before the row plan, and the specification gives no delay from the write to the map change. Found while tracing `partner_counters_same_frame_row`, not measured further. |
| A VC transmit buffer releases a frame's words when the framer picks its first SDF, not when the SDF reaches the PHY. If the link then restarts before the SDF goes out, the frame's packets are lost. | The restart drops every frame not yet acknowledged in any case, which the specification allows. Moving the release would reorder it against grants and tick cancels in a unit that has passed layout. |
| After an orderly sleep at 32 cycles of skew, the receive direction stays up with 4 cycles to spare before the deskew drops the slept lane for silence. A lane woken by an intent that never aligns keeps its last own map for the no-healthy-lane rule until it is healthy, and two lanes slept in quick succession can hide a real loss for up to the skew plus 3 cycles. | Worked from the RTL, not measured. Design review row 51. |
| The VERSION register reads 1.0, but the block is not yet released as 1.0. | The VC banks' own logic and `gsl_tx_count` are in no layout, the whole block has not been laid out, and the paths through a unit between two others still need flops. Every other unit has passed layout alone. |
| The CRC-16 misses a lost data word about once in 65,536 cases, because the end word carries no length. | Inherent in the frame format. The framer unit test counts such misses. |
| The tests of the lane's error count damage words only on an ACTIVE lane, and no test measures the leak period. A leak of one per 32 words would pass where one per 16 is set. | `partner_lane_error_kinds` fills the spare's bucket with each error kind, and with two kinds on one word, and the lane unit test does the same on one lane. Neither shows that errors before alignment are not counted, and no top-level test fills a mapped data lane's bucket. |
| Unit tests were written by the designers of their units. The top-level and partner testbenches were written from the specification alone. | Only the top-level environments are independent. |
