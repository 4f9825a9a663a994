// =============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// RAM wrappers: macro columns past WIDTH are padding and their read bits are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tm_ram_*.v" -match "*'rd_sel'*"

// AXI4-Stream egress adapter: the descriptor is a shared record of which only the
// ingress port and frame-kind bits are read, and the interlink instance has no sideband
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_axis_tx.v" -match "*'s_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_axis_tx.v" -match "*'s_ts'*"

// AXI4-Stream ingress adapter: only the class field of the head beat's sideband leaves
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_axis_rx.v" -match "*'head_side'*"

// AXI4-Stream ingress adapter: bit 3 of a host frame's port mask is ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_axis_rx.v" -match "*'beat_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_axis_rx.v" -match "*'head_mask'*"

// AXI4-Lite slave: registers are word aligned and the byte offset of an address is ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_host_regs.v" -match "*'s_axil_awaddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/tm_host_regs.v" -match "*'s_axil_araddr'*"

// Ring port: the transmit MAC reads only the timestamp tag of the egress descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/tm_ring_port.v" -match "*'tx_desc'*"

// Switch: the interlink and host ingress and egress instances leave open the
// bypass, hold, sequence and local-frame connections that only ring ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_switch.v" -match "*_x'*"

// Switch egress: the transparent-clock rules read only the PTP fields of a descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_egress_tc.v" -match "*'desc'*"

// Switch head FIFO: the bypass port reads data, keep, end and status of a stored beat
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_head_fifo.v" -match "*'b_beat'*"

// Switch admission: arriving ring decisions are read for their hold fields only,
// the cell count takes bits 12:6 of the rounded length, and the host egress is
// never a target of a precharge
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_admit.v" -match "*'ring_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_admit.v" -match "*'ring_dest'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_admit.v" -match "*'rest'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_admit.v" -match "*'cfg_port_enable'*"

// Switch admission: each arriving decision is read for its length here, to form
// its cell count before the pick
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/tm_admit.v" -match "*'arriving'*"

// Peer delay: every difference is taken in free-running time, so the PTP time of
// an egress report is not read, and t2 is cut to whole nanoseconds
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdelay/tm_pdelay.v" -match "*'ts_time'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdelay/tm_pdelay_rx.v" -match "*'s_ts'*"

// Peer-delay arithmetic: the upper sums of the carry-select adder hold their
// carry in a low bit that is dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/pdelay/tm_pdelay_math.v" -match "*'sum_high*'*"

// Servo: a PPS capture votes on phase within the second, so its seconds are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/servo/tm_servo.v" -match "*'pps_cap_time'*"
