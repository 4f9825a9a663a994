// =============================================================================
// tm_fwd.v : per-frame forwarding decision
// =============================================================================
`include "tm_defs.vh"

module tm_fwd (
    input wire clk,
    input wire rst,

    // configuration
    input wire [ `TM_MODE_W-1:0] cfg_mode,
    input wire [            2:0] cfg_netid,
    input wire                   cfg_redbox_lan,
    input wire [  `TM_NPORT-1:0] cfg_port_enable,
    input wire [           47:0] cfg_own_mac,
    input wire [       4*49-1:0] cfg_host_addr,
    input wire [       4*27-1:0] cfg_pcp_map,
    input wire [`TM_CLASS_W-1:0] cfg_ptp_class,
    input wire [`TM_CLASS_W-1:0] cfg_sup_class,

    // MAX_LEN of the frame on each ring stream, taken by its MAC at the Start
    input wire [2*`TM_LEN_W-1:0] frame_max_len,

    // parsed headers: 0 ring A, 1 ring B, 2 interlink
    input wire [             2:0] hdr_valid,
    input wire [ 3*`TM_HDR_W-1:0] hdr,
    input wire [             2:0] ptp_valid,
    input wire [        3*16-1:0] ptp_seq_id,
    input wire [        3*16-1:0] ptp_src_crc,
    input wire [             2:0] end_valid,
    input wire [3*`TM_STAT_W-1:0] end_status,
    input wire [ 3*`TM_LEN_W-1:0] end_len,
    input wire [ 3*`TM_RCT_W-1:0] end_rct,

    // host ingress: beats as the switch takes them, sideband after the first
    // beat, end after the last
    input wire                  host_beat,
    input wire                  host_beat_sof,
    input wire [`TM_DATA_W-1:0] host_data,
    input wire                  host_start,
    input wire [ `TM_HTX_W-1:0] host_side,
    input wire                  host_end_valid,
    input wire [`TM_STAT_W-1:0] host_end_status,
    input wire [ `TM_LEN_W-1:0] host_end_len,

    // decisions to the buffer, one per ingress frame, in frame order per port
    output wire [           `TM_NPORT-1:0] dec_valid,
    output wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc,
    input  wire [           `TM_NPORT-1:0] adm_valid,
    input  wire [ `TM_NPORT*`TM_NPORT-1:0] adm_drop,

    // charge reports of the ring writers, one per decision, in order
    input wire [1:0] charge_valid,
    input wire [1:0] charge_cut,

    // settlement of held interlink copies, ordered after the decisions they settle
    output wire                  settle_valid,
    output wire [`TM_PORT_W-1:0] settle_port,
    output wire [ `TM_GEN_W-1:0] settle_gen,
    output wire                  settle_ok,

    // sequence numbers taken by the first ring egress to commit a new-tag frame
    input  wire        seq_take,
    input  wire [47:0] seq_take_src,
    output wire [15:0] seq_next,

    // duplicate table
    output wire [           `TM_NREQ-1:0] lk_valid,
    input  wire [           `TM_NREQ-1:0] lk_ready,
    output wire [        `TM_NREQ*48-1:0] lk_src,
    output wire [        `TM_NREQ*16-1:0] lk_seq,
    output wire [           `TM_NREQ-1:0] lk_final,
    input  wire [           `TM_NREQ-1:0] vd_valid,
    input  wire [  `TM_NREQ*`TM_VD_W-1:0] vd_code,
    input  wire [           `TM_NREQ-1:0] vd_forward,
    input  wire [ `TM_NREQ*`TM_GEN_W-1:0] vd_gen,
    input  wire [`TM_NREQ*`TM_PORT_W-1:0] vd_wait_port,
    input  wire [ `TM_NREQ*`TM_GEN_W-1:0] vd_wait_gen,
    output wire [           `TM_NREQ-1:0] fate_valid,
    output wire [           `TM_NREQ-1:0] fate_ok,
    input  wire                           dt_settle_valid,
    input  wire [         `TM_PORT_W-1:0] dt_settle_port,
    input  wire [          `TM_GEN_W-1:0] dt_settle_gen,
    input  wire                           dt_settle_ok,
    output wire                           mk_valid,
    input  wire                           mk_ready,
    output wire [                   47:0] mk_src,
    output wire [                   15:0] mk_seq,

    // counter events per ingress port
    output wire [`TM_NPORT-1:0] ev_unique,
    output wire [`TM_NPORT-1:0] ev_duplicate,
    output wire [`TM_NPORT-1:0] ev_stale,
    output wire [`TM_NPORT-1:0] ev_untagged,
    output wire [`TM_NPORT-1:0] ev_own,
    output wire [`TM_NPORT-1:0] ev_wrong_lan,
    output wire [`TM_NPORT-1:0] ev_suppressed,
    output wire [`TM_NPORT-1:0] ev_length_error,
    output wire [`TM_NPORT-1:0] ev_no_trailer
);

  // ---------------------------------------------------------------------------
  // Ring ports A and B
  // ---------------------------------------------------------------------------
  wire [1:0] ring_hold;
  wire [1:0] ring_dec_valid;
  wire [2*`TM_DESC_W-1:0] ring_dec_desc;
  wire [1:0] ring_unique;
  wire [1:0] ring_duplicate;
  wire [1:0] ring_stale;
  wire [1:0] ring_untagged;
  wire [1:0] ring_own;
  wire [1:0] ring_suppressed;
  wire [1:0] ring_length_error;
  wire [1:0] ring_wrong_lan;
  wire [1:0] ring_no_trailer;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_ring
      tm_fwd_ring #(
          .PORT(p[`TM_PORT_W-1:0])
      ) u_ring (
          .clk            (clk),
          .rst            (rst),
          .cfg_mode       (cfg_mode),
          .cfg_netid      (cfg_netid),
          .cfg_port_enable(cfg_port_enable),
          .cfg_own_mac    (cfg_own_mac),
          .cfg_host_addr  (cfg_host_addr),
          .cfg_pcp_map    (cfg_pcp_map[27*p+:27]),
          .cfg_ptp_class  (cfg_ptp_class),
          .cfg_sup_class  (cfg_sup_class),
          .frame_max_len  (frame_max_len[`TM_LEN_W*p+:`TM_LEN_W]),
          .hdr_valid      (hdr_valid[p]),
          .hdr            (hdr[`TM_HDR_W*p+:`TM_HDR_W]),
          .ptp_valid      (ptp_valid[p]),
          .ptp_seq_id     (ptp_seq_id[16*p+:16]),
          .ptp_src_crc    (ptp_src_crc[16*p+:16]),
          .end_valid      (end_valid[p]),
          .end_status     (end_status[`TM_STAT_W*p+:`TM_STAT_W]),
          .end_len        (end_len[`TM_LEN_W*p+:`TM_LEN_W]),
          .end_rct        (end_rct[`TM_RCT_W*p+:`TM_RCT_W]),
          .lk_valid       (lk_valid[p]),
          .lk_ready       (lk_ready[p]),
          .lk_src         (lk_src[48*p+:48]),
          .lk_seq         (lk_seq[16*p+:16]),
          .lk_final       (lk_final[p]),
          .vd_valid       (vd_valid[p]),
          .vd_code        (vd_code[`TM_VD_W*p+:`TM_VD_W]),
          .vd_forward     (vd_forward[p]),
          .vd_gen         (vd_gen[`TM_GEN_W*p+:`TM_GEN_W]),
          .vd_wait_port   (vd_wait_port[`TM_PORT_W*p+:`TM_PORT_W]),
          .vd_wait_gen    (vd_wait_gen[`TM_GEN_W*p+:`TM_GEN_W]),
          .fate_valid     (fate_valid[p]),
          .fate_ok        (fate_ok[p]),
          .dt_settle_valid(dt_settle_valid),
          .dt_settle_port (dt_settle_port),
          .dt_settle_gen  (dt_settle_gen),
          .dt_settle_ok   (dt_settle_ok),
          .dec_valid      (ring_dec_valid[p]),
          .dec_desc       (ring_dec_desc[`TM_DESC_W*p+:`TM_DESC_W]),
          .adm_valid      (adm_valid[p]),
          .adm_drop       (adm_drop[`TM_NPORT*p+:`TM_NPORT]),
          .charge_valid   (charge_valid[p]),
          .charge_cut     (charge_cut[p]),
          .hold_settle    (ring_hold[p]),
          .ev_unique      (ring_unique[p]),
          .ev_duplicate   (ring_duplicate[p]),
          .ev_stale       (ring_stale[p]),
          .ev_untagged    (ring_untagged[p]),
          .ev_own         (ring_own[p]),
          .ev_suppressed  (ring_suppressed[p]),
          .ev_length_error(ring_length_error[p]),
          .ev_wrong_lan   (ring_wrong_lan[p]),
          .ev_no_trailer  (ring_no_trailer[p])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Interlink
  // ---------------------------------------------------------------------------
  wire il_dec_valid;
  wire [`TM_DESC_W-1:0] il_dec_desc;
  wire il_unique;
  wire il_duplicate;
  wire il_stale;
  wire il_untagged;
  wire il_wrong_lan;
  wire il_no_trailer;

  tm_fwd_il u_il (
      .clk            (clk),
      .rst            (rst),
      .cfg_mode       (cfg_mode),
      .cfg_netid      (cfg_netid),
      .cfg_redbox_lan (cfg_redbox_lan),
      .cfg_port_enable(cfg_port_enable),
      .cfg_pcp_map    (cfg_pcp_map[27*`TM_PORT_IL+:27]),
      .cfg_ptp_class  (cfg_ptp_class),
      .cfg_sup_class  (cfg_sup_class),
      .hdr_valid      (hdr_valid[`TM_PORT_IL]),
      .hdr            (hdr[`TM_HDR_W*`TM_PORT_IL+:`TM_HDR_W]),
      .ptp_valid      (ptp_valid[`TM_PORT_IL]),
      .ptp_seq_id     (ptp_seq_id[16*`TM_PORT_IL+:16]),
      .ptp_src_crc    (ptp_src_crc[16*`TM_PORT_IL+:16]),
      .end_valid      (end_valid[`TM_PORT_IL]),
      .end_status     (end_status[`TM_STAT_W*`TM_PORT_IL+:`TM_STAT_W]),
      .end_len        (end_len[`TM_LEN_W*`TM_PORT_IL+:`TM_LEN_W]),
      .end_rct        (end_rct[`TM_RCT_W*`TM_PORT_IL+:`TM_RCT_W]),
      .lk_valid       (lk_valid[`TM_PORT_IL]),
      .lk_ready       (lk_ready[`TM_PORT_IL]),
      .lk_src         (lk_src[48*`TM_PORT_IL+:48]),
      .lk_seq         (lk_seq[16*`TM_PORT_IL+:16]),
      .vd_valid       (vd_valid[`TM_PORT_IL]),
      .vd_code        (vd_code[`TM_VD_W*`TM_PORT_IL+:`TM_VD_W]),
      .vd_wait_port   (vd_wait_port[`TM_PORT_W*`TM_PORT_IL+:`TM_PORT_W]),
      .vd_wait_gen    (vd_wait_gen[`TM_GEN_W*`TM_PORT_IL+:`TM_GEN_W]),
      .dt_settle_valid(dt_settle_valid),
      .dt_settle_port (dt_settle_port),
      .dt_settle_gen  (dt_settle_gen),
      .dt_settle_ok   (dt_settle_ok),
      .dec_valid      (il_dec_valid),
      .dec_desc       (il_dec_desc),
      .ev_unique      (il_unique),
      .ev_duplicate   (il_duplicate),
      .ev_stale       (il_stale),
      .ev_untagged    (il_untagged),
      .ev_wrong_lan   (il_wrong_lan),
      .ev_no_trailer  (il_no_trailer)
  );

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------
  wire host_dec_valid;
  wire [`TM_DESC_W-1:0] host_dec_desc;

  tm_fwd_host u_host (
      .clk            (clk),
      .rst            (rst),
      .cfg_mode       (cfg_mode),
      .cfg_port_enable(cfg_port_enable),
      .host_beat      (host_beat),
      .host_beat_sof  (host_beat_sof),
      .host_data      (host_data),
      .host_start     (host_start),
      .host_side      (host_side),
      .host_end_valid (host_end_valid),
      .host_end_status(host_end_status),
      .host_end_len   (host_end_len),
      .dec_valid      (host_dec_valid),
      .dec_desc       (host_dec_desc)
  );

  assign dec_valid = {host_dec_valid, il_dec_valid, ring_dec_valid};
  assign dec_desc  = {host_dec_desc, il_dec_desc, ring_dec_desc};

  // ---------------------------------------------------------------------------
  // Sequence numbers and MARK
  // ---------------------------------------------------------------------------
  tm_fwd_seq u_seq (
      .clk         (clk),
      .rst         (rst),
      .seq_take    (seq_take),
      .seq_take_src(seq_take_src),
      .seq_next    (seq_next),
      .mk_valid    (mk_valid),
      .mk_ready    (mk_ready),
      .mk_src      (mk_src),
      .mk_seq      (mk_seq)
  );

  // ---------------------------------------------------------------------------
  // Settlements
  // ---------------------------------------------------------------------------
  tm_fwd_settle u_settle (
      .clk            (clk),
      .rst            (rst),
      .hold           (|ring_hold),
      .dt_settle_valid(dt_settle_valid),
      .dt_settle_port (dt_settle_port),
      .dt_settle_gen  (dt_settle_gen),
      .dt_settle_ok   (dt_settle_ok),
      .settle_valid   (settle_valid),
      .settle_port    (settle_port),
      .settle_gen     (settle_gen),
      .settle_ok      (settle_ok)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // The interlink LOOKUP is final at its issue, so it never gives a fate.
  assign lk_final[`TM_PORT_IL]   = 1'b1;
  assign fate_valid[`TM_PORT_IL] = 1'b0;
  assign fate_ok[`TM_PORT_IL]    = 1'b0;

  assign ev_unique               = {1'b0, il_unique, ring_unique};
  assign ev_duplicate            = {1'b0, il_duplicate, ring_duplicate};
  assign ev_stale                = {1'b0, il_stale, ring_stale};
  assign ev_untagged             = {1'b0, il_untagged, ring_untagged};
  assign ev_own                  = {2'b00, ring_own};
  assign ev_suppressed           = {2'b00, ring_suppressed};
  assign ev_length_error         = {2'b00, ring_length_error};
  assign ev_wrong_lan            = {1'b0, il_wrong_lan, ring_wrong_lan};
  assign ev_no_trailer           = {1'b0, il_no_trailer, ring_no_trailer};

  // the interlink never forwards on a verdict, nor is its verdict generation kept
  wire unused_inputs = &{
    1'b0,
    cfg_pcp_map[27*`TM_PORT_HOST+:27],
    vd_forward[`TM_PORT_IL],
    vd_gen[`TM_GEN_W*`TM_PORT_IL+:`TM_GEN_W],
    adm_valid[`TM_NPORT-1:2],
    adm_drop[`TM_NPORT*`TM_NPORT-1:2*`TM_NPORT]
  };

endmodule
