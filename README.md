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
                            v                       v
                  +-------------------------------------------+
                  | tm_switch: 128 KiB cell buffer, queues,   |
                  | admission, four egress schedulers, bypass |
                  +-------------------------------------------+
                      |A           |B           |IL          |host
                tm_frame_edit  tm_frame_edit  tm_frame_edit  tm_frame_edit
                      |            |            |            |
                 tm_mac_tx A   tm_mac_tx B  tm_axis_tx IL  tm_axis_tx H
                      |            |            |            |
                 xgmii_a_tx    xgmii_b_tx      m_il        m_host

 tm_phc -> PTP time and free-running time -> MACs, registers
 tm_host_regs <-> s_axil; configuration to and counter events from every unit
```

## Features

The first release is an HSR DANH node. The table lists what is built.

| Feature | State |
|---|---|
| Ring MAC receive: Start and Terminate in any lane, FCS check and strip, runt, oversize, SFD timestamp with PHY-latency correction | built |
| Ring MAC transmit: lane-0 Start, 12-byte minimum gap, padding, FCS regenerate or stomp, egress timestamp | built |
| PHC time base: 48-bit seconds, 32-bit nanoseconds, 32-bit fraction, addend trim, set, step, free-running time for residence | built |
| Parser: VLAN, HSR tag, PTP, supervision, peer delay within 32 bytes, PTP sequenceId by byte 56 | built, checked against tshark |
| Duplicate discard: 1,024 sources, two hashed banks of 256 x 4 ways, 16-entry stash, 64-number window, COMMIT after a good FCS, suppression list, local flag for own numbers, aging | built, model-checked in Murphi |
| DANH forwarding: own-frame removal, suppression, delivery once to the interlink, PTP and supervision copies to the host, tagging with one sequence number for both ring copies | built |
| Shared 128 KiB buffer, eight classes per egress, strict priority over DRR, cut-through bypass, counted tail drop, interlink and host held off by `tready` | built |
| HSR tag insert and strip | built |
| AXI4-Stream interlink and host adapters, AXI4-Lite registers, 48-bit counters, interrupts, transmit timestamp FIFO, C register header | built |
| Transparent clock, peer delay, PPS output and event capture | next release (`pps_out` is held low) |
| PRP, RedBox and QuadBox modes, supervision frames, servo, holdover, time-source voting | later release |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, one file list `rtl/<top>.f` per build, shared definitions in `rtl/include/tm_defs.vh` |
| `dv/` | cocotb suites (`dv/tests/<suite>`), transaction-level models (`dv/model`), bound checkers (`dv/checkers`), Murphi models (`dv/murphi`), mutant table and scripts (`dv/mutants`) |
| `doc/` | interface specification, architecture, design review and one datasheet per unit |
| `sw/include/` | C register header `tm_hsr_regs.h` |
| `syn/` | timing constraints and the synthesis set-up and results |
| `tools/` | wrappers of the team's simulator and synthesis tools, their versions and the steps they run |

## Build and test

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on each build), `make test`
(the model self-tests with pytest and every cocotb suite on the simulator,
from a random two-state initial state with assertions on), `make elab` (the
synthesis reader refuses latches, loops and undriven or multiply driven nets)
and `make mutants` (one-line faults of each unit whose suite passed). `.ci/run`
installs the Debian and Python packages and then runs `make ci`. The Python
packages are listed in `dv/requirements.txt`.

Other targets run outside CI: `make model` (Murphi models with rumur),
`make synth` (synthesis of every unit at the ASAP7 slow corner) and
`make mutants-equiv` (equivalence proofs of surviving mutants). The tools and
their versions are listed in `tools/README.rst`.

## Measured results

Each figure below was measured by the make target named beside it, on the
simulator or, for timing, by synthesis at the ASAP7 slow corner.

| Figure | Requirement or budget | Measured | Make target |
|---|---|---|---|
| Cut-through latency ring to ring, idle egress, 64 to 1,522 bytes | at most 48 cycles | 26 cycles (83.2 ns) | `make test-top_targets` |
| Cut-through latency ring to interlink, idle egress, 64 to 1,522 bytes | at most 48 cycles | 34 cycles (108.8 ns) | `make test-top_targets` |
| Top-class frame behind saturating lower-class traffic | at most 48 + 386 cycles | 412 cycles worst seen | `make test-top_targets` |
| Loss at line rate on all three ports, A/B skew up to 64 frames | no loss | none lost with 64, 65 and 1,522-byte frames, skew up to 64 and the interlink offered at full rate | `make test-top_targets` |
| Receive MAC, Start on the pins to first stream beat | 4 cycles budgeted | 5 cycles | `make test-mac_rx` |
| Duplicate table, request to verdict | at most 14 cycles | at most 13 cycles | `make test-dup_table` |
| Initialization after reset | at most 4,096 cycles | 2,049 cycles | `make test-switch` |
| Unit and top-level tests | all pass | all pass but the one listed below | `make test` |
| Murphi models of the duplicate table | no error, each under 5 minutes | no error: protocol 8,732,717 states in 40 s, pipeline 3,862,545 states in 122 s (8 threads) | `make model` |
| Mutants | 30 drawn, each killed or proved equivalent | 25 killed, 5 proved equivalent | `make mutants`, `make mutants-equiv` |
| Slack at 312.5 MHz, slow corner, every unit but the switch | at least 0 ps | 71 ps or more | `make synth` |
| Slack at 312.5 MHz, slow corner, switch and top | at least 0 ps | -183 ps (switch), -277 ps (top) | `make synth` |

`syn/README.rst` gives the synthesis results of every unit, and
`doc/top.rst` the latency of each step.

## Known issues

| Item | Reason |
|---|---|
| Switch timing | the admission occupancy path misses 3.2 ns at the slow corner by 183 ps in the switch and 277 ps in the top (best figures after two rounds of restructuring), while the layout estimate meets it |
| `top_registers.test_tail_drop_small_limit` | fails: ring frames are charged at admission as maximum frames because the decision does not take the length from the HSR tag's LSDU size |
| Host frame admission | the switch does not see a host frame's class, so it holds host frames off like interlink frames, against every class of the egresses they may reach |
| Sequence order at the second ring port | a new-tag frame takes its number when the first ring egress commits to it, so numbers rise at that port, but the other port sends the frame in its own queue order |
| Runts on ring ports | a runt of 32 to 59 bytes is looked up before its length is known, so its failed fate puts it in the suppression list, and an intact copy of the same number on the same port within `SUPPRESS_AGE` is not forwarded |
| Receive MAC latency | 5 cycles against the 4 of the latency budget, taken from the interlink path's margin |
| Suite run time | the duplicate-table suite takes about 3 minutes, over the one-minute guide per suite |
| Not yet run | line and branch coverage, formal proofs, place and route, and equivalence of netlists belong to later landings |
| `pps_out` | held low until the clock features of the next release |
