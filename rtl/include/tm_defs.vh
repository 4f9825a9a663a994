// =============================================================================
// tm_defs.vh : shared widths, codes and record layouts
// =============================================================================
`ifndef TM_DEFS_VH
`define TM_DEFS_VH

// -----------------------------------------------------------------------------
// Internal frame stream
// -----------------------------------------------------------------------------
// Frame byte 0 sits in data[7:0] of the first beat. keep is all ones except on
// the last beat, where it is contiguous from lane 0. No preamble and no FCS.
`define TM_DATA_W           32
`define TM_KEEP_W           4
`define TM_LEN_W            14

// end status, valid on the last beat
`define TM_STAT_W           5
`define TM_STAT_FCS         0
`define TM_STAT_RUNT        1
`define TM_STAT_OVERSIZE    2
`define TM_STAT_XGMII       3
`define TM_STAT_TRUNC       4

// -----------------------------------------------------------------------------
// Ports
// -----------------------------------------------------------------------------
`define TM_NPORT            4
`define TM_PORT_W           2
`define TM_PORT_A           2'd0
`define TM_PORT_B           2'd1
`define TM_PORT_IL          2'd2
`define TM_PORT_HOST        2'd3

// destination masks use the port number as bit index
`define TM_DEST_A           0
`define TM_DEST_B           1
`define TM_DEST_IL          2
`define TM_DEST_HOST        3

// -----------------------------------------------------------------------------
// Time
// -----------------------------------------------------------------------------
// PHC time bus {seconds, nanoseconds, 2^-16 ns}
`define TM_TIME_W           96
`define TM_TIME_SEC         95:48
`define TM_TIME_NS          47:16
`define TM_TIME_FRAC        15:0

// free-running time {nanoseconds modulo 2^48, 2^-16 ns}, never set or stepped
`define TM_RAW_W            64
`define TM_RAW_NS           63:16
`define TM_RAW_FRAC         15:0

// PHY latency and asymmetry registers: nanoseconds in 16.16 fixed point
`define TM_LAT_W            32

// -----------------------------------------------------------------------------
// Parsed header (tm_parser to tm_fwd)
// -----------------------------------------------------------------------------
`define TM_HDR_DA           47:0
`define TM_HDR_SA           95:48
`define TM_HDR_VLAN         96
`define TM_HDR_PCP          99:97
`define TM_HDR_VID          111:100
`define TM_HDR_HSR          112
`define TM_HDR_PATH         116:113
`define TM_HDR_SIZE         128:117
`define TM_HDR_SEQ          144:129
`define TM_HDR_ETYPE        160:145
`define TM_HDR_PTP          161
`define TM_HDR_PTP_TYPE     165:162
`define TM_HDR_PTP_DOMAIN   173:166
`define TM_HDR_TWO_STEP     174
`define TM_HDR_SUP          175
`define TM_HDR_PDELAY       176
`define TM_HDR_SHORT        177
`define TM_HDR_W            178

// EtherTypes and addresses
`define TM_ETYPE_VLAN       16'h8100
`define TM_ETYPE_HSR        16'h892F
`define TM_ETYPE_PRP_SUP    16'h88FB
`define TM_ETYPE_PTP        16'h88F7
`define TM_MAC_PDELAY       48'h0180C200000E
`define TM_HSR_TAG_BYTES    6
`define TM_VLAN_TAG_BYTES   4

// PRP redundancy control trailer found at the frame's end (tm_parser, with
// the end status): valid when suffix and size both match
`define TM_RCT_VALID        0
`define TM_RCT_SUFFIX       1
`define TM_RCT_LAN          5:2
`define TM_RCT_SEQ          21:6
`define TM_RCT_SIZE         33:22
`define TM_RCT_W            34
`define TM_RCT_BYTES        6
`define TM_RCT_LAN_A        4'hA
`define TM_RCT_LAN_B        4'hB

// -----------------------------------------------------------------------------
// Duplicate-discard verdicts (tm_dup_table to tm_fwd)
// -----------------------------------------------------------------------------
`define TM_VD_W             2
`define TM_VD_NEW           2'd0
`define TM_VD_DUP           2'd1
`define TM_VD_STALE         2'd2
`define TM_VD_DEFER         2'd3
`define TM_GEN_W            4
`define TM_NREQ             3
`define TM_IL_DEFER         4

// -----------------------------------------------------------------------------
// Frame descriptor (decision to egress)
// -----------------------------------------------------------------------------
`define TM_DESC_INGRESS     1:0
`define TM_DESC_CLASS       4:2
`define TM_DESC_DEST        8:5
`define TM_DESC_HSR_IN      9
`define TM_DESC_VLAN_IN     10
`define TM_DESC_TAG_NEW     11
`define TM_DESC_SEQ_NEW     12
`define TM_DESC_SEQ         28:13
`define TM_DESC_PTP         29
`define TM_DESC_SUP         30
`define TM_DESC_META        31
`define TM_DESC_HOLD        32
`define TM_DESC_HOLD_PORT   34:33
`define TM_DESC_HOLD_GEN    38:35
`define TM_DESC_HOST_TAG    46:39
`define TM_DESC_TS_REQ      47
`define TM_DESC_RAW         48
`define TM_DESC_PTP_TYPE    52:49
`define TM_DESC_PTP_DOMAIN  60:53
`define TM_DESC_TWO_STEP    61
`define TM_DESC_PTP_SEQ     77:62
`define TM_DESC_LEN         91:78
`define TM_DESC_PATH        95:92
`define TM_DESC_PTP_SRC     111:96
`define TM_DESC_RCT         112
`define TM_DESC_DEC_W       113

// set by the ring egress at its commit, never stored with the frame
`define TM_DESC_TC_OP       115:113
`define TM_DESC_TC_IDX      118:116
`define TM_DESC_LOCAL       119
`define TM_DESC_W           120

// transparent-clock edits at a ring egress
`define TM_TC_OP_W          3
`define TM_TC_NONE          3'd0
`define TM_TC_SYNC1         3'd1
`define TM_TC_SYNC2         3'd2
`define TM_TC_FOLLOW        3'd3
`define TM_TC_LOCAL         3'd4
`define TM_TC_IDX_W         3
`define TM_TC_ENTRIES       8
`define TM_TC_KEY_W         40
`define TM_TC_KEY_DOMAIN    39:32
`define TM_TC_KEY_SEQ       31:16
`define TM_TC_KEY_SRC       15:0
`define TM_TC_DELTA_W       64

// PTP message types
`define TM_PTP_SYNC         4'h0
`define TM_PTP_PDELAY_REQ   4'h2
`define TM_PTP_PDELAY_RESP  4'h3
`define TM_PTP_FOLLOW_UP    4'h8
`define TM_PTP_PDELAY_FU    4'hA

// transmit MAC timestamp tag {local, ts_request, tag}
`define TM_MAC_TAG_W        10
`define TM_MAC_TAG_LOCAL    9
`define TM_MAC_TAG_REQ      8
`define TM_MAC_TAG_ID       7:0

// ingress timestamp prefix in the first cell: {time, raw, 0 pad}
`define TM_META_BYTES       20

// -----------------------------------------------------------------------------
// Buffer geometry
// -----------------------------------------------------------------------------
// The cell count is a build option (256, 512 or 2048 cells, banks of 256).
// TM_CELL_W must be its base-2 logarithm.
`define TM_CELL_BYTES       64
`ifndef TM_NCELL
`define TM_NCELL            2048
`endif
`ifndef TM_CELL_W
`define TM_CELL_W           11
`endif
`define TM_NCLASS           8
`define TM_CLASS_W          3

// Reset reservation of class 7 at each egress. The 256-cell build reserves
// 26 cells instead of 52, because four reservations of 52 would leave the
// reset pool below the precharge of an interlink frame for both ring ports.
`define TM_TOP_RESERVE      ((`TM_NCELL < 512) ? 26 : 52)

// -----------------------------------------------------------------------------
// Host sideband on the AXI4-Stream ports (first beat)
// -----------------------------------------------------------------------------
// bit 0 start of frame (first beat), bit 1 bad frame (last beat)
`define TM_TUSER_SOF        0
`define TM_TUSER_BAD        1
`define TM_IL_TUSER_W       2

// s_host_tuser
`define TM_HTX_MASK         5:2
`define TM_HTX_CLASS        8:6
`define TM_HTX_REDUNDANT    9
`define TM_HTX_TS_REQ       10
`define TM_HTX_TAG          18:11
`define TM_HTX_W            19

// m_host_tuser
`define TM_HRX_PORT         3:2
`define TM_HRX_KIND         7:4
`define TM_HRX_TS           103:8
`define TM_HRX_W            104

// frame kinds on m_host_tuser
`define TM_KIND_OTHER       4'd0
`define TM_KIND_PTP         4'd1
`define TM_KIND_PDELAY      4'd2
`define TM_KIND_SUP         4'd3

// -----------------------------------------------------------------------------
// Operating modes
// -----------------------------------------------------------------------------
`define TM_MODE_W           3
`define TM_MODE_DANH        3'd0
`define TM_MODE_DANP        3'd1
`define TM_MODE_REDBOX_SAN  3'd2
`define TM_MODE_REDBOX_PRP  3'd3
`define TM_MODE_QUADBOX     3'd4

// -----------------------------------------------------------------------------
// Unit register bus (tm_host_regs to the units that decode their own region)
// -----------------------------------------------------------------------------
// Writes arrive as one-cycle strobes with address, data and byte strobes. A
// read offers rd_addr in the cycle rd_valid is high; the unit answers in the
// same cycle with rd_hit and rd_data, and may treat rd_valid as the read's
// side-effect strobe.
`define TM_REGION_SERVO     8'h08
`define TM_REGION_SUP       8'h09

// -----------------------------------------------------------------------------
// Servo and clock states
// -----------------------------------------------------------------------------
`define TM_SERVO_STATE_W    3
`define TM_SERVO_FREE_RUN   3'd0
`define TM_SERVO_LOCKING    3'd1
`define TM_SERVO_LOCKED     3'd2
`define TM_SERVO_HOLDOVER   3'd3
`define TM_SERVO_UNSYNC     3'd4

// PPS gate codes of CLOCK_STATE
`define TM_CLOCK_UNSYNC     2'd0
`define TM_CLOCK_LOCKED     2'd1
`define TM_CLOCK_HOLDOVER   2'd2
`define TM_CLOCK_EXPIRED    2'd3

`endif
