// =============================================================================
// tm_fwd.v : per-frame forwarding decision
// =============================================================================
`include "tm_defs.vh"

module tm_fwd (
    input  wire                              clk,
    input  wire                              rst,

    // configuration
    input  wire [`TM_MODE_W-1:0]             cfg_mode,
    input  wire [`TM_NPORT-1:0]              cfg_port_enable,
    input  wire [47:0]                       cfg_own_mac,
    input  wire [4*49-1:0]                   cfg_host_addr,
    input  wire [4*27-1:0]                   cfg_pcp_map,
    input  wire [`TM_CLASS_W-1:0]            cfg_ptp_class,
    input  wire [`TM_CLASS_W-1:0]            cfg_sup_class,

    // parsed headers: 0 ring A, 1 ring B, 2 interlink
    input  wire [2:0]                        hdr_valid,
    input  wire [3*`TM_HDR_W-1:0]            hdr,
    input  wire [2:0]                        ptp_valid,
    input  wire [3*16-1:0]                   ptp_seq_id,
    input  wire [2:0]                        end_valid,
    input  wire [3*`TM_STAT_W-1:0]           end_status,
    input  wire [3*`TM_LEN_W-1:0]            end_len,

    // host ingress: sideband at the first beat, end at the last
    input  wire                              host_start,
    input  wire [`TM_HTX_W-1:0]              host_side,
    input  wire                              host_end_valid,
    input  wire [`TM_STAT_W-1:0]             host_end_status,
    input  wire [`TM_LEN_W-1:0]              host_end_len,

    // decisions to the buffer, one per ingress frame, in frame order per port
    output wire [`TM_NPORT-1:0]              dec_valid,
    output wire [`TM_NPORT*`TM_DESC_W-1:0]   dec_desc,
    input  wire [`TM_NPORT-1:0]              adm_valid,
    input  wire [`TM_NPORT*`TM_NPORT-1:0]    adm_drop,

    // settlement of held interlink copies, ordered after the decisions they settle
    output wire                              settle_valid,
    output wire [`TM_PORT_W-1:0]             settle_port,
    output wire [`TM_GEN_W-1:0]              settle_gen,
    output wire                              settle_ok,

    // sequence numbers taken by the first ring egress to commit a new-tag frame
    input  wire                              seq_take,
    input  wire [47:0]                       seq_take_src,
    output wire [15:0]                       seq_next,

    // duplicate table
    output wire [`TM_NREQ-1:0]               lk_valid,
    input  wire [`TM_NREQ-1:0]               lk_ready,
    output wire [`TM_NREQ*48-1:0]            lk_src,
    output wire [`TM_NREQ*16-1:0]            lk_seq,
    input  wire [`TM_NREQ-1:0]               vd_valid,
    input  wire [`TM_NREQ*`TM_VD_W-1:0]      vd_code,
    input  wire [`TM_NREQ-1:0]               vd_forward,
    input  wire [`TM_NREQ*`TM_GEN_W-1:0]     vd_gen,
    input  wire [`TM_NREQ*`TM_PORT_W-1:0]    vd_wait_port,
    input  wire [`TM_NREQ*`TM_GEN_W-1:0]     vd_wait_gen,
    output wire [`TM_NREQ-1:0]               fate_valid,
    output wire [`TM_NREQ-1:0]               fate_ok,
    input  wire                              dt_settle_valid,
    input  wire [`TM_PORT_W-1:0]             dt_settle_port,
    input  wire [`TM_GEN_W-1:0]              dt_settle_gen,
    input  wire                              dt_settle_ok,
    output wire                              mk_valid,
    input  wire                              mk_ready,
    output wire [47:0]                       mk_src,
    output wire [15:0]                       mk_seq,

    // counter events per ingress port
    output wire [`TM_NPORT-1:0]              ev_unique,
    output wire [`TM_NPORT-1:0]              ev_duplicate,
    output wire [`TM_NPORT-1:0]              ev_stale,
    output wire [`TM_NPORT-1:0]              ev_untagged,
    output wire [`TM_NPORT-1:0]              ev_own,
    output wire [`TM_NPORT-1:0]              ev_wrong_lan,
    output wire [`TM_NPORT-1:0]              ev_suppressed
);

endmodule
