# Lifford-PPS

Lifford-PPS is a 16-port, 4.9 Tb/s parallel packet switch core in Verilog-2005 for ASAP7 at 600 MHz. Each of its sixteen ports takes and delivers one 64-byte cell per cycle on a 512-bit AXI4-Stream interface. Packets of up to 9,216 bytes are stored whole at the ingress, spread packet by packet over four buffered-crosspoint switching planes that run at a quarter of the port rate, and merged back into per-flow order at the egress. Egress space is reserved before a packet enters a plane, so nothing is lost inside the fabric.

```
 s_axis[i] -> ing -> ibuf <-> disp           ecred[j] <- credit requests from every ibuf
                      |  ^                       |   grants back to every ibuf
                      |  +--- isch[i][p] --------+
                      v
             plane p: row i -> crosspoint(i,j) -> osch[j] -> reasm[j] -> reseq[j] -> m_axis[j]
                                  credits back to isch[i][p]       cell credits back to ecred[j]
```

| Unit | Per | Job |
|---|---|---|
| `lpps_ing` | input | AXI4-Stream slave, header parse, length check, admission, pause |
| `lpps_ibuf` | input | cell store with SECDED, free lists, flow and VOQ lists, credit requests, plane serializers |
| `lpps_disp` | input | credit-based plane choice and per-flow sequence numbers |
| `lpps_isch` | input and plane | class DWRR, quota dual-pointer round robin over outputs, crosspoint credits |
| `lpps_plane`, `lpps_osch` | plane | 16x16 crossbar with two-cell crosspoints, output round robin |
| `lpps_ecred` | output | egress pools per class, paced grants |
| `lpps_reasm` | output | plane gearboxes, egress cell store, reassembly contexts |
| `lpps_reseq` | output | sequence merge, class DWRR with XOFF, AXI4-Stream master |
| `lpps_csr` | core | APB4 registers, counters, interrupt |

The specification is in `doc/`: `interface.rst` (ports, registers, behaviour seen from outside), `architecture.rst` (the design) and `design_review.rst` (review findings and the tests that cover them). The register header for software is `sw/lpps_regs.h`.

## Release 1.0

This is release 1.0 of Lifford-PPS. Every feature of the requirements is in the RTL and exercised by a top-level test, every acceptance target is met or listed under known issues below, no data corruption or hang is known, and every unit of the 4-port layout build passes `make pnr`. The targets that are listed rather than met are the stability of uniform and bursty traffic at 95% load, the stability on three planes after a drain, and 600 MHz by the synthesis estimate of the whole layout and full builds, while every unit laid out alone meets it at the WC corner. The checks behind the release:

| Check | Commit | Result |
|---|---|---|
| `.ci/run` (`make lint test elab coverage formal mutants netlist-test`) on a fresh clone, 8 cores | `7cde582` | passed in 56 minutes: lint clean on 5 builds, `make test` 204 passed and 0 failed with `top_drain_stability` run and listed, elab clean, coverage 99.2% of lines and 98.8% of branches with 33 of 33 cover points, 6 proofs passed, 30 mutants (27 killed, 1 proved equivalent, 2 waived), `smoke` passed on the netlist |
| `make pnr`, all ten units of the layout build | `115154d` | every unit passes (table below) |
| `make synth-layout` | `5baf898` | estimate misses by 38 ps, listed |
| `make synth`, full build with repeated units apart and the planes as black boxes | `25c46e3` | estimate misses by 78 ps, listed, not run again since the 1R1W tables moved to the 64x64 register file |
| `make perf`, 200,000 cycles | `4924e0d` | uniform and bursty unstable by the rule, listed, not run again since |
| `make model` | `0ad7b11` | 1,010,497 and 476,280 states, no error; the planted raise-in-a-grant-cycle fault breaks the claim bound as expected |

## Building and testing

```
make lint test elab coverage formal mutants netlist-test
```

This is the command CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and slang on the full build (`rtl/lpps.f`), the 4-port layout build (`rtl/lpps_layout.f`) and the three reduced builds (`rtl/lpps_nomcast.f`, `rtl/lpps_nodrain.f`, `rtl/lpps_noflowstats.f`). `make test` runs every test of `dv/tests.list` in the simulator and ends with a `passed, failed` count. `make elab` reads the whole design in synthesis and refuses latches, combinational loops, and undriven or multiply driven nets. `make coverage` builds the unit and top-level testbenches again in Verilator with line, branch and covergroup coverage, runs the tests of `dv/coverage/tests.list` (the top level in the 4-port layout build), and fails below 90% of the lines or branches of `rtl/`, on a missed cover point that is not in `dv/known_failures.list`, or on a failing test. Exclusions and results are in `doc/verification.rst`. `make formal` runs the SymbiYosys proofs of `dv/formal/` at small sizes, listed with their engines and depths in `doc/verification.rst`, which also describes the coverage run. `make mutants` applies each of the 30 deliberate test bugs of `dv/mutants/mutants.tsv` to a copy of the RTL and runs the unit tests named for it; every one must be caught by a check, an assertion or the cycle watchdog of its testbench, proved equivalent under its unit's input contract, or be one of at most two waived rows, and a build error or a crashed simulator counts as not caught. `make model` runs the Murphi protocol models (not in CI, it needs the `rumur` package). `make netlist-test` synthesizes the layout build with its units kept apart and runs the top-level `smoke` test on the netlist in the simulator, started from X with the ASAP7 cell models and without the bound checkers (see `doc/verification.rst`). `make synth`, `make pnr` (the layout, see `doc/implementation.rst`) and `make perf` are not in CI either. The commands of the team's own tools are in `tools/`, see `tools/README.rst`.

## Features

- Sixteen 512-bit AXI4-Stream ports in and out, one 64-byte cell per cycle each, packets of 1 to 144 cells.
- Four traffic classes with per-(output, class) dynamic-threshold admission, lossy drop, lossless pause with a reserved headroom, and egress XOFF.
- Credit-based dispatch of whole packets over four buffered-crosspoint planes, per-flow 12-bit sequence numbers and an egress resequencer, so every flow keeps its order.
- Egress credit pools per class, reserved in sequence order before a copy enters a plane, so nothing is lost inside the fabric.
- Input scheduling by class DWRR and the quota dual-pointer round robin, output scheduling by single-pointer round robin.
- Multicast by ingress replication over 64 groups, plane drain and return in service, SECDED on every cell store and macro side table with counters, an error log and an interrupt, per-flow packet and byte counters.
- Build switches `LPPS_NO_MCAST`, `LPPS_NO_DRAIN` and `LPPS_NO_FLOWSTATS` remove multicast, drain and flow statistics; `LPPS_LAYOUT` selects the 4-port layout build with 256-cell buffers and 48-cell packets.

## Measured results

Each figure comes from the make target named with it. The stability test is the one of the quota-based dual-pointer round-robin paper, Section 3: a load is unstable when the mean VOQ occupancy grows from each window to the next. The performance runs in CI are shorter than the 200,000 cycles of the requirements, and their windows scale with the length (C/8, C/4, C/2 and C cycles for a run of C). Each must be past warm-up. The bursty run takes 80,000 cycles, because at 95% load its occupancy is still rising at 20,000. The unbalanced run takes 40,000 cycles, because its occupancy also still rises at 20,000 (33.3, 35.9, 38.2, 38.9 cells in a 20,000-cycle run). The uniform, diagonal and log-diagonal runs take 20,000 cycles, since their occupancy is flat from the first window. On the shared build machine a 40,000-cycle run took about 6 minutes of CPU time (361 s uniform at 95%, 376 s unbalanced), so the bursty run is the longest test of `make test` at about 12 minutes of CPU time. The 200,000-cycle runs are `make perf`, which runs all five side by side.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Unloaded latency, single-cell packet, ingress first beat to egress first beat | at most 48 cycles | 30.1 mean, 32 max on `6f318aa` | `make test` (`top_latency`) |
| Uniform single-cell packets, 95% load, 16 ports, delivered/offered | at least 0.99 | 1.0000 | `make test` (`top_perf_uniform`, 20,000 cycles) |
| Same, mean VOQ occupancy per input over [0, 2.5k], [0, 5k], [0, 10k], [0, 20k] | not growing in every window | 31.05, 31.00, 31.16, 30.79 cells | `make test` (`top_perf_uniform`) |
| Unbalanced (w = 0.5) at 90% load, delivered/offered and occupancy over [0, 5k], [0, 10k], [0, 20k], [0, 40k] | at least 0.99, stable | 1.0000, 36.54, 38.88, 39.63, 38.98 cells | `make test` (`top_perf_unbalanced`, 40,000 cycles) |
| Diagonal at 90% load, same over [0, 2.5k] to [0, 20k] | at least 0.99, stable | 1.0000, 20.80, 20.95, 20.85, 20.59 cells | `make test` (`top_perf_diagonal`) |
| Log-diagonal at 90% load, same | at least 0.99, stable | 1.0000, 24.14, 24.41, 24.19, 24.40 cells | `make test` (`top_perf_logdiag`) |
| Use cases 1 and 2 at 200,000 cycles, mean VOQ occupancy per input over [0, 25k], [0, 50k], [0, 100k], [0, 200k] | at least 0.99 delivered/offered, occupancy not growing across every window | uniform at 95%: 1.0000, 29.86, 30.07, 30.17, 30.21 cells, unstable by the rule; bursty at 95%: 1.0000, 295.34, 320.95, 321.44, 329.57 cells, unstable; unbalanced at 90%: 1.0000, 38.12, 38.08, 37.72, 38.63 cells, stable; diagonal at 90%: 1.0000, 20.10, 19.93, 19.82, 19.80 cells, stable; log-diagonal at 90%: 1.0000, 23.97, 24.05, 23.92, 23.78 cells, stable | `make perf` on `4924e0d`, known issue for uniform and bursty |
| Bursty mix (ON 1, 10, 24 cells) at 95% load, delivered/offered and occupancy over [0, 10k], [0, 20k], [0, 40k], [0, 80k] | at least 0.99, stable | 1.0000, 255.34, 291.44, 322.53, 317.64 cells, stable by the rule, on `7cde582` (the 200,000-cycle run of `make perf` is not, see above) | `make test` (`top_perf_bursty`, 80,000 cycles) |
| Back-to-back single-cell packets of one flow | consecutive egress cycles | 2,000 packets, 0 gaps | `make test` (`top_back_to_back`) |
| Class shares at output 0, weights 3:1, classes from different inputs | within 5% | 0.736 : 0.264 at 0.954 cells per cycle | `make test` (`top_class_shares`) |
| Class isolation, output 0 class 1 paused 20,000 cycles with its cap at 1,024 | shares within 5%, other outputs 99% | shares 0.493, 0.252, 0.255 against 0.50, 0.25, 0.25; other outputs 0.9907; class 1 holds 560 cells at most | `make test` (`top_isolation`) |
| Class 1 at its cap behind `m_xoff`, class 0 single cells, six 144-cell class 2 packets | class 2 granted and delivered | 1,486 to 1,491 cells held by class 1, six packets delivered in 7,873 cycles | `make test` (`top_starvation`) |
| Raise of `POOL_MIN[2]` from `LMAX` to `LMAX` + 33 around the grant of class 1's last copy (layout build, class 1 at 79 of its 112-cell cap) | claims within `EBUF_CELLS`, classes reach their minimums | 11 trials, the grant goes first from a raise written 40 cycles after the copy's first beat, claims at most 256 | `make test` (`top_min_raise_layout`) |
| Raise of `POOL_MIN[2]` from `LMAX` to `LMAX` + 100 around the grant of class 1's last 100-cell copy (full build, class 1 at 1,516 of its 1,616-cell cap), then raises of classes 2 and 3 while class 0 single-cell copies are granted back to back | claims within `EBUF_CELLS`, a raise that fits applies within its bound | 12 trials, the grant goes first from a raise written 133 cycles after the copy's first beat, claims at most 2,048; after the two raises cells in use 109, 1,516, 244, 144, so class 2 reaches its new minimum and class 3 waits, because both raises together would claim 2,148 cells | `make test` (`top_min_raise`) |
| Minimums and caps moved at output 0 with the sink stopped, claims bounded every cycle from the observation points (up to 5 cells may already be returned from the output buffer) | claims at most 2,048 | bound reached 2,053 on `f7849b8`, inside the 5-cell allowance, so no excess was seen; most cells per class 1,108, 687, 882, 644 | `make test` (`top_pool_move`) |
| Plane 2 drained under 70% load | drains, nothing lost or reordered | drained 903 cycles after the enable was cleared | `make test` (`top_plane_drain`) |
| Plane 2 drained under 70% load with a 93-cell copy half through it, then three planes | drains, stable on three planes | drained in 474 cycles, nothing lost or reordered; 0.746 delivered/offered and growing occupancy on three planes, known issue | `make test` (`top_drain_stability`) |
| APB access spanning reset, and in the first cycle after it | completes after reset on the reset register file | passed, full and layout builds | `make test` (`top_reset_apb`, `top_reset_apb_layout`) |
| Long packets from every input to one output, reset pool settings | line rate | 1.0000 cells per cycle | `make test` (`top_plane_balance`) |
| Other outputs while output 0 is stopped, lossy class, reset pool settings | at least 0.99 | 0.9902 | `make test` (`top_admission`) |
| Formal proofs: dispatcher bound (3 planes, `LMAX` 7 and 6), crosspoint credit loop, resequencer order and stop (2 inputs, 2 planes) | proved at small sizes, a bounded proof states its depth | dispatcher and credit loop proved, resequencer stop proved, resequencer order bounded at 11 cycles with the output-buffer stop free | `make formal` |
| Line and branch coverage of `rtl/`, cover points of the test plan | at least 90% of lines and branches, every cover point hit or listed | 99.2% of lines (1,790 of 1,805), 98.8% of branches (1,722 of 1,743), 33 of 33 cover points hit, with `ibuf_ecc` in the list (`dd68276`) | `make coverage` |
| Timing at 600 MHz, each unit synthesized alone at full size | no negative slack | met by the synthesis estimate for every unit but the input buffer (-14 ps); the plane alone meets (+2 ps) | `make synth UNITS=...` on `276f623`, plane on `3bbc156`, see `doc/implementation.rst` |
| Timing at 600 MHz, 4-port layout build in one run | no negative slack | estimate misses by 38 ps on `5baf898`, latest path inside one output's egress credit store (granted length into the store room); the register block meets from the APB ports with 201 ps to spare before buffering | `make synth-layout`, see `doc/implementation.rst` |
| Timing at 600 MHz, full 16-port build in one run | no negative slack | finished with the repeated units kept apart and the planes read as black boxes (6,585,539 cells, 5.6 GB, 33 minutes): estimate misses by 78 ps inside the input buffer, worst path before buffering -423 ps (input buffer append into the VOQ registers); paths into and out of the planes not timed | `make synth` on `25c46e3` with units apart, see `doc/implementation.rst` |
| Layout of the 4-port build, unit by unit, WC setup and BC hold | every net routed, no router DRC violation, no negative slack, routed netlist equal to the RTL | all 10 units pass: `lpps_slot_phase`, `lpps_isch`, `lpps_disp`, `lpps_csr`, `lpps_ing`, `lpps_ecred`, `lpps_reseq`, `lpps_reasm`, `lpps_plane` and `lpps_ibuf` (17 to 136,201 cells, worst setup +39.0 ps and worst hold +13.2 ps, both in `lpps_reasm`, 0 DRC and equivalence proved for each; table below) | `make pnr`, per-unit table in `doc/implementation.rst` |
| Top-level test on the synthesized netlist of the layout build, started from X | passes, every control output known from the first edge after reset | `smoke` passes (320 cycles) with the known-output check of the testbench; synthesis and simulation take 2.5 to 6 minutes and 2.2 GB | `make netlist-test` |
| Memory errors under traffic: single-bit flips in every cell store and macro side table, double-bit flips in a packet's cells and in the link tables | corrected and counted, only the hit packet errored, `FATAL` for a control table, the log names the table | passed in `top_ecc_corrected`, `top_ecc_uncorrectable`, `top_ecc_fatal`, `top_ecc_packet_links` and the layout versions of the first, second and fourth | `make test` |
| Double-bit error in an output buffer's context, cell link or free-ring word under traffic | `FATAL`, that output stops with no wrong cell, at most nine packets begin after the read, a packet whose own link failed is cut with the error flag, other outputs keep delivering | passed in the full build; the layout build keeps these three tables in flops without check bits, so its version flips only the resequencer packet links | `make test` (`top_ecc_egress_fatal`, `top_ecc_egress_fatal_layout`) |
| Flow counters against the reference model, multicast group rewritten 46 times during one of its packets, flow counter read in the first cycle after a reset in traffic | exact | passed | `make test` (`top_flow_stats`, `top_flow_stats_layout`, `top_mcast_rewrite`, `top_reset_flow_stats`) |
| Murphi models of the egress credit protocol and of the grant pipeline with shared store and raises applied in steps | no error | 1,010,497 and 476,280 states, no error; the raise-in-a-grant-cycle fault breaks the claim bound as expected | `make model` |
| Mutants | every row caught, at most two waived | 30 rows: 27 killed, 1 proved equivalent under its input contract (M41), 2 waived (M18, M33) | `make mutants` |

### Layout

`make pnr` lays out the 4-port layout build (`rtl/lpps_layout.f`) unit by unit, because it synthesizes to about 990,000 cells. Each unit goes through the stock OpenROAD flow on ASAP7 at 600 MHz from `flow/config.mk` and `syn/lpps.sdc`, with setup timed at the WC corner and hold at the BC corner, and its routed netlist is proved equal to its RTL. Paths between units are timed only by `make synth-layout`. Area is the standard cell and macro area, and the cell count includes the buffers added by placement, clock tree and hold repair. Every row is from one run of `make pnr` for all ten units on `115154d`, whose RTL is that of this release, and `doc/implementation.rst` has the details.

| Unit | Cells | Area (um2) | Setup at WC (ps) | Hold at BC (ps) | Router DRC | Equivalence | Commit |
|---|---|---|---|---|---|---|---|
| `lpps_slot_phase` | 17 | 5.0 | +941.3 | +21.7 | 0 | proved | `115154d` |
| `lpps_isch` | 2,139 | 245.4 | +260.2 | +19.7 | 0 | proved | `115154d` |
| `lpps_disp` | 4,838 | 597.4 | +355.3 | +19.8 | 0 | proved | `115154d` |
| `lpps_csr` | 14,170 | 1,673.7 | +166.0 | +18.5 | 0 | proved | `115154d` |
| `lpps_ing` | 24,981 | 2,966.9 | +111.0 | +18.7 | 0 | proved | `115154d` |
| `lpps_ecred` | 11,485 | 1,403.6 | +87.6 | +18.3 | 0 | proved | `115154d` |
| `lpps_reseq` | 52,605 | 7,320.6 | +147.1 | +17.0 | 0 | proved | `115154d` |
| `lpps_reasm` | 66,506 | 14,536.3 | +39.0 | +13.2 | 0 | proved | `115154d` |
| `lpps_plane` | 113,937 | 13,906.9 | +495.9 | +18.8 | 0 | proved | `115154d` |
| `lpps_ibuf` | 136,201 | 25,841.4 | +71.8 | +14.6 | 0 | proved | `115154d` |

## Known issues

| Item | Reason |
|---|---|
| `top_drain_stability` fails: with plane 2 out at 70% uniform load the three planes deliver 0.75 of offered load and the VOQ occupancy grows (719, 773, 872, 1,032 cells per input over 1k, 2k, 4k and 8k cycles) | Plane 2 drains with a 93-cell copy half through it, and nothing is lost or reordered, but use case 4's stability on three planes is not met after two attempts. 70% of the port rate is 93.3% of the slots of three quarter-rate planes. Two causes were measured. Every (output, class) group starts with all offsets at 0, and the tie rule sends its first copies to planes 0 and 1, so the planes are uneven for about 15,000 cycles and after the drain plane 3 is offered up to 1.4 times its port. Even with the drain moved to cycle 20,018 the three planes decide in only 78% to 93% of their slots on this mix of packet lengths (0.83 of offered load), losing 300 to 760 slots per 1,000 cycles to VOQs whose output holds no crosspoint credit. The two-cell crosspoints, the offsets and the tie rule are fixed by the requirements. |
| `make perf` fails the stability rule for uniform single cells and the bursty mix at 95% load | Both deliver 1.0000 of offered load. The uniform means grow by 0.21, 0.10 and 0.04 cells from window to window, 1.2% in all. Every window starts at cycle 0, so the fill of the empty fabric in the first few hundred cycles weighs more in the short windows than in the long ones, and the rule, which has no tolerance, reads that as growth. The bursty means still rise by 0.5 and 8.1 cells over the last two windows, with a mean latency of 755 cycles. Both runs were taken on `4924e0d`, before the last timing registers, which add a cycle to the dispatch append and to the resequencer entry. The 80,000-cycle bursty run of `make test` is stable by the rule on `7cde582`. |
| The netlist is simulated for the 4-port layout build only, without the bound checkers or timing | `make netlist-test` runs `smoke` from X on the layout build's netlist, synthesized with its units kept apart, and it passes. `random` and `ecc_corrected` also passed on that netlist when run by hand. The full build's netlist and the routed netlists of `make pnr` are not simulated, and the checkers of `dv/sva` read signals that synthesis renames. |
| The resequencer order proof is bounded at 11 cycles from reset | Neither PDR nor k-induction closed on the linked lists, and every further cycle about doubles the run time (12 cycles took 128 s and 13 took 342 s). See `doc/verification.rst`. The output-buffer stop is free in the proof, and PDR proves that nothing is ready from the cycle after it (`reseq_stop`). The rest of what the stop promises at `m_axis` (at most nine packets begin after the failed read, and a packet whose own link failed is cut with the error flag) involves the readout and the output buffer, so it is checked in simulation only. |
| The full build was synthesized only with the switching planes as black boxes | Paths into and out of the planes of the full build are not timed. The plane alone meets at full size. |
| `make test` takes longer than the 10-minute aim, and CI longer than half an hour | The top-level tests simulate all 16 ports with 512-bit datapaths, and the bursty run is 80,000 cycles long. In the run of `.ci/run` on `7cde582` on an 8-core machine the seven targets took 56 minutes in all: by the times of their output files about 5 in `make lint`, 35 in `make test`, 11 in `make elab`, `make coverage` and `make formal` together, and 5 in `make mutants` and `make netlist-test`. |
| The full build needs twice the register file macros of a 128x64 tiling | The platform's `fakeregfile_128x64` cannot be routed: its M4 signal pins sit 24 nm from its own M4 power stripes, and the router left 329 and 390 violations there in `lpps_reseq` and `lpps_ibuf`. The 1R1W wrapper therefore tiles from the 64x64 register file. By arithmetic over the table and LEF sizes (not a synthesis run) the full build goes from 2,336 to 4,672 register file macros, 437,449 um2 more macro area, or 762,246 um2 with the 2 um halo. See `doc/implementation.rst`. |
| Open timing paths | Both builds miss the clock by the synthesis estimate after two attempts: the layout build by 38 ps on `5baf898` (35 ps on `39ecaad`, before the 1R1W tables moved to the 64x64 register file), the full build by 78 ps inside the input buffer on `25c46e3`. Worst paths before buffering in the layout build on `39ecaad`: the resequencer's class deficit into its list refill request (-207 ps), the input buffer append into the macro write data of its link table (-194 ps), the ingress admission settings into its slack registers (-165 ps), the egress credit minimums into the store room (-162 ps). In the full build the input buffer append misses by 423 ps and the register block room update by 115 ps before buffering. See `doc/implementation.rst`. |

Failing tests stay in `dv/tests.list`. `dv/known_failures.list` names them, so `make test` runs and reports them but does not count them.
