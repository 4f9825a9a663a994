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
| Ring MAC receive: Start and Terminate in any lane, FCS check and strip, runt, oversize, SFD timestamp with PHY-latency correction | built, unit tests pass |
| Ring MAC transmit: lane-0 Start, 12-byte minimum gap, padding, FCS regenerate or stomp, egress timestamp | built, unit tests pass |
| PHC time base: 48-bit seconds, 32-bit nanoseconds, 32-bit fraction, addend trim, set, step, free-running time | built, unit tests pass |
| Parser: VLAN, HSR tag, PTP, supervision, peer delay within 32 bytes, PTP sequenceId by byte 56 | built, unit tests pass against tshark |
| DANH forwarding decision, sequence numbers, counter events | built, unit tests pass |
| Duplicate discard for 1,024 sources | model-checked in part, RTL in progress (see known issues) |
| Shared 128 KiB buffer, eight classes per egress, strict priority over DRR, cut-through bypass, tail drop | built, unit tests pass |
| HSR tag insert and strip | built, unit tests pass |
| AXI4-Stream interlink and host adapters, AXI4-Lite registers, 48-bit counters, interrupts, transmit timestamp FIFO | built, unit tests pass |
| Transparent clock, peer delay, PPS and event capture | later release |
| PRP, RedBox and QuadBox modes, supervision, servo, holdover, voting | later release |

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

Each figure below was measured by the make target named beside it.

| Figure | Requirement or budget | Measured | Make target |
|---|---|---|---|
| Receive MAC, Start on the pins to first stream beat | 4 cycles budgeted | 5 cycles | `make test-mac_rx` |
| Transmit MAC, first beat offered to Start on the pins | | 1 cycle | `make test-mac_tx` |
| Back-to-back 64-byte frames out of the transmit MAC | | one every 21 cycles | `make test-mac_tx` |
| Switch, decision to first beat, ring-to-ring bypass | | 2 cycles | `make test-switch` |
| Switch, decision to first beat, ring to interlink | | 5 to 12 cycles | `make test-switch` |
| Buffer initialization after reset | 4,096 cycles | 2,049 cycles | `make test-switch` |
| Mutants drawn so far, killed or proved equivalent | 30 | 19 of 19 | `make mutants`, `make mutants-equiv` |

The slow-corner synthesis results of each unit are in `syn/README.rst`
(`make synth`).

## Known issues

| Item | Reason |
|---|---|
| Duplicate table RTL | not yet written, its unit tests are listed in `dv/known_issues.txt` |
| Top level | not yet a shipped build, because it needs the duplicate table |
| Cut-through latency and line-rate targets | not yet measured at the top level |
| Receive MAC latency | 5 cycles against the 4 of the latency budget, taken from the interlink path's margin |
| `pps_out` | held low until the clock features of the next release |
