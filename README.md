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
| Duplicate discard of release 3: the interlink as a LOOKUP requester with deferral on a ring copy in flight, stale frames never forwarded, the skew-time window restart | built, model-checked in Murphi, proved at a small size |
| Supervision: own and proxy supervision frames through the host ingress, both receive streams snooped, 256-entry node table of 64 sets of 4 ways, sweep with forget and break times, own-frame records, ring-break interrupt, host read window | built, checked against tshark |
| Servo: Sync and Follow_Up receivers per ring port, samples in whole seconds and remainder, PPS phase source, rounds with 2F+1 vote, PI servo with run-time gains on a serial multiplier, steps, FREE_RUN, LOCKING, LOCKED, HOLDOVER and UNSYNCHRONIZED, PPS gated by the state | built, matched against a fixed-point model |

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
cover-point coverage, checked against `doc/testplan.rst`), `make formal`
(SymbiYosys proofs, `doc/formal.rst`) and `make mutants` (30 one-line RTL
faults, `dv/mutants/README.rst`). `.ci/run` installs the Debian and Python
packages and then runs `make ci`. The Python packages are listed in
`dv/requirements.txt`.

Other targets run outside CI: `make model` (Murphi models with rumur),
`make synth` (synthesis of every unit at the ASAP7 slow corner),
`make mutants-equiv` (equivalence proofs of surviving mutants), `make soak`
(long random top-level mix, `SOAK_SEED` and `SOAK_ROUNDS`), `make pnr` and
`make pnr-large` (layout), `make netlist-equiv` (routed netlists against the
RTL) and `make netlist-sim` (the synthesized top on the simulator). The tools
and their versions are listed in `tools/README.rst`.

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
| Sampled-values experiment of the thesis *Time Synchronization and Communication Network Redundancy for Power Network Automation*, section 6.6: 141-byte sampled-values frames on VLAN 92 beside 0, 96 and 128 Sync and Follow_Up pairs a second (1 s scaled to 400,000 cycles), one-step and two-step | latency the same at every PTP load | ring to ring 32 to 32 cycles and ring to interlink 34 to 38 cycles at all six loads, 400 frames each | `make test-top_thesis` |
| PPS output | edge in the cycle the second is counted, none on a set or step, gated by clock state | every edge in the model's cycle at the nominal addend and trimmed by up to 90 ppm, across steps and sets, with the gate changed in and between pulses | `make test-top_phc` |
| Loss at line rate on all three ports, A/B skew 64 frames | no loss | none lost: 1,000 frames of 64 and of 65 bytes and 140 of 1,522 bytes per ring port, interlink offered at full rate; peak buffer occupancy 224, 114 and 204 cells | `make test-top_load` |
| Cut-through latency in the other HSR modes, 64 to 1,522 bytes, idle egress | at most 48 cycles | HSR-SAN RedBox 32 cycles ring to ring and ring to interlink; HSR-PRP RedBox and QuadBox pairs 32 cycles ring to ring and 36 ring to interlink | `make test-top_modes`, `make test-top_redbox_pair`, `make test-top_quadbox_pair` |
| Top-class frame behind saturating lower-class traffic in the RedBox and QuadBox pairs | at most 48 + 386 cycles | 418 cycles worst, ring to ring | `make test-top_quadbox_pair`, `make test-top_redbox_pair` |
| DANP at line rate on both LANs and the interlink, A/B skew up to 64 frames per source (early copy corrupted in some cases), 64, 1,522 and mixed sizes | no loss, every frame delivered exactly once | none lost, each number delivered once, trailers stripped and kept by `PRP_CFG`; 1,000 appended trailers decoded by tshark in the minimum-size case | `make test-top_danp` |
| RedBox and QuadBox injection with a ring transit longer than 64 of the source's frames | every injected frame leaves the ring | none circulates: 272 (QuadBox) and 544 (HSR-PRP RedBox) returning copies judged stale and removed | `make test-top_quadbox_pair`, `make test-top_redbox_pair` |
| Servo lock, grandmaster 1.7 x 10^9 s ahead and 50 ppm fast, Syncs every 3,000 cycles | locks in the model's round, no false rejection | 5 rounds with one step (43.1 us) with A, B and PPS, 5 rounds (44.5 us) with A and PPS; 13 rounds from 300 ns and 50 ppm without a step; every addend and state equal to the fixed-point model | `make test-top_servo` |
| Servo steady state and holdover | offsets and drift as the model gives | largest offset used while LOCKED 0.22 ns; holdover drift 0.892 ns over 5,144 cycles, within 0.0001 ns of the model; LOCKED kept and PPS never missed through single, alternate and two-port Follow_Up losses and a ring break | `make test-top_servo` |
| Receive MAC, Start on the pins to first stream beat | 4 cycles budgeted | 6 cycles | `make test-mac_rx` |
| Duplicate table, request to verdict | at most 14 cycles | at most 13 cycles | `make test-dup_table` |
| Unit and top-level tests | all pass | 444 passed in 38 suites, 3 known failures (below), and 384 model and bench self-tests | `make test` |
| Line and branch coverage | 90 % in every unit | 99.8 % of lines and 99.0 % of branches in total; lowest unit 99.4 % of lines (`tm_mac_tx`) and 91.7 % of branches (`tm_axis_tx`); `tm_servo` 99.6 % and 98.7 %, `tm_supervision` 99.7 % and 99.4 % | `make coverage` |
| Cover points of the test plan | every point hit | 138 of 138 hit | `make coverage` |
| Formal proofs | every proof passes, none undecided | 23 of 23 pass, 16 full proofs and 7 bounded (depths in `doc/formal.rst`), 228 s; new in this release: a MAC in at most one way of the node table, a sweep visit for every tick, the PPS gate only in LOCKED and HOLDOVER, LOCKED kept through one missed round, and the duplicate-table proofs with the interlink requester | `make formal` |
| Mutants | each killed or proved equivalent, at most two waived | 58 rows (30 in control logic, 28 in data), of which 14 drawn in this release over the servo, supervision, the duplicate table's interlink and skew rules, the trailer and the mode rules: 49 killed, 8 proved equivalent, 1 waived (M38, below) | `make mutants`, `make mutants-equiv` |
| Murphi models of the duplicate table with the interlink requester | no error, each under 5 minutes | no error: message model 16,050,000 states in 160 s (8 threads); pipeline model 4,203,480 states in 1,166 s of wall time on a heavily loaded machine, on about one core (not shown under 5 minutes, below) | `make model` |
| Slack at 312.5 MHz, slow corner, the top and the release-3 units | at least 0 ps by all three measures of `syn/README.rst` | the top meets: 129 ps netlist and register path, 7 ps layout estimate; `tm_servo` 104 / 435 / 16 ps, `tm_supervision` 186 / 1,240 / 94 ps; the release-2 units not changed since were not synthesized again | `make synth-tm_hsr_engine`, `make synth-<unit>` |
| Layout of the units, WC and BC corners (release 2 RTL) | every net routed, no DRC, no negative setup or hold | all pass; the release-2 units `tm_tc_edit` (WC setup +376 ps, hold +13 ps) and `tm_pdelay` (+201 ps, +29 ps) and the nine units that changed since release 1.0 laid out again; the duplicate table and the 512-cell switch from release 1.0 | `make pnr`, `make pnr-large-tm_dup_table`, `make pnr-large-tm_switch` |
| Layout of the top at a 512-cell buffer (release 2 RTL) | as above | passes: every net routed, no DRC violation, WC setup +317 ps and hold +30 ps, BC setup +449 ps and hold +16 ps, 348,678 cells, from the RTL before its last two changes (below) | `make pnr-large-tm_hsr_engine` |
| Routed netlists against the RTL | equivalent | every layout of the two rows above equivalent | `make netlist-equiv`, `make netlist-equiv-large` |
| Synthesized full-size top on the simulator (release 2 RTL) | passes `top_smoke`, control outputs known after reset from X | 3 of 3 tests pass, every control output known, `pps_out` among them | `make netlist-sim` |
| CI time on the 8-core developer machine | about 30 minutes | 45.9 minutes (2,755 s), over the target (below) | `.ci/run` |

`syn/README.rst` gives the synthesis results of every unit, `syn/pnr/README.rst`
the layout results, `doc/top.rst` the latency of each step and
`doc/design_review.rst` the review findings of this release with their tests.
The build folder of `make test` keeps the figures above in
`test/top_tc/tc_accuracy.txt`, `test/top_pdelay/delay_accuracy.txt`,
`test/top_thesis/thesis_results.txt` and `test/top_targets/*.txt`.

## Known issues

No item in this list corrupts a frame or hangs the block, so none is held
to stop the release. The sequence-order item can make the copy sent by the
second ring port stale at a receiver when more than 64 frames of the same
source overtake it there, so that copy then protects nothing.

| Item | Reason |
|---|---|
| Sequence order at the second ring port | a new-tag frame takes its number when the first ring egress commits to it, so numbers rise at that port, but the other port sends the frame in its own queue order; `top_forwarding.test_numbers_rise_past_top_class` fails on it (numbers 27 then 26 on ring A) |
| Host two-step master | a redundant host Sync leaves both ring ports with one Follow_Up, whose preciseOriginTimestamp can fit only one of the two egress times; sending each port its own pair needs a redundant frame limited to its port mask (design review S6) |
| Syncs from the interlink | they leave the ring ports without their residence in the node, because the interlink carries no ingress stamp (design review S7) |
| HSR-tagged peer-delay frames | a frame to 01-80-C2-00-00-0E with an HSR tag is forwarded around the ring like any HSR frame and not answered (design review S8) |
| Residence-table key | sourcePortIdentity is compared through a 16-bit CRC, so two masters of one domain with equal CRC and sequenceId within the table age can take each other's entries (interface specification, section 3.9) |
| Runts on ring ports | a runt of 32 to 59 bytes is looked up before its length is known, so its failed fate puts it in the suppression list, and an intact copy of the same number on the same port within `SUPPRESS_AGE` is not forwarded |
| Short PTP frames at the editor | a Sync, Follow_Up or local frame shorter than 60 bytes may leave unedited when the next frame enters the editor before its add; such a frame is stomped, and a frame that ends inside its correctionField fills no residence entry |
| Chained bypass and the MAC gap | a ring frame is kept on the bypass behind the frame ahead only while the transmit MAC's last gap was 8 cycles or less; the rule relies on the MAC's fixed 12-byte gap, and a MAC whose gap grew past 8 cycles during a chain could overflow the head FIFO |
| Early PTP decisions | with a Follow_Up decided 1 cycle after its first beat, which `tm_fwd` never does because it waits for the sequenceId, the switch's admission answered in 6 cycles against the 5 its checker allows (seen in a switch-bench sweep, not in a test) |
| Local frames below strict classes | a fault that ranks local frames below every strict class passes the switch suite and is caught only by the formal proof `egress_local` |
| Peer-delay abandonment | the 2^20-cycle abandonment of a response is tested in the unit bench only, because the whole block would take several minutes to simulate it |
| Peer-delay ring inputs | the transparent-clock and peer-delay suites send every Start in lane 0, so the 0.8 ns lane offsets of the timestamps are exercised only by the MAC suites |
| Mutant M38 | waived: the flag it leaves set is cleared before it is read, but the equivalence proof of the whole engine left two partitions with free handshake inputs (`dv/mutants/README.rst`) |
| Receive MAC latency | 6 cycles against the 4 of the latency budget, because the XGMII inputs are registered for timing; the end-to-end figures above include it |
| Thin synthesis margins | the full top meets by 129 ps (netlist and register path) but only 7 ps by the layout estimate, on the switch's admission pair select; figures moved by up to 100 ps between runs as other units changed. The PHC seconds loop no longer limits the top, because a step's seconds are added one cycle ahead, which requires a step to follow a set or a step by at least two cycles (asserted; the register block and the servo keep it) |
| Layout of release 3 | `make pnr`, `make netlist-equiv` and `make netlist-sim` were not run on the release-3 RTL: `tm_servo`, `tm_supervision` and the changed units are not laid out, and the top at a reduced size was last laid out from release-2 RTL |
| Murphi pipeline model | with the interlink requester the pipeline model took 1,166 s of wall time on a heavily loaded machine, while holding about one core; it was not run again on an idle machine, so its five-minute limit is not shown. The message model ran in 160 s |
| Servo model | the fixed-point model uses Python's exact integers instead of NumPy, because samples need up to 96 bits before they are reduced |
| Servo sources | PPS samples close no round while a ring source is enabled but silent, so a good PPS does not keep the clock out of HOLDOVER when both ring directions stop; the whole seconds of an offset come from ring A whenever it takes part, so when A and B disagree on whole seconds the PPS, which measures phase only, cannot tell which is right; a one-step Sync stamped before a step but complete after it is dropped by the servo's quiet time after a step, which the specification does not state |
| PPS samples and the capture FIFO | the servo takes a `pps_in` capture as it enters its FIFO, so an edge lost to a full FIFO gives no sample; firmware must keep draining that FIFO while the PPS source is enabled |
| DANP at the minimum frame size | a LAN frame's lookup waits for its end and for the previous frame's fate; it passes at line rate with verdicts 4 to 12 cycles after the request, but verdicts held at 12 to 17 cycles by other requesters overflow the four frame slots of the decision (seen in the unit bench) |
| One interlink deferral at a time | while an interlink frame waits on a ring copy in flight, later interlink frames are held off at the fabric, so in QuadBox mode with frequent collisions the interlink can lose up to half its rate |
| Learning under load | a learn that meets the node table busy is dropped; at minimum supervision frames on both ports with interlink learning at full rate, 300 of 560 learns were dropped (counted in `LEARN_DROP`), while no supervision update was lost |
| Supervision details | the proxy walker is cut short by the next own frame when `SUP_INTERVAL` is below about 1,000 cycles; a `SUP_UNIT` write does not restart the unit counter; a supervision frame started before a mode change leaves with the old TLV type |
| HSR-PRP RedBox NetId | `PRP_CFG` resets with NetId 0, which is also the NetId of every tag a DANH node sends, so a RedBox left at reset values delivers no ring frame to its LAN; firmware must set NetId 1 to 7 |
| Ring and interlink LOOKUP order | when a RedBox's interlink trailer frame ends a few cycles after the Start of a ring copy of the same number, the interlink copy is judged first; both orders deliver once, but `top_redbox_pair.test_swapped_lan_identifiers` expects the ring copy first and fails (known issue of the test's model) |
| A/B judgement order one cycle apart | copies of one number arriving on B one cycle before A may be judged A first, which moves one count between the ports' `UNIQUE` and `DUPLICATE`; `top_redbox_pair.test_top_class_behind_saturation` fails on the counters while every frame and the latency are right |
| Layout of the top | laid out from the RTL before the counter words were written from a register at s2 and before the last residence-table change; the full-size top synthesizes with that change, but the 512-cell top was not laid out again after two attempts. At 2,048 cells the switch keeps two `fakeregfile_64x64` macros with one pin edge each, which may meet the router problem that the counter register file met in release 1.0 |
| Counter storage | the counter words now sit in two 64-word banks built from flip-flops, which routes but doubles `tm_host_regs` to about 65,000 cells |
| Layout port constraints | each unit's minimum port delays follow its own clock tree, which assumes that the chip's tree keeps neighbouring units within about 14 ps at the fast corner (`syn/pnr/README.rst`) |
| Reduced-size switch | at 512 cells the per-cell state array is below the RAM wrapper's macro threshold and is built from registers, so that layout lacks the two `fakeregfile_64x64` of the full switch |
| Proof depths | the egress progress, local-frame, PPS, delivery-once and buffer conservation proofs are bounded and run on small environments, which `doc/formal.rst` lists; the residence-table proof assumes the egress's commit rules |
| CI time | `.ci/run` took 45.9 minutes against the target of about 30, because every suite runs twice (simulator and coverage) and the release-3 top suites are long; the switch suite alone took 9.5 minutes in the test run |
| Suite run time | the duplicate-table, `top_load`, `pdelay` and `top_pdelay` suites take 2 to 4 minutes each, and the release-3 top suites (`top_danp`, `top_modes`, `top_servo`, `top_supervision` and the two pair suites) 4 to 10 minutes each on a loaded machine, over the one-minute guide per suite |
