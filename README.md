# Tourmaline-HSR

Tourmaline-HSR is an HSR/PRP redundancy and IEEE 1588 timing engine for
10 Gb/s substation rings. One instance serves one HSR ring (or PRP LAN pair)
with two ring ports on 32-bit XGMII, an AXI4-Stream interlink to a switch
fabric, an AXI4-Stream host port with a timestamp sideband and AXI4-Lite
registers. It is written in Verilog-2005 for one 312.5 MHz clock and targets
the ASAP7 PDK.

## Block diagram

```
 xgmii_a_rx -> tm_mac_rx A -+-> tm_parser A -+
 xgmii_b_rx -> tm_mac_rx B -+-> tm_parser B -+-> tm_fwd <--> tm_dup_table
 s_il ----> tm_axis_rx IL --+-> tm_parser IL +      |
 s_host --> tm_axis_rx H ---+-- sideband ----------+ decisions, settlements
          |                 v                       v
          |      +---------------------------------------------+
  tm_pdelay A, B | tm_switch: 128 KiB cell buffer, queues,     |
  (snoop rx) --->| admission, four egress schedulers, bypass,  |
  local frames   | residence table per ring egress             |
                 +---------------------------------------------+
                      |A           |B           |IL          |host
                tm_frame_edit  tm_frame_edit  tm_frame_edit  tm_frame_edit
                      |            |            |            |
                 tm_tc_edit A  tm_tc_edit B     |            |
                      |            |            |            |
                 tm_mac_tx A   tm_mac_tx B  tm_axis_tx IL  tm_axis_tx H
                      |            |            |            |
                 xgmii_a_tx    xgmii_b_tx      m_il        m_host

 tm_phc -> PTP time and free-running time -> MACs, editors, peer delay
        -> pps_out (gated by clock state); event_in[1:0], pps_in capture
 tm_host_regs <-> s_axil; configuration to and counter events from every unit
```

## Features

Release 3.0 completes the block: the DANP, HSR-SAN RedBox, HSR-PRP RedBox
and QuadBox modes with the PRP trailer, supervision with the node table and
the ring-break interrupt, and the PI servo with holdover and 2F+1 voting among
the external PPS and the grandmaster through each ring direction. Release 2.0
added the clock outputs, the peer-to-peer transparent clock and the
peer-delay engine to the HSR DANH node of release 1.0. The table lists what
is built.

| Feature | State |
|---|---|
| Ring MAC receive: XGMII inputs registered, Start and Terminate in any lane, FCS check and strip, runt, oversize, SFD timestamp with PHY-latency correction, `MAX_LEN` held per frame | built |
| Ring MAC transmit: lane-0 Start, 12-byte minimum gap, padding, FCS regenerate or stomp, SFD report for every frame 3 cycles after its first beat | built |
| PHC: 48-bit seconds, 32-bit nanoseconds, 32-bit fraction, addend trim, set, step, free-running time for every difference | built |
| PHC outputs: `pps_out` on the counted second, gated by the clock state register, width by register; capture of `event_in[1:0]` and `pps_in` into 4-entry FIFOs with overflow counters | built |
| Parser: VLAN, HSR tag, PTP, supervision, peer delay within 32 bytes, PTP sequenceId and a CRC of sourcePortIdentity by byte 56 | built, checked against tshark |
| Duplicate discard: 1,024 sources, two hashed banks of 256 x 4 ways, 16-entry stash, 64-number window, COMMIT after a good FCS, suppression list, local flag for own numbers, aging | built, model-checked in Murphi, proved at a small size |
| DANH forwarding: own-frame removal, suppression, delivery once to the interlink, PTP and supervision copies to the host, one sequence number for both ring copies | built |
| Shared 128 KiB buffer: two-stage admission, eight classes per egress, strict priority over DRR, cut-through bypass, counted tail drop, ring frames charged from their HSR tag's LSDU size, length errors judged at the frame's end | built |
| Interlink and host admission by backpressure at a frame's first beat, host frames by their own class and port mask | built |
| Peer-to-peer transparent clock: one-step Sync corrected as it streams out, two-step residence held in an 8-entry table per ring egress and added to the Follow_Up, orphan Follow_Ups dropped before their Start and counted, the ingress port's link delay and asymmetry added, a fixed 5-cycle editor delay for every ring frame | built |
| Peer delay per ring port: responder (one-step or two-step) and initiator, neighborRateRatio by a shift-subtract divider, meanLinkDelay by a serial multiplier, exponential averaging over 2^k exchanges, absolute bounds, restarts, fault counters | built |
| HSR tag insert and strip, with the {NetId, LanId} path field of HSR-PRP RedBox injections | built |
| AXI4-Stream interlink and host adapters, AXI4-Lite registers, 48-bit counters, free-cell register, interrupts, transmit timestamp FIFO, C register header | built |
| Operating modes chosen by register while the ports are disabled, with a sweep of every table on a change: DANH, DANP, HSR-SAN RedBox, HSR-PRP RedBox (NetId and LAN by register), QuadBox | built |
| PRP trailer found at every frame's end by the parsers, appended (with padding of short frames) and stripped by the frame editors, wrong-LAN and no-trailer counters | built, checked against tshark |
| Duplicate discard of release 3: the interlink as a LOOKUP requester with up to four frames waiting on ring copies in flight and settled in any order, DANP LAN lookups final at issue, stale frames never forwarded, the skew-time window restart, a stated window for the order of judgement | built, model-checked in Murphi, proved at a small size |
| Supervision: own and proxy supervision frames through the host ingress, both receive streams snooped, 256-entry node table of 64 sets of 4 ways, sweep with forget and break times, own-frame records, ring-break interrupt, host read window, learn offers that wait for the table and merge by MAC | built, checked against tshark |
| Servo: Sync and Follow_Up receivers per ring port, samples in whole seconds and remainder, PPS phase source, rounds with 2F+1 vote, PI servo with run-time gains on a serial multiplier, steps, FREE_RUN, LOCKING, LOCKED, HOLDOVER and UNSYNCHRONIZED, PPS gated by the state, whole seconds of the rings never settled by the PPS and a ring a second off rejected while locked, alone or beside the other | built, matched against a fixed-point model |

The following are left for later work and are not built: 1G and 2.5G ports on
the same engine, IEEE 802.1CB frame replication and elimination as another
mode, time-aware shaping in the egress scheduler, a hardware boundary-clock
mode, and a chip-level time bus shared by the instances. Best-master
selection stays in host firmware.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, one file list `rtl/<top>.f` per build, shared definitions in `rtl/include/tm_defs.vh` |
| `dv/` | cocotb suites (`dv/tests/<suite>`), transaction-level models (`dv/model`), bound checkers with the cover points (`dv/checkers`), proofs (`dv/formal`), Murphi models (`dv/murphi`), mutant table and scripts (`dv/mutants`) |
| `doc/` | interface specification, architecture, design review, test plan, formal proofs and one datasheet per unit |
| `sw/include/` | C register header `tm_hsr_regs.h` |
| `syn/` | timing constraints, synthesis results, and the layout set-up and results (`syn/pnr`) |
| `tools/` | wrappers of the team's simulator, synthesis, layout and equivalence tools, their versions and the steps they run |

## Build and test

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on each build), `make test`
(the model self-tests with pytest and every cocotb suite on the simulator,
from a random two-state initial state with assertions on), `make elab` (the
synthesis reader refuses latches, loops and undriven or multiply driven
nets), `make coverage` (every suite again on Verilator with line, branch and
cover-point coverage, checked against the [test plan](doc/testplan.rst)), `make formal`
(SymbiYosys proofs, [Formal proofs](doc/formal.rst)) and `make mutants` (79 one-line RTL
faults, [Mutant table](dv/mutants/README.rst)), which waits for the suites of `make test`.
`.ci/run` installs the Debian and Python packages and then runs `make ci`.
The Python packages are listed in `dv/requirements.txt`.

Other targets run outside CI: `make model` (Murphi models with rumur),
`make synth` (synthesis of every unit and of the full-size top at the ASAP7
slow corner), `make mutants-equiv` (equivalence proofs of surviving mutants),
`make soak` (long random top-level mix, `SOAK_SEED` and `SOAK_ROUNDS`) and
`make pnr` (layout, proofs and netlist simulation). The tools and their
versions are listed in [Tools](tools/README.rst).

`make pnr` lays out every block one at a time, proves each routed netlist
equal to its RTL (`make netlist-equiv`, `make netlist-equiv-large`), runs the
synthesized full-size top on the simulator (`make netlist-sim`) and ends with
one table. It fails when any layout, proof or simulation fails or does not
run. Of the blocks past 40,000 cells, `tm_host_regs` and `tm_dup_table` are
laid out whole. `tm_switch` and the top `tm_hsr_engine` are laid out at a
reduced size, with a 512-cell buffer in place of 2,048 cells. The top is also
covered unit by unit, because each of its units is laid out alone, the switch
at the same reduced size. The full-size top is synthesized and timed by `make synth`. Each layout
figure below names the target of its own block (`make pnr-<unit>`, or
`make pnr-large-<unit>` for the duplicate table, the switch and the top),
which `make pnr` runs in turn ([Layout](syn/pnr/README.rst), section 3).

## Measured results

Each figure below was measured by the make target named beside it, on the
release RTL unless the row says otherwise.

| Figure | Requirement or budget | Measured | Make target |
|---|---|---|---|
| Cut-through latency ring to ring, idle egress, 64 to 1,522 bytes, with the editor delay | at most 48 cycles | 32 cycles (102.4 ns) | `make test-top_targets` |
| Cut-through latency ring to interlink, idle egress, 64 to 1,522 bytes | at most 48 cycles | 34 cycles (108.8 ns) | `make test-top_targets` |
| Ring to interlink with colliding decisions, 216 start phases | at most 48 cycles | 41 cycles worst seen | `make test-top_review` |
| Top-class frame behind saturating lower-class traffic | at most 48 + 386 cycles | 418 cycles; 422 worst over 69 start offsets across the end of a 1,522-byte frame with a maximum frame queued; 410 with peer-delay frames due | `make test-top_targets`, `make test-top_thesis`, `make test-top_pdelay` |
| Corrected residence and link delay (one-step Syncs and Follow_Ups out of both ring ports, cables of 500 ns and 10 ns measured by the peer-delay engines, asymmetries of opposite sign, idle and under load, across a second, across a PTP step) | within 3.2 ns of the model | every one of 68 edited correctionFields equal to the model to the 2^-16 ns unit | `make test-top_tc` |
| Averaged meanLinkDelay against the cable delay (162 ns and 500 ns, each direction different), averaging depths 0, 3 and 6, partners at +38 and -41 ppm | within 3.2 ns | worst 0.08 ns; neighborRateRatio equal to the model's fixed-point value and within 1 ppm of the partners' rates | `make test-top_pdelay` |
| Sampled-values experiment of the thesis *Time Synchronization and Communication Network Redundancy for Power Network Automation*, section 6.6: 141-byte sampled-values frames on VLAN 92 beside 0, 96 and 128 Sync and Follow_Up pairs a second (1 s scaled to 400,000 cycles), one-step and two-step | latency the same at every PTP load | ring to ring 32 cycles and ring to interlink 34 to 38 cycles at all six loads, 400 frames each | `make test-top_thesis` |
| PPS output | edge in the cycle the second is counted, none on a set or step, gated by clock state | every edge in the model's cycle at the nominal addend and trimmed by up to 90 ppm, across steps and sets, with the gate changed in and between pulses | `make test-top_phc` |
| Loss at line rate on all three ports, A/B skew 64 frames | no loss | none lost: 1,000 frames of 64 and of 65 bytes and 140 of 1,522 bytes per ring port, interlink offered at full rate; peak buffer occupancy 224, 114 and 204 cells | `make test-top_load` |
| Cut-through latency in the other HSR modes, 64 to 1,522 bytes, idle egress | at most 48 cycles | HSR-SAN RedBox 32 cycles ring to ring and ring to interlink; HSR-PRP RedBox and QuadBox pairs 32 cycles ring to ring and 36 ring to interlink | `make test-top_modes`, `make test-top_redbox_pair`, `make test-top_quadbox_pair` |
| Top-class frame behind saturating lower-class traffic in the RedBox and QuadBox pairs | at most 48 + 386 cycles | 418 cycles worst, ring to ring | `make test-top_quadbox_pair`, `make test-top_redbox_pair` |
| Loss at line rate in the RedBox and QuadBox modes, A/B skew 64 frames, interlink offered at full rate | no loss | none lost and none twice: HSR-SAN RedBox at 64 bytes (280 numbers, 300 SAN frames injected once on each ring port), 1,522 bytes (68) and mixed sizes (140); HSR-PRP RedBox and QuadBox at 64 bytes (280 each); no injected copy left the node again; peak buffer occupancy 136 to 216 cells | `make test-top_mode_load` |
| Ring line rate into the interlink, both copies of every number on A and B, 600 numbers (60 at 1,522 bytes) in DANH, QuadBox and HSR-PRP RedBox | no loss, `m_il` keeps the ring rate | every number delivered once; `m_il` period over the second half equal to the ring period (21.00, 21.99 to 22.02, 36.98 to 37.00 and 385.93 to 386.07 cycles for 64, 65, 127 and 1,522 bytes), latency slope at most 0.007 cycles a frame, at most 39 cycles, buffer use flat at 8 to 54 cells | `make test-top_load` |
| Interlink frames of a QuadBox held on ring copies of their numbers, 64, 1,522 and mixed sizes | the offered line rate | 92.8 %, 99.6 % and 99.8 % of the offered beats while the other QuadBox's forwarded copies fill both ring egresses (below); four frames held out of order with first-beat waits of 6 cycles | `make test-top_quadbox_pair` |
| DANP at line rate with 64-byte frames on both LANs through an aging walk with host register reads, skew 0 to 64, early copies corrupted | no loss, every frame delivered once | 4 sources x 120 and 3 x 320 numbers, each delivered once, counters equal to the model | `make test-top_danp` |
| Learning at full load: minimum supervision frames on both ports, 64-byte interlink frames from 192 new SANs | no learn of a new MAC dropped | all 192 proxies in the node table as the model gives, `LEARN_DROP` 0 | `make test-top_supervision` |
| Rings a second apart: ring A a second off while LOCKED with A, B and PPS, then B; in LOCKING; in HOLDOVER; B a second off with A's Follow_Up lost once, every other round and on both rings, with and without the PPS | the bad source rejected, no step, LOCKED and PPS kept | every round's addend and state equal to the fixed-point model in the 7 scenarios; a step seen alike on both rings still steps once | `make test-top_servo` |
| DANP at line rate on both LANs and the interlink, A/B skew up to 64 frames per source (early copy corrupted in some cases), 64, 1,522 and mixed sizes | no loss, every frame delivered exactly once | none lost, each number delivered once, trailers stripped and kept by `PRP_CFG`; 1,000 appended trailers decoded by tshark in the minimum-size case | `make test-top_danp` |
| RedBox and QuadBox injection with a ring transit longer than 64 of the source's frames | every injected frame leaves the ring | none circulates: 70 (HSR-SAN RedBox, 100 SAN frames offered at the interlink's full rate, each sent once on both ring ports), 272 (QuadBox) and 544 (HSR-PRP RedBox) returning copies judged stale and removed | `make test-top_modes`, `make test-top_quadbox_pair`, `make test-top_redbox_pair` |
| Servo lock, grandmaster 1.7 x 10^9 s ahead and 50 ppm fast, Syncs every 3,000 cycles | locks in the model's round, no false rejection | 5 rounds with one step (43.1 us) with A, B and PPS, 5 rounds (44.5 us) with A and PPS; 13 rounds from 300 ns and 50 ppm without a step; every addend and state equal to the fixed-point model | `make test-top_servo` |
| Servo steady state after the lock tests | offsets as the model gives | largest offset used while LOCKED 0.151 ns with A, B and PPS and 0.222 ns with A and PPS after the cold starts, 0.033 ns after the one-step lock; PTP time within 0.032 ns of the grandmaster's at the end of each, probed through `event_in[0]` | `make test-top_servo` |
| Holdover drift after every Sync stops, grandmaster 30 ppm fast | within 1/8 ns of the drift the model gives from the held addend | 0.8923 ns over 5,144 cycles in the suite run, the model's figure to 0.1 ps (0.9015 ns, again the model's figure, with the test run alone) | `make test-top_servo` |
| Ring-break scenario: ring B's Syncs and supervision frames stop while LOCKED with A, B and PPS | states and pulses as the model gives, LOCKED and PPS kept | LOCKED kept on ring A and the PPS, `pps_out` within 40 cycles of the second reached after the break, `IRQ_STATUS` bit 10 set once the break time passed and not before | `make test-top_servo` |
| Grandmaster-loss scenario: every Sync stops while LOCKED, the grandmaster returns 0.9 s away | states and pulses as the model gives, PPS only in LOCKED and HOLDOVER | HOLDOVER and then UNSYNCHRONIZED at the holdover limit as the model gives, with `CLOCK_STATE` following, `pps_out` at a second reached in HOLDOVER and none at one reached in UNSYNCHRONIZED, relocked with one step when the grandmaster returned | `make test-top_servo` |
| Follow_Up-loss scenario: one Follow_Up lost on A, every other one on B, one on both ports in one round and one with the wrong sequenceId | LOCKED kept, no PPS pulse missed | LOCKED never left, `pps_out` at the second reached during the losses, the round without samples counted as missed, every round and counter equal to the model | `make test-top_servo` |
| PTP in the DANP, HSR-SAN RedBox, HSR-PRP RedBox and QuadBox modes: a ring master's one-step and two-step messages on both ports, idle and behind 1,522-byte ring and interlink frames (SFD to SFD 32 to 418 cycles), peer delay on both ports (cables of 162 ns and 500 ns, partners at +38 and -41 ppm), a host two-step master | corrections within 3.2 ns of the model, both copies at the host | every one of 16, 18 and 16 forwarded corrections in the three HSR modes equal to the model, none forwarded between the LANs in DANP; `PD_DELAY` equal to the model and within 0.02 ns of the link on both ports in every mode; host ingress stamps one clock apart a cycle to 3 units of 2^-16 ns, and every transmit stamp at its egress SFD on the pins to the same | `make test-top_ptp_modes` |
| Follow_Up lost on one path in each of the four modes: once on A and every other one on B twice while LOCKED with A, B and PPS | lock never lost | every round before the losses takes both A and B as samples, `SERVO_STATE` stays LOCKED with no missed round and `pps_out` pulses; every round equal to the fixed-point model; PTP time within 0.25 ns of the grandmaster at the end; LOCKED also kept, with no round missed, through changes to QuadBox, DANP and HSR-PRP RedBox with the ports off for 1,500 cycles each | `make test-top_ptp_modes` |
| Peer delay through mode changes: both initiators from DANH through DANP, HSR-SAN RedBox, HSR-PRP RedBox and QuadBox, every port off across 1, 2, 0 and 3 requests | requests due with the port off lost and counted, filters restarted at `PD_LOSS_LIMIT` | 6 requests a port not sent, `PD_LOST` 6 and `PD_RESTART` 2 a port, every register read equal to the peer-delay model, the delay valid again in QuadBox mode | `make test-top_ptp_modes` |
| Ring bursts faster than the block's own pacing: 64 frames on ring A at deficit idle count (gaps of 9 to 15 bytes, mean 12, Starts in lane 0) of 1,404 to 1,521 and of 300 to 1,000 bytes, 64 frames at 12-byte gaps with the Start in whichever lane follows on 9 named seeds, and a random mix at about 30 % load with Starts in random lanes | every frame sent whole (interface section 2.2) | every copy on ring B and the interlink equal to the model byte for byte, none short, in all 11 bursts and the mix | `make test-top_ring_bursts` |
| First trains after reset: both rings start back-to-back trains in one cycle | at most 48 cycles | 34 cycles at most, every frame on the bypass | `make test-top_ring_bursts` |
| Duplicate table with addresses laid out in fields: 256 sources of two 4-bit fields at line rate with ring B 12 frames behind, 1,024 sources of two 5-bit fields in 11 listed layouts and 2 random ones | no eviction, each number delivered once | `EVICT` 0 and no number delivered twice in every case | `make test-top_dup_grid` |
| 256-cell build at reset values, only `OWN_MAC` and `CTRL` written | interlink, redundant host and raw host frames admitted | all three taken and sent on the ports the model gives, `BUF_FREE` as the specification gives | `make test-top_ncell256` |
| Receive MAC, Start on the pins to first stream beat | 4 cycles budgeted | 6 cycles | `make test-mac_rx` |
| Duplicate table, request to verdict | at most 14 cycles | at most 13 cycles, 9 in DANP, held by the 6-cycle issue rule (asserted) | `make test-dup_table` |
| Unit and top-level tests | all pass | 722 passed in 55 suites with every bound checker built into each top-level suite, 2 known failures (below), 1 soak test skipped (`make soak`), and 627 model, bench, result-checker and suite-list self-tests, in the final CI run on commit `18df7c7` (RTL of `b789b31`) | `make test` |
| Line and branch coverage | 90 % in every unit | 99.8 % of lines and 99.0 % of branches in total over 55 suites; lowest unit 93.3 % of lines (`tm_hsr_engine`, 14 of 15) and 94.4 % of branches (`tm_axis_tx`, 17 of 18); `tm_switch` 99.6 % and 98.6 %, `tm_dup_table` 100 % and 98.8 %, `tm_axis_rx` 98.0 % and 98.1 %, `tm_mac_tx` 99.5 % and 98.1 %, `tm_host_regs` 100 % and 100 %; the 7 RAM simulation models excluded | `make coverage` |
| Cover points of the test plan | every point hit | 179 of 179 hit in the final CI run; the 42 release-3 tests named for them each hit their points when run alone in an earlier run of `make coverage-tests`, on the RTL before the fixes of design review sections 11 and 12 | `make coverage`, `make coverage-tests` |
| Formal proofs | every proof passes, none undecided | 23 of 23 pass, 16 full proofs and 7 bounded (depths in [Formal proofs](doc/formal.rst)), 388 s in the final CI run; among them a MAC in at most one way of the node table (proved), a sweep visit of every set within its period (depth 150), the PPS gate only in LOCKED and HOLDOVER (proved), LOCKED kept through one missed round (proved), and the small duplicate table with the interlink requester, each frame delivered or injected at most once and no stale frame forwarded (depth 19) | `make formal` |
| Mutants | each killed or proved equivalent, at most two waived | 79 rows (41 control, 38 data), 14 of them (M62 to M75, 7 control) drawn over the amended release-3 RTL and 9 (M76 to M84) over the withdrawal of stream first beats and the stream egress sweep gate: 70 killed, 8 proved equivalent, 1 waived (M38, below), in the final CI run; every row from M62 on killed by a model comparison, a checker assertion or the cycle watchdog | `make mutants`, `make mutants-equiv` |
| Murphi models of the duplicate table with up to four interlink frames held, DANP lookups final at issue, the 6-cycle issue rule and the end of a dropped frame's hold at its fate | no error, each under 5 minutes | no error: message model 8,319,456 states in 91 s, pipeline model 1,290,069 states in 79 s (112 s with translation and compile) on a shared machine; a planted 7-cycle issue rule, an interlink LOOKUP blind to held frames and a hold kept until the settlement are found | `make model` |
| Slack at 312.5 MHz, slow corner, every unit and the full-size top | at least 0 ps by all three measures of [Synthesis](syn/README.rst) | all 15 units and the full-size top meet at medium effort in one plain `make synth` on a clean checkout of commit `b789b31` (7 minutes): the top 67.9 ps netlist and register path, 12 ps estimate (375,297 cells); `tm_switch` 93.6 / 189.7 / 35 ps, `tm_dup_table` 35.4 / 779.1 / 30 ps, `tm_host_regs` 371.8 / 371.8 / 303 ps; thinnest estimates `tm_pdelay` 0 ps, `tm_servo` 1 ps and `tm_supervision` 5 ps ([Synthesis](syn/README.rst), section 3) | `make synth` |
| Layout of every unit, WC and BC corners | every net routed, no DRC, no negative setup or hold | all 16 layouts of one plain `make pnr` on a clean checkout of commit `b789b31` pass (18 of 18 with the two netlist simulations, 91 minutes): the 13 smaller units and `tm_dup_table` whole (50,062 cells, WC setup +162 ps, BC hold +13 ps), `tm_host_regs` (75,337 cells, +479 ps, +17 ps), `tm_servo` (29,508 cells, +139 ps, +14 ps), the 512-cell `tm_switch` (180,719 cells, +454 ps, +14 ps); every port with a minimum and a maximum delay, no unconstrained endpoint and no timing exception ([Layout](syn/pnr/README.rst), section 4.1) | `make pnr` |
| Layout of the top at a 512-cell buffer | as above | passes in the same run: every net routed, no DRC violation, WC setup +325 ps and hold +21 ps, BC setup +730 ps and hold +18 ps, 422,908 cells, from a synthesis at medium effort | `make pnr` |
| Routed netlists against the RTL | equivalent | all 16 routed netlists of `make pnr` at `b789b31` equivalent, the 512-cell top from every power-up state, and the same top again after an 8-cycle reset (`EQUIV_RESET_CYCLES=8`, outside `make pnr`) | `make pnr`, `make netlist-equiv-large-tm_hsr_engine` |
| Synthesized full-size top on the simulator | passes `top_smoke`, control outputs known after reset from X | at commit `b789b31`, within `make pnr`: 3 of 3 tests pass (26 minutes on a machine shared with a CI run), every control output known after reset from an all-unknown start, `pps_out` among them; the netlist is that of medium effort, which meets setup | `make pnr`, `make netlist-sim` |
| CI time on the 8-core developer machine | about 30 minutes | 25.2 minutes (1,512 s) for `.ci/run` from a clean clone with an empty HOME, on commit `0f4cbc0` | `.ci/run` |

DANP forwards nothing from one LAN to the other, and its delivery to the
interlink waits for the trailer, which the latency target excludes. From a
frame's last beat to its first `m_il` beat it took 24 to 31 cycles at every
size from either LAN, with an idle egress (`make test-top_mode_load`, not a
target).

[Synthesis](syn/README.rst) gives the synthesis results of every unit,
[Layout](syn/pnr/README.rst) the layout results, [Top level and stream
adapters](doc/top.rst) the latency of each step and [Design review
results](doc/design_review.rst) the review findings with their tests.
The build folder of `make test` keeps the figures above in
`test/top_tc/tc_accuracy.txt`, `test/top_pdelay/delay_accuracy.txt`,
`test/top_thesis/thesis_results.txt`, `test/top_servo/servo_results.txt` and
the `*.txt` files of `test/top_targets`, `test/top_load`, `test/top_modes`,
`test/top_redbox_pair` and `test/top_quadbox_pair`.

## Known issues

No item in this list corrupts a frame or hangs the block, so none is held
to stop the release. The item on frames cut at the head FIFO can lose a
number only when an egress gap of more than 8 cycles meets a bypass chain,
which the transmit MAC's fixed gap does not give. The sequence-order item can make the copy sent by the
second ring port stale at a receiver when more than 64 frames of the same
source overtake it there, so that copy then protects nothing.

| Item | Reason |
|---|---|
| Sequence order at the second ring port | a new-tag frame takes its number when the first ring egress commits to it, so numbers rise at that port, but the other port sends the frame in its own queue order (interface section 3.3) |
| Host two-step master | a redundant host Sync leaves both ring ports with one Follow_Up, whose preciseOriginTimestamp can fit only one of the two egress times; sending each port its own pair needs a redundant frame limited to its port mask (design review P6) |
| Syncs from the interlink | they leave the ring ports without their residence in the node, because the interlink carries no ingress stamp (design review P7) |
| HSR-tagged peer-delay frames | a Pdelay_Req from the interlink is sent into the ring with an HSR tag in the HSR modes (interface section 3.3), where it is forwarded like any HSR frame and not answered, so a node behind a RedBox or QuadBox finds no peer-delay partner at its interlink (`top_ptp_modes.test_interlink_peer_delay_frames`) |
| Residence-table key | sourcePortIdentity is compared through a 16-bit CRC, so two masters of one domain with equal CRC and sequenceId within the table age can take each other's entries (interface specification, section 3.9) |
| Runts on ring ports | a runt of 32 to 59 bytes is looked up before its length is known, so its failed fate puts it in the suppression list, and an intact copy of the same number on the same port within `SUPPRESS_AGE` is not forwarded |
| Short PTP frames at the editor | a Sync, Follow_Up or local frame shorter than 60 bytes may leave unedited when the next frame enters the editor before its add; such a frame is stomped, and a frame that ends inside its correctionField fills no residence entry |
| Chained bypass and the MAC gap | a ring frame is chained on the bypass only while the head FIFO's lag is below 22 words, which leaves room for an egress gap of 8 cycles; the transmit MAC's gap is shorter, but a consumer whose first gap after reset, or whose gap during a chain, is longer makes the chained frame lose its inner words and leave stomped (bad on the streams) instead of whole |
| Frames cut at the head FIFO | a ring frame that loses inner words at the head FIFO (only when an egress gap over 8 cycles meets a bypass chain) leaves stomped and ends bad on the streams, but its number was already committed good in the duplicate table, because the fate comes from the receive MAC. The other ring's copy of that number is then discarded, and the interlink gets only the bad copy. Failing the fate needs a signal from the switch ingress into the forwarding unit's settlement |
| Mode sweep behind a stalled consumer | a mode sweep lasts until every frame already leaving an egress has ended (interface section 3.12), so a consumer that holds `tready` low keeps `STATUS` bit 0 low past the 4,096 cycles of an ordinary sweep |
| Early PTP decisions | with a Follow_Up decided 1 cycle after its first beat, which `tm_fwd` never does because it waits for the sequenceId, the switch's admission answered in 6 cycles against the 5 its checker allows (seen in a switch-bench sweep, not in a test) |
| Local frames below strict classes | a fault that ranks local frames below every strict class passes the switch suite and is caught only by the formal proof `egress_local` |
| Peer-delay abandonment | the 2^20-cycle abandonment of a response is tested in the unit bench only, because the whole block would take several minutes to simulate it |
| Peer-delay ring inputs | the peer-delay suites send every Start in lane 0; only `top_tc.test_one_step_sync_start_lanes` and `top_servo_faults.test_sync_start_lanes_around_a_servo_step` start ring frames in lanes 1 to 3 at the top, so the 0.8 ns lane offsets of the peer-delay timestamps are exercised only by the MAC suites |
| Mutant M38 | waived: the flag it leaves set is cleared before it is read, but the equivalence proof of the whole engine left two partitions with free handshake inputs ([Mutant table](dv/mutants/README.rst)) |
| Receive MAC latency | 6 cycles against the 4 of the latency budget, because the XGMII inputs are registered for timing; the end-to-end figures above include it |
| Synthesis margins | every unit and the top meet, but the layout estimates of `tm_pdelay` (0 ps), `tm_servo` (1 ps), `tm_supervision` (5 ps) and the top (12 ps, `rst` into the switch egress's end and output registers) are within 25 ps of the clock; runs of the top with one timing repair at a time gave estimates of 1 to 11 ps on paths the repairs did not touch, and variants of the same logic in the switch egress and the duplicate-table arbiter moved those units alone by tens to hundreds of ps (the switch between -230 ps and 93.6 ps on `m_eg_ready` through the `s_loc_ready` port gate), so any RTL change needs `make synth` again ([Synthesis](syn/README.rst), section 4). The PHC seconds loop no longer limits the top, because a step's seconds are added one cycle ahead, which requires a step to follow a set or a step by at least two cycles (asserted; the register block and the servo keep it) |
| Murphi pipeline model | cut to run within five minutes: ring A's fates are all good in the mix that checks the issue bound, at most one record write is ever owed, no MARK meets the interlink, no sweep, eviction or stale number is modelled, and since the 6-cycle rule a wrong round-robin pointer is no longer found by it (`dup_smoke.verdict_bound_older_first_with_marks` checks that rule); two DANP cases of the model have no directed test (Duplicate-table datasheet, section 10) |
| Servo model | the fixed-point model uses Python's exact integers instead of NumPy, because samples need up to 96 bits before they are reduced |
| Servo sources | PPS samples close no round while a ring source is enabled but silent, so a good PPS does not keep the clock out of HOLDOVER when both ring directions stop |
| Servo bursts | a port that brings more than nine Syncs of new sequenceIds faster than one per 285 cycles loses the ninth sample without a count, and the addend of a queued round reaches the PHC later than 200 cycles after that round's close (interface section 3.16.3) |
| Servo step timing | the step window of 8 cycles after the step request and 4 for a PPS capture assume no register between the servo, the PHC and the MACs; a Sync with its Start in lanes 1 to 3 in the first stepped cycle is placed at the top, the other window edges only in the unit bench |
| Servo rounds in bursts | rounds that close faster than the servo takes them, about one per 285 cycles, wait in a queue of four, so a burst of up to nine Syncs of new sequenceIds on one port is voted in full; a longer burst fills every stage, and the receiver then replaces its held sample record, which is lost without a count. A queued round's addend reaches the PHC later than the 200 cycles after its close that interface specification section 3.16.3 gives, and the specification sets no minimum spacing of Syncs |
| Faults the vote cannot mask | a lone ring source within half a second is used whatever its phase, so a ring 5 us off steps the clock in LOCKED when the other ring's Follow_Up is lost in a round without the PPS (`top_servo_faults.test_lone_ring_b_off_in_phase`); two sources wrong alike outvote the third and hold the clock LOCKED 2 us off while `REJECT` of the good ring counts (`top_servo_faults.test_two_sources_collude`); with one ring direction broken and the other a second off, a PPS offset beyond `LOCK_THRESHOLD` on leaving HOLDOVER puts the clock in LOCKING, where the lone ring's second steps it and it locks a second off (`top_servo_faults.test_follow_up_loss_with_ring_b_silent`) |
| PPS samples and the capture FIFO | the servo takes a `pps_in` capture as it enters its FIFO, so an edge lost to a full FIFO gives no sample; firmware must keep draining that FIFO while the PPS source is enabled |
| Interlink rate against a saturated ring | `top_quadbox_pair.test_interlink_deferrals_at_line_rate` fails: with every 64-byte interlink frame meeting the other QuadBox's copy of its number, the interlink took 92.8 % of the offered beats (99.6 % at 1,522 bytes, 99.8 % mixed). Probes in that test put every lost cycle on the admission's busy window: the interlink grant may not share a cycle with a ring port's admission pick or its second stage, nor take the cycle after it, and at line rate the 6-cycle gap between interlink frames equals the 6-cycle first-beat handshake, so each such cycle is lost for good (153, 29 and 20 cycles in the three runs). The egress test, the pool and the grant queue never held the interlink, and the deferral queue held at most one frame. A shorter handshake tried on a copy reached 98.6 % at 64 bytes and moved the clash; line rate needs the next frame's admission granted during the current frame, which leaves a `MAX_LEN` reservation standing in the pool and is a change to interface section 3.3 |
| Whole seconds while one direction is broken | while both ring sources are enabled, a lone ring source a whole second or more off is rejected in LOCKED and HOLDOVER, so a true grandmaster step seen through one direction alone is followed only after HOLDOVER and UNSYNCHRONIZED without a PPS, and not at all while a PPS keeps the clock LOCKED on phase (`REJECT` counts and interrupts); rings further apart in time than `ROUND_WAIT` make every round lone |
| Whole seconds outside LOCKED and HOLDOVER | a ring whose whole seconds stay wrong gives every round with both rings no majority, so the clock does not lock (LOCKING falls back to FREE_RUN) until the host disables that ring source. With one ring source enabled, a ring a second off that takes part alone in FREE_RUN, LOCKING or UNSYNCHRONIZED still steps the clock, and no test places that case |
| DANP lookups final at issue | a copy judged new whose interlink copy is then tail-dropped is not replaced by the other LAN's copy, so the number is lost under interlink egress congestion (counted as a tail drop; interface section 3.14) |
| Longest interlink frames | an interlink or host frame of `MAX_LEN` - 4 bytes is accepted and leaves the ring ports 6 bytes longer with its HSR tag or PRP trailer, 1,534 bytes at the reset `MAX_LEN`, which a neighbour with the same `MAX_LEN` cuts as oversize (`top_mode_faults.test_danp_own_frames_looped_back`) |
| HSR-tagged frames on DANP LANs | they are judged by the tag's number (interface section 3.14), but section 3.12 gives no delivered form and section 3.13 does not say whether they count in `NO_TRAILER`. The block strips the tag and does not count them, and the model takes either form and count (`top_mode_faults.test_danp_tagged_lan_frames`) |
| Bad frames in `TAIL_DROP` | a frame taken off its queue and then discarded before it starts counts as a tail drop at a stream egress only if it ends good, as the switch's flush counts, while a ring transmit MAC counts it whether it ends good or bad; the specification does not settle whether bad frames count in `TAIL_DROP`, and the model accepts both |
| `MAX_LEN` written back to back | a `MAX_LEN` write withdraws every stream frame waiting at its first beat, which then asks again for a precharge under the new value (interface section 3.3), so a host that writes changing values faster than a waiting frame is granted (about 4 to 6 cycles while the pool has room) can keep stream frames waiting; the specification does not bound that wait |
| Frames across a mode change at line rate | a ring frame that ends after the mode write leaves its duplicate-table entry behind, so the other ring's copy of that number is judged a duplicate in the new mode and not delivered (design review V10, `top_release3_gaps.test_mode_change_under_traffic_restart`, which also shows a node-model error in the order of an optional frame near the re-enable). The specification does not say whether a frame still arriving at a disable is queued; the block receives it to its end and queues it only at egresses still enabled when its destinations are chosen |
| Header lookups in the HSR modes | a port's header lookups are serial, so a run of verdicts at the table's 13-cycle bound adds about 2 cycles of lag per 64-byte frame, a third slot is in use from about the 12th such verdict in a row, all four from about the 24th, and a header finds no slot at about the 35th; verdicts at line rate come 4 to 12 cycles after the request (Forwarding datasheet, section 6) |
| Committing register | each ring port holds one good frame waiting for its COMMIT, and relies on the fate timing of interface section 3.5 (a fate at least 9 cycles after its verdict) to commit it before the port's next good fate; a checker assertion guards it |
| Servo disable in the cycles after a round | a round taken after a disable reports `INTEGRAL` from the cleared integral, and a whole-second round voted in that window is reported as no majority, where the model uses the earlier state; the unit bench runs that case with KI at 0 |
| Supervision details | the proxy walker is cut short by the next own frame when `SUP_INTERVAL` is below about 1,000 cycles; a `SUP_UNIT` write does not restart the unit counter; a supervision frame started before a mode change leaves with the old TLV type |
| Layout at full size | the switch and the top are laid out with the 512-cell buffer only. At 2,048 cells the switch keeps three `fakeregfile_64x64` macros with one pin edge each, which may meet the router problem that the counter register file met in release 1.0 |
| Counter storage | the counter words sit in two 64-word banks built from flip-flops, which routes but more than doubles `tm_host_regs`, to 76,362 cells in its latest layout against 32,173 with the counters in a register file in release 2 |
| Syncs to the interlink | a Sync or Follow_Up delivered to the interlink is never edited (interface section 3.9), so the SANs behind an HSR-SAN RedBox, the PRP LAN behind an HSR-PRP RedBox and the other ring behind a QuadBox get it without its residence in this node; with the interlink-to-ring direction (design review P7) a Sync crossing a RedBox or a QuadBox pair carries neither residence |
| Unit port budgets | a unit synthesized or laid out alone has port delays of 40 % of the period on each side (1,280 ps), not the 60 % of the chip-level ports, so it keeps 60 % of the period on a port path and 20 % (640 ps) on a path straight through it, such as `m_ready` to `s_ready` in `tm_tc_edit`. The chip-level rule applies to the ports of `tm_hsr_engine`, and the unit port paths are timed flat in the synthesis of the full-size top and in the layout of the 512-cell top ([Layout](syn/pnr/README.rst), section 2) |
| Layout port constraints | each unit's minimum port delays follow its own clock tree, which assumes that the chip's tree keeps neighbouring units within about 14 ps at the fast corner ([Layout](syn/pnr/README.rst)) |
| Reduced-size switch | at 512 cells the per-cell state array is below the RAM wrapper's macro threshold and is built from registers, so that layout lacks the two `fakeregfile_64x64` of the full switch |
| Proof depths | the egress progress, local-frame, PPS, delivery-once and buffer conservation proofs are bounded and run on small environments, which [Formal proofs](doc/formal.rst) lists; the residence-table proof assumes the egress's commit rules |
| Suite run time | on the simulator in the CI run on `18df7c7`, which shared the machine with a layout run, the tests of `top_dup_grid` took 748 s in all, `switch` 684 s, `top_danp` 434 s, `top_load` 421 s, `top_modes` 398 s, `top_redbox_pair` 397 s, `top_registers` 351 s, `top_servo_faults` 274 s, `top_quadbox_pair` 271 s and `top_release3_gaps` 257 s, each over the one-minute guide per suite; the recorded times that set the shards (`dv/lib/times_test.txt`, `times_coverage.txt`) were taken from that run with `make suite-times` |
| Mode-write cycle in the node model | the node model takes a register write 2 cycles after the block accepts it, so at a mode write it accepts a stream frame that starts up to 2 cycles after the acceptance; only the bound checker `tm_hsr_engine_chk` holds the exact cycle (interface section 3.12) |
| Node model gaps left | the model allows `UNIQUE` 0 or 1 for a failed ring copy where the specification counts it once; after a mode change it still records an interlink frame that was waiting at the change, which the duplicate-table datasheet settles without a record; its suppression list has no limit where the block keeps 8 entries; an untagged frame to 01-80-C2-00-00-0E below about 190 bytes may be charged its own cells or a maximum frame, because the specification does not fix when such a frame is decided, so the pool-pressure test sends only longer ones; a failed frame's host copy is booked from admission, not from its end |
| Test weaknesses | the servo step dropped at a disable is caught through the rule that `STEPS` counts exactly when PTP time moved, because the model leaves the outcome open within 8 cycles of the step; the first-train latency test compares each frame with a later frame of the same train, since no absolute bypass latency is specified; `LaneSource` of the ring testbench can send an 11-byte gap when a Terminate falls in lane 1, which `top_tc` and `top_servo_faults` use for their lane-start tests; the suite-list self-test checks the file lists, not that each bound checker attaches, so no test checks that every bound checker stays attached in the top; the disable race of a ring port with host frames queued behind a cut-through frame is run at the top in the 2,048-cell build only; the top-level scoreboard matches frames by content, so after a mode change an old queued frame could pair with a new-mode copy of the same number (the sweep-start, order and tail-drop checks still see it); the mode-change model counts any copy that never left as discarded, which can hide a lost frame behind the tail-drop range; a ring frame within 16 cycles of a port enable change may be taken or not; once the servo is enabled the timestamp checks stop, because the bench's PHC timeline does not follow the servo; the 7-cycle rule of a `PD_DELAY` write is neither modelled nor placed; where the specification allows either outcome (skew counted at frame ends in DANP, an interlink and ring copy race, `MAX_LEN` written inside frames, tail-drop counts at admission) the tests take the block's outcome within the allowed set; only `top_release3_gaps.test_start_beat_in_the_rest_of_a_cut_frame` records the start beats taken on `s_il` and `s_host`, so another mode-write test would date a frame started in the dropped rest of a cut frame at a wrong cycle, and no test places such a start beat after `STATUS` bit 0 rises and before the port is enabled again, a case the specification does not settle; the node model's rule for a stream frame cut by a new start allows `RX` 0 or 1 where the top-level datasheet counts it once; the switch checker's pool checks are looser for 4 cycles after a `QUEUE` or `MAX_LEN` write, and take the committed cells from the block's own occupancy and precharge registers; the PHC, servo and supervision checkers were read against the registers the host may write under traffic only in their configuration parts; the `axis` bench's source never withdraws a waiting first beat, so withdrawals by the source, a disable or a sweep with a grant in flight are covered only by the directed `axis.test_rx_withdrawn_grant_returned`; mutant M80 is killed only by the cycle watchdog of that test; no cover point counts two or three owed start grants, which only line and branch coverage show; in the register-read suite (`top_reg_reads`) the high half of a counter is only seen as 0, a counter read without its pending events passes within a 64-cycle tolerance unless it changes the final totals, the 8- and 16-cycle visibility bounds are taken from the PHC and MAC datasheets, no two timestamp entries of A and B fall in one cycle, and the servo and supervision registers are read only while static; in `top_egress` the arbitration margins come from the datasheets, the round-robin check is a bound, the ring egresses see no back-pressure beyond the MAC's gap, two of its tests use one seed each, and two planted egress faults (the `room` term of a start, `m_ready` in the frame-end test) were not caught; in `top_dup_meet` the older-number rule changes no verdict at the pins in the HSR modes, so only the DANP test and the bound checker see a fault there, no interlink frame shares a number with a ring copy within the 85-cycle window, and with both copies of every failed pair failing, a suppression-list fault that mixes up the two ports is not caught |
| Points of an RTL reading left open | a learn offer that merges in the cycle its waiting register is granted keeps the register set, so the same MAC is granted a second time and one table slot is wasted (`tm_sup_table`); the servo's round queue loads every entry from one pop select and the egress's held candidate adds a select level ahead of `sel_pf`, both met in synthesis (Synthesis, section 3) but candidates for registering; the top entry of the round queue has a load branch that cannot be taken, the switch's 2-bit owed tail-drop count cannot pass 1, and a few new names in the switch are abbreviated (`flush_eg_reg`, `eg_empty`, `sp_dup`); in the timing repairs, the egress comments on the two commit forms say "a last beat that stays" where index 0 covers every cycle in which no last beat leaves, `sp_discard` and `commit_point` repeat terms of the new two-form vectors, `win_a`, `win_b` and `win_side` of the duplicate-table arbiter mix `&&` and `||` without parentheses, and the servo's clock-state inputs still enter the register read data from the middle of the clock-register case; these were left because each file was synthesized, laid out and proved at `b789b31` and the margins of the two repaired units move with their source text |
