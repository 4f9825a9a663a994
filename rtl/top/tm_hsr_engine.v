// =============================================================================
// tm_hsr_engine.v : HSR/PRP redundancy and timing engine top level
// =============================================================================
`include "tm_defs.vh"

module tm_hsr_engine (
    input wire clk,
    input wire rst,

    // ring A
    input  wire [31:0] xgmii_a_rxd,
    input  wire [ 3:0] xgmii_a_rxc,
    output wire [31:0] xgmii_a_txd,
    output wire [ 3:0] xgmii_a_txc,

    // ring B
    input  wire [31:0] xgmii_b_rxd,
    input  wire [ 3:0] xgmii_b_rxc,
    output wire [31:0] xgmii_b_txd,
    output wire [ 3:0] xgmii_b_txc,

    // interlink in
    input  wire [    `TM_DATA_W-1:0] s_il_tdata,
    input  wire [    `TM_KEEP_W-1:0] s_il_tkeep,
    input  wire                      s_il_tlast,
    input  wire [`TM_IL_TUSER_W-1:0] s_il_tuser,
    input  wire                      s_il_tvalid,
    output wire                      s_il_tready,

    // interlink out
    output wire [    `TM_DATA_W-1:0] m_il_tdata,
    output wire [    `TM_KEEP_W-1:0] m_il_tkeep,
    output wire                      m_il_tlast,
    output wire [`TM_IL_TUSER_W-1:0] m_il_tuser,
    output wire                      m_il_tvalid,
    input  wire                      m_il_tready,

    // host in
    input  wire [`TM_DATA_W-1:0] s_host_tdata,
    input  wire [`TM_KEEP_W-1:0] s_host_tkeep,
    input  wire                  s_host_tlast,
    input  wire [ `TM_HTX_W-1:0] s_host_tuser,
    input  wire                  s_host_tvalid,
    output wire                  s_host_tready,

    // host out
    output wire [`TM_DATA_W-1:0] m_host_tdata,
    output wire [`TM_KEEP_W-1:0] m_host_tkeep,
    output wire                  m_host_tlast,
    output wire [ `TM_HRX_W-1:0] m_host_tuser,
    output wire                  m_host_tvalid,
    input  wire                  m_host_tready,

    // registers
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq,

    // timing
    input  wire       pps_in,
    output wire       pps_out,
    input  wire [1:0] event_in
);

  // ===========================================================================
  // Configuration and status
  // ===========================================================================
  wire                               init_done;
  wire                               dup_init_done;
  wire                               switch_init_done;
  wire [              `TM_NPORT-1:0] cfg_port_enable;
  wire [             `TM_MODE_W-1:0] cfg_mode;
  wire [                       47:0] cfg_own_mac;
  wire [              `TM_LEN_W-1:0] cfg_max_len;
  wire [                       15:0] cfg_aging;
  wire [                       15:0] cfg_suppress_age;
  wire [            `TM_CLASS_W-1:0] cfg_ptp_class;
  wire [            `TM_CLASS_W-1:0] cfg_sup_class;
  wire [                   4*49-1:0] cfg_host_addr;
  wire [                   4*27-1:0] cfg_pcp_map;
  wire [            `TM_NPORT*4-1:0] cfg_strict;
  wire [`TM_NPORT*`TM_NCLASS*16-1:0] cfg_quantum;
  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve;
  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit;
  wire [            2*`TM_LAT_W-1:0] cfg_phy_rx_lat;
  wire [            2*`TM_LAT_W-1:0] cfg_phy_tx_lat;
  wire [            2*`TM_LAT_W-1:0] cfg_asym;
  wire [                       63:0] cfg_clock_id;
  wire [                        7:0] cfg_ptp_domain;
  wire [                        3:0] cfg_ptp_sdo;
  wire [                        7:0] cfg_ptp_log_interval;
  wire                               cfg_tc_enable;
  wire [                       15:0] cfg_tc_age;
  wire [                        1:0] cfg_pd_resp_enable;
  wire [                        1:0] cfg_pd_init_enable;
  wire [                        1:0] cfg_pd_one_step;
  wire [                    2*4-1:0] cfg_pd_avg_depth;
  wire [                   2*32-1:0] cfg_pd_interval;
  wire [                   2*32-1:0] cfg_pd_max_delay;
  wire [                   2*32-1:0] cfg_pd_min_delay;
  wire [                    2*8-1:0] cfg_pd_loss_limit;
  wire [                        1:0] pd_restart;
  wire                               cfg_prp_keep;
  wire                               cfg_redbox_lan;
  wire [                        2:0] cfg_netid;
  wire [                       15:0] cfg_skew_time;
  wire                               mode_sweep;
  wire                               sup_init_done;

  // A mode change sweeps the tables again. The guard holds the ports for the
  // cycles until every unit has dropped its own done flag.
  localparam SWEEP_GUARD = 3;
  reg  [1:0] sweep_guard_reg;

  always @(posedge clk) begin
    if (rst) sweep_guard_reg <= 2'd0;
    else if (mode_sweep) sweep_guard_reg <= SWEEP_GUARD[1:0];
    else if (sweep_guard_reg != 2'd0) sweep_guard_reg <= sweep_guard_reg - 2'd1;
  end

  assign init_done = dup_init_done & switch_init_done & sup_init_done & (sweep_guard_reg == 2'd0);

  // ring ports stay idle until the tables are swept
  wire                    ring_a_enable = cfg_port_enable[`TM_DEST_A] & init_done;
  wire                    ring_b_enable = cfg_port_enable[`TM_DEST_B] & init_done;

  // ===========================================================================
  // PTP hardware clock
  // ===========================================================================
  wire [            39:0] cfg_phc_addend;
  wire                    phc_set_valid;
  wire [            47:0] phc_set_sec;
  wire [            31:0] phc_set_ns;
  wire                    phc_step_valid;
  wire [            31:0] phc_step_sec;
  wire [            31:0] phc_step_ns;
  wire [  `TM_TIME_W-1:0] time_bus;
  wire [   `TM_RAW_W-1:0] raw_bus;
  wire [             1:0] cfg_clock_state;
  wire                    cfg_pps_enable;
  wire [            27:0] cfg_pps_width;
  wire [             2:0] cap_pop;
  wire [         3*3-1:0] cap_count;
  wire [3*`TM_TIME_W-1:0] cap_head;
  wire [             2:0] ev_cap_overflow;

  wire                    pps_cap_valid;
  wire [  `TM_TIME_W-1:0] pps_cap_time;
  wire                    servo_active;
  wire [            39:0] srv_addend;
  wire                    srv_step_valid;
  wire [            31:0] srv_step_sec;
  wire [            31:0] srv_step_ns;

  tm_phc u_phc (
      .clk            (clk),
      .rst            (rst),
      .cfg_addend     (cfg_phc_addend),
      .set_valid      (phc_set_valid),
      .set_sec        (phc_set_sec),
      .set_ns         (phc_set_ns),
      .step_valid     (phc_step_valid),
      .step_sec       (phc_step_sec),
      .step_ns        (phc_step_ns),
      .time_bus       (time_bus),
      .raw_bus        (raw_bus),
      .cfg_clock_state(cfg_clock_state),
      .cfg_pps_enable (cfg_pps_enable),
      .cfg_pps_width  (cfg_pps_width),
      .pps_out        (pps_out),
      .cap_in         ({pps_in, event_in}),
      .cap_pop        (cap_pop),
      .cap_count      (cap_count),
      .cap_head       (cap_head),
      .ev_cap_overflow(ev_cap_overflow),
      .srv_active     (servo_active),
      .srv_addend     (srv_addend),
      .srv_step_valid (srv_step_valid),
      .srv_step_sec   (srv_step_sec),
      .srv_step_ns    (srv_step_ns),
      .pps_cap_valid  (pps_cap_valid),
      .pps_cap_time   (pps_cap_time)
  );

  // ===========================================================================
  // Ring ports: receive side
  // ===========================================================================
  wire [             1:0] rx_valid;
  wire [2*`TM_DATA_W-1:0] rx_data;
  wire [2*`TM_KEEP_W-1:0] rx_keep;
  wire [             1:0] rx_sof;
  wire [             1:0] rx_eof;
  wire [2*`TM_STAT_W-1:0] rx_status;
  wire [2*`TM_TIME_W-1:0] rx_ts;
  wire [ 2*`TM_RAW_W-1:0] rx_raw;
  wire [ 2*`TM_LEN_W-1:0] rx_max_len;
  wire [             1:0] mac_rx_ev_frame;
  wire [             1:0] mac_rx_ev_fcs;
  wire [             1:0] mac_rx_ev_runt;
  wire [             1:0] mac_rx_ev_oversize;
  wire [             1:0] mac_rx_ev_preamble;

  // ===========================================================================
  // Stream ingress adapters
  // ===========================================================================
  wire                    il_in_valid;
  wire                    il_in_ready;
  wire [  `TM_DATA_W-1:0] il_in_data;
  wire [  `TM_KEEP_W-1:0] il_in_keep;
  wire                    il_in_sof;
  wire                    il_in_eof;
  wire [  `TM_STAT_W-1:0] il_in_status;
  wire                    il_start_unused;
  wire [   `TM_HTX_W-1:0] il_side_unused;
  wire [ `TM_CLASS_W-1:0] il_class_unused;
  wire [             2:0] il_reach_unused;
  wire                    il_end_unused;
  wire [  `TM_STAT_W-1:0] il_end_status_unused;
  wire [   `TM_LEN_W-1:0] il_end_len_unused;
  wire                    il_ev_rx;
  wire                    il_ev_fcs;
  wire                    il_ev_runt;
  wire                    il_ev_oversize;
  wire                    il_ev_preamble;

  wire                    il_start_wait;
  wire                    host_start_wait;
  wire [             1:0] start_grant;
  wire [             1:0] start_cancel;
  wire [             1:0] start_return;

  tm_axis_rx u_il_rx (
      .clk            (clk),
      .rst            (rst),
      .cfg_enable     (cfg_port_enable[`TM_DEST_IL]),
      .init_done      (init_done),
      .sweep_start    (mode_sweep),
      .cfg_max_len    (cfg_max_len),
      .s_axis_tdata   (s_il_tdata),
      .s_axis_tkeep   (s_il_tkeep),
      .s_axis_tlast   (s_il_tlast),
      .s_axis_tuser   ({{(`TM_HTX_W - `TM_IL_TUSER_W) {1'b0}}, s_il_tuser}),
      .s_axis_tvalid  (s_il_tvalid),
      .s_axis_tready  (s_il_tready),
      .m_valid        (il_in_valid),
      .m_ready        (il_in_ready),
      .m_data         (il_in_data),
      .m_keep         (il_in_keep),
      .m_sof          (il_in_sof),
      .m_eof          (il_in_eof),
      .m_status       (il_in_status),
      .m_class        (il_class_unused),
      .m_reach        (il_reach_unused),
      .start_wait     (il_start_wait),
      .start_grant    (start_grant[0]),
      .start_cancel   (start_cancel[0]),
      .start_return   (start_return[0]),
      .start_valid    (il_start_unused),
      .start_side     (il_side_unused),
      .end_valid      (il_end_unused),
      .end_status     (il_end_status_unused),
      .end_len        (il_end_len_unused),
      .ev_rx          (il_ev_rx),
      .ev_fcs_error   (il_ev_fcs),
      .ev_runt        (il_ev_runt),
      .ev_oversize    (il_ev_oversize),
      .ev_bad_preamble(il_ev_preamble)
  );

  wire                   host_in_valid;
  wire                   host_in_ready;
  wire [ `TM_DATA_W-1:0] host_in_data;
  wire [ `TM_KEEP_W-1:0] host_in_keep;
  wire                   host_in_sof;
  wire                   host_in_eof;
  wire [ `TM_STAT_W-1:0] host_in_status;
  wire                   host_start;
  wire [  `TM_HTX_W-1:0] host_side;
  wire [`TM_CLASS_W-1:0] host_in_class;
  wire [            2:0] host_in_reach;
  wire                   host_end_valid;
  wire [ `TM_STAT_W-1:0] host_end_status;
  wire [  `TM_LEN_W-1:0] host_end_len;
  wire                   host_ev_rx;
  wire                   host_ev_fcs;
  wire                   host_ev_runt;
  wire                   host_ev_oversize;
  wire                   host_ev_preamble;

  // supervision frames share the host ingress at frame boundaries
  wire [`TM_DATA_W-1:0] host_mux_tdata;
  wire [`TM_KEEP_W-1:0] host_mux_tkeep;
  wire                  host_mux_tlast;
  wire [ `TM_HTX_W-1:0] host_mux_tuser;
  wire                  host_mux_tvalid;
  wire                  host_mux_tready;
  wire [`TM_DATA_W-1:0] sup_tdata;
  wire [`TM_KEEP_W-1:0] sup_tkeep;
  wire                  sup_tlast;
  wire [ `TM_HTX_W-1:0] sup_tuser;
  wire                  sup_tvalid;
  wire                  sup_tready;

  tm_host_mux u_host_mux (
      .clk            (clk),
      .rst            (rst),
      .cfg_host_enable(cfg_port_enable[`TM_DEST_HOST]),
      .s_host_tdata   (s_host_tdata),
      .s_host_tkeep   (s_host_tkeep),
      .s_host_tlast   (s_host_tlast),
      .s_host_tuser   (s_host_tuser),
      .s_host_tvalid  (s_host_tvalid),
      .s_host_tready  (s_host_tready),
      .s_sup_tdata    (sup_tdata),
      .s_sup_tkeep    (sup_tkeep),
      .s_sup_tlast    (sup_tlast),
      .s_sup_tuser    (sup_tuser),
      .s_sup_tvalid   (sup_tvalid),
      .s_sup_tready   (sup_tready),
      .m_tdata        (host_mux_tdata),
      .m_tkeep        (host_mux_tkeep),
      .m_tlast        (host_mux_tlast),
      .m_tuser        (host_mux_tuser),
      .m_tvalid       (host_mux_tvalid),
      .m_tready       (host_mux_tready)
  );

  // The host port's enable acts in the multiplexer, so that a node with its
  // host port disabled still sends its own supervision frames.
  tm_axis_rx u_host_rx (
      .clk            (clk),
      .rst            (rst),
      .cfg_enable     (1'b1),
      .init_done      (init_done),
      .sweep_start    (mode_sweep),
      .cfg_max_len    (cfg_max_len),
      .s_axis_tdata   (host_mux_tdata),
      .s_axis_tkeep   (host_mux_tkeep),
      .s_axis_tlast   (host_mux_tlast),
      .s_axis_tuser   (host_mux_tuser),
      .s_axis_tvalid  (host_mux_tvalid),
      .s_axis_tready  (host_mux_tready),
      .m_valid        (host_in_valid),
      .m_ready        (host_in_ready),
      .m_data         (host_in_data),
      .m_keep         (host_in_keep),
      .m_sof          (host_in_sof),
      .m_eof          (host_in_eof),
      .m_status       (host_in_status),
      .m_class        (host_in_class),
      .m_reach        (host_in_reach),
      .start_wait     (host_start_wait),
      .start_grant    (start_grant[1]),
      .start_cancel   (start_cancel[1]),
      .start_return   (start_return[1]),
      .start_valid    (host_start),
      .start_side     (host_side),
      .end_valid      (host_end_valid),
      .end_status     (host_end_status),
      .end_len        (host_end_len),
      .ev_rx          (host_ev_rx),
      .ev_fcs_error   (host_ev_fcs),
      .ev_runt        (host_ev_runt),
      .ev_oversize    (host_ev_oversize),
      .ev_bad_preamble(host_ev_preamble)
  );

  // ===========================================================================
  // Parsers: ring A, ring B, interlink
  // ===========================================================================
  wire [             2:0] hdr_valid;
  wire [ 3*`TM_HDR_W-1:0] hdr;
  wire [             2:0] ptp_valid;
  wire [        3*16-1:0] ptp_seq_id;
  wire [        3*16-1:0] ptp_src_crc;
  wire [             2:0] end_valid;
  wire [3*`TM_STAT_W-1:0] end_status;
  wire [ 3*`TM_LEN_W-1:0] end_len;
  wire [ 3*`TM_RCT_W-1:0] end_rct;

  tm_parser u_parser_a (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (rx_valid[0]),
      .s_ready    (1'b1),
      .s_data     (rx_data[0+:`TM_DATA_W]),
      .s_keep     (rx_keep[0+:`TM_KEEP_W]),
      .s_sof      (rx_sof[0]),
      .s_eof      (rx_eof[0]),
      .s_status   (rx_status[0+:`TM_STAT_W]),
      .hdr_valid  (hdr_valid[0]),
      .hdr        (hdr[0+:`TM_HDR_W]),
      .ptp_valid  (ptp_valid[0]),
      .ptp_seq_id (ptp_seq_id[0+:16]),
      .ptp_src_crc(ptp_src_crc[0+:16]),
      .end_valid  (end_valid[0]),
      .end_status (end_status[0+:`TM_STAT_W]),
      .end_len    (end_len[0+:`TM_LEN_W]),
      .end_rct    (end_rct[0+:`TM_RCT_W])
  );

  tm_parser u_parser_b (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (rx_valid[1]),
      .s_ready    (1'b1),
      .s_data     (rx_data[`TM_DATA_W+:`TM_DATA_W]),
      .s_keep     (rx_keep[`TM_KEEP_W+:`TM_KEEP_W]),
      .s_sof      (rx_sof[1]),
      .s_eof      (rx_eof[1]),
      .s_status   (rx_status[`TM_STAT_W+:`TM_STAT_W]),
      .hdr_valid  (hdr_valid[1]),
      .hdr        (hdr[`TM_HDR_W+:`TM_HDR_W]),
      .ptp_valid  (ptp_valid[1]),
      .ptp_seq_id (ptp_seq_id[16+:16]),
      .ptp_src_crc(ptp_src_crc[16+:16]),
      .end_valid  (end_valid[1]),
      .end_status (end_status[`TM_STAT_W+:`TM_STAT_W]),
      .end_len    (end_len[`TM_LEN_W+:`TM_LEN_W]),
      .end_rct    (end_rct[`TM_RCT_W+:`TM_RCT_W])
  );

  tm_parser u_parser_il (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (il_in_valid),
      .s_ready    (il_in_ready),
      .s_data     (il_in_data),
      .s_keep     (il_in_keep),
      .s_sof      (il_in_sof),
      .s_eof      (il_in_eof),
      .s_status   (il_in_status),
      .hdr_valid  (hdr_valid[2]),
      .hdr        (hdr[2*`TM_HDR_W+:`TM_HDR_W]),
      .ptp_valid  (ptp_valid[2]),
      .ptp_seq_id (ptp_seq_id[32+:16]),
      .ptp_src_crc(ptp_src_crc[32+:16]),
      .end_valid  (end_valid[2]),
      .end_status (end_status[2*`TM_STAT_W+:`TM_STAT_W]),
      .end_len    (end_len[2*`TM_LEN_W+:`TM_LEN_W]),
      .end_rct    (end_rct[2*`TM_RCT_W+:`TM_RCT_W])
  );

  // ===========================================================================
  // Forwarding decision and duplicate table
  // ===========================================================================
  wire [           `TM_NPORT-1:0] dec_valid;
  wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc;
  wire [           `TM_NPORT-1:0] adm_valid;
  wire [ `TM_NPORT*`TM_NPORT-1:0] adm_drop;
  wire                            settle_valid;
  wire [          `TM_PORT_W-1:0] settle_port;
  wire [           `TM_GEN_W-1:0] settle_gen;
  wire                            settle_ok;
  wire                            seq_take;
  wire [                    47:0] seq_take_src;
  wire [                    15:0] seq_next;
  wire [            `TM_NREQ-1:0] fwd_lk_valid;
  wire [            `TM_NREQ-1:0] lk_ready;
  wire [         `TM_NREQ*48-1:0] lk_src;
  wire [         `TM_NREQ*16-1:0] lk_seq;
  wire [            `TM_NREQ-1:0] lk_final;
  wire [            `TM_NREQ-1:0] vd_valid;
  wire [   `TM_NREQ*`TM_VD_W-1:0] vd_code;
  wire [            `TM_NREQ-1:0] vd_forward;
  wire [  `TM_NREQ*`TM_GEN_W-1:0] vd_gen;
  wire [ `TM_NREQ*`TM_PORT_W-1:0] vd_wait_port;
  wire [  `TM_NREQ*`TM_GEN_W-1:0] vd_wait_gen;
  wire [            `TM_NREQ-1:0] fate_valid;
  wire [            `TM_NREQ-1:0] fate_ok;
  wire                            dt_settle_valid;
  wire [          `TM_PORT_W-1:0] dt_settle_port;
  wire [           `TM_GEN_W-1:0] dt_settle_gen;
  wire                            dt_settle_ok;
  wire                            mk_valid;
  wire                            mk_ready;
  wire [                    47:0] mk_src;
  wire [                    15:0] mk_seq;
  wire                            ev_evict;
  wire [           `TM_NPORT-1:0] ev_unique;
  wire [           `TM_NPORT-1:0] ev_duplicate;
  wire [           `TM_NPORT-1:0] ev_stale;
  wire [           `TM_NPORT-1:0] ev_untagged;
  wire [           `TM_NPORT-1:0] ev_own;
  wire [           `TM_NPORT-1:0] ev_wrong_lan;
  wire [           `TM_NPORT-1:0] ev_suppressed;
  wire [           `TM_NPORT-1:0] ev_length_error;
  wire [           `TM_NPORT-1:0] ev_no_trailer;
  wire [                     2:0] ev_window_restart;
  wire [                     1:0] charge_valid;
  wire [                     1:0] charge_cut;

  tm_fwd u_fwd (
      .clk            (clk),
      .rst            (rst),
      .cfg_mode       (cfg_mode),
      .cfg_netid      (cfg_netid),
      .cfg_redbox_lan (cfg_redbox_lan),
      .cfg_port_enable(cfg_port_enable),
      .cfg_own_mac    (cfg_own_mac),
      .cfg_host_addr  (cfg_host_addr),
      .cfg_pcp_map    (cfg_pcp_map),
      .cfg_ptp_class  (cfg_ptp_class),
      .cfg_sup_class  (cfg_sup_class),
      .frame_max_len  (rx_max_len),
      .hdr_valid      (hdr_valid),
      .hdr            (hdr),
      .ptp_valid      (ptp_valid),
      .ptp_seq_id     (ptp_seq_id),
      .ptp_src_crc    (ptp_src_crc),
      .end_valid      (end_valid),
      .end_status     (end_status),
      .end_len        (end_len),
      .end_rct        (end_rct),
      .host_beat      (host_in_valid & host_in_ready),
      .host_beat_sof  (host_in_sof),
      .host_data      (host_in_data),
      .host_start     (host_start),
      .host_side      (host_side),
      .host_end_valid (host_end_valid),
      .host_end_status(host_end_status),
      .host_end_len   (host_end_len),
      .dec_valid      (dec_valid),
      .dec_desc       (dec_desc),
      .adm_valid      (adm_valid),
      .adm_drop       (adm_drop),
      .charge_valid   (charge_valid),
      .charge_cut     (charge_cut),
      .settle_valid   (settle_valid),
      .settle_port    (settle_port),
      .settle_gen     (settle_gen),
      .settle_ok      (settle_ok),
      .seq_take       (seq_take),
      .seq_take_src   (seq_take_src),
      .seq_next       (seq_next),
      .lk_valid       (fwd_lk_valid),
      .lk_ready       (lk_ready),
      .lk_src         (lk_src),
      .lk_seq         (lk_seq),
      .lk_final       (lk_final),
      .vd_valid       (vd_valid),
      .vd_code        (vd_code),
      .vd_forward     (vd_forward),
      .vd_gen         (vd_gen),
      .vd_wait_port   (vd_wait_port),
      .vd_wait_gen    (vd_wait_gen),
      .fate_valid     (fate_valid),
      .fate_ok        (fate_ok),
      .dt_settle_valid(dt_settle_valid),
      .dt_settle_port (dt_settle_port),
      .dt_settle_gen  (dt_settle_gen),
      .dt_settle_ok   (dt_settle_ok),
      .mk_valid       (mk_valid),
      .mk_ready       (mk_ready),
      .mk_src         (mk_src),
      .mk_seq         (mk_seq),
      .ev_unique      (ev_unique),
      .ev_duplicate   (ev_duplicate),
      .ev_stale       (ev_stale),
      .ev_untagged    (ev_untagged),
      .ev_own         (ev_own),
      .ev_wrong_lan   (ev_wrong_lan),
      .ev_suppressed  (ev_suppressed),
      .ev_length_error(ev_length_error),
      .ev_no_trailer  (ev_no_trailer)
  );

  tm_dup_table u_dup_table (
      .clk             (clk),
      .rst             (rst),
      .init_done       (dup_init_done),
      .cfg_aging       (cfg_aging),
      .cfg_suppress_age(cfg_suppress_age),
      .cfg_skew_time   (cfg_skew_time),
      .sweep_start     (mode_sweep),
      .lk_valid        (fwd_lk_valid),
      .lk_ready        (lk_ready),
      .lk_src          (lk_src),
      .lk_seq          (lk_seq),
      .lk_final        (lk_final),
      .vd_valid        (vd_valid),
      .vd_code         (vd_code),
      .vd_forward      (vd_forward),
      .vd_gen          (vd_gen),
      .vd_wait_port    (vd_wait_port),
      .vd_wait_gen     (vd_wait_gen),
      .fate_valid      (fate_valid),
      .fate_ok         (fate_ok),
      .settle_valid    (dt_settle_valid),
      .settle_port     (dt_settle_port),
      .settle_gen      (dt_settle_gen),
      .settle_ok       (dt_settle_ok),
      .mk_valid        (mk_valid),
      .mk_ready        (mk_ready),
      .mk_src          (mk_src),
      .mk_seq          (mk_seq),
      .ev_evict        (ev_evict),
      .ev_window_restart(ev_window_restart)
  );

  // ===========================================================================
  // Shared buffer and egress schedulers
  // ===========================================================================
  wire [           `TM_NPORT-1:0] in_ready;
  wire [           `TM_NPORT-1:0] eg_valid;
  wire [           `TM_NPORT-1:0] eg_ready;
  wire [`TM_NPORT*`TM_DATA_W-1:0] eg_data;
  wire [`TM_NPORT*`TM_KEEP_W-1:0] eg_keep;
  wire [           `TM_NPORT-1:0] eg_sof;
  wire [           `TM_NPORT-1:0] eg_eof;
  wire [`TM_NPORT*`TM_STAT_W-1:0] eg_status;
  wire [`TM_NPORT*`TM_DESC_W-1:0] eg_desc;
  wire [`TM_NPORT*`TM_TIME_W-1:0] eg_ts;
  wire [ `TM_NPORT*`TM_RAW_W-1:0] eg_raw;
  wire [            `TM_CELL_W:0] free_cells;
  wire [                     1:0] loc_valid;
  wire [                     1:0] loc_ready;
  wire [        2*`TM_DATA_W-1:0] loc_data;
  wire [        2*`TM_KEEP_W-1:0] loc_keep;
  wire [                     1:0] loc_sof;
  wire [                     1:0] loc_eof;
  wire [                 2*8-1:0] loc_tag;
  wire [                     1:0] loc_ts_req;
  wire [                     1:0] loc_edit;
  wire [                     1:0] tc_fill_valid;
  wire [      2*`TM_TC_IDX_W-1:0] tc_fill_idx;
  wire [    2*`TM_TC_DELTA_W-1:0] tc_fill_delta;
  wire [                     1:0] tc_rd_valid;
  wire [      2*`TM_TC_IDX_W-1:0] tc_rd_idx;
  wire [    2*`TM_TC_DELTA_W-1:0] tc_rd_delta;
  wire [                     1:0] ev_orphan;
  wire [                     1:0] ev_replace;
  wire [`TM_NPORT*`TM_NCLASS-1:0] switch_tail_drop;
  wire [                     1:0] ring_in_ready_unused = in_ready[1:0];

  assign il_in_ready   = in_ready[`TM_DEST_IL];
  assign host_in_ready = in_ready[`TM_DEST_HOST];

  tm_switch u_switch (
      .clk            (clk),
      .rst            (rst),
      .init_done      (switch_init_done),
      .free_cells     (free_cells),
      .cfg_port_enable(cfg_port_enable),
      .cfg_max_len    (cfg_max_len),
      .cfg_store_ring (cfg_mode == `TM_MODE_DANP),
      .cfg_strict     (cfg_strict),
      .cfg_quantum    (cfg_quantum),
      .cfg_reserve    (cfg_reserve),
      .cfg_limit      (cfg_limit),
      .s_in_valid     ({host_in_valid, il_in_valid, rx_valid}),
      .s_in_ready     (in_ready),
      .s_in_data      ({host_in_data, il_in_data, rx_data}),
      .s_in_keep      ({host_in_keep, il_in_keep, rx_keep}),
      .s_in_sof       ({host_in_sof, il_in_sof, rx_sof}),
      .s_in_eof       ({host_in_eof, il_in_eof, rx_eof}),
      .s_in_status    ({host_in_status, il_in_status, rx_status}),
      .s_in_ts        (rx_ts),
      .s_in_raw       (rx_raw),
      .s_host_class   (host_in_class),
      .s_host_reach   (host_in_reach),
      .s_start_wait   ({host_start_wait, il_start_wait}),
      .s_start_grant  (start_grant),
      .s_start_cancel (start_cancel),
      .s_start_return (start_return),
      .dec_valid      (dec_valid),
      .dec_desc       (dec_desc),
      .adm_valid      (adm_valid),
      .adm_drop       (adm_drop),
      .settle_valid   (settle_valid),
      .settle_port    (settle_port),
      .settle_gen     (settle_gen),
      .settle_ok      (settle_ok),
      .charge_valid   (charge_valid),
      .charge_cut     (charge_cut),
      .seq_take       (seq_take),
      .seq_take_src   (seq_take_src),
      .seq_next       (seq_next),
      .s_loc_valid    (loc_valid),
      .s_loc_ready    (loc_ready),
      .s_loc_data     (loc_data),
      .s_loc_keep     (loc_keep),
      .s_loc_sof      (loc_sof),
      .s_loc_eof      (loc_eof),
      .s_loc_tag      (loc_tag),
      .s_loc_ts_req   (loc_ts_req),
      .s_loc_edit     (loc_edit),
      .cfg_tc_enable  (cfg_tc_enable),
      .tc_flush       (mode_sweep),
      .flush          (mode_sweep | ~init_done),
      .cfg_tc_age     (cfg_tc_age),
      .tc_fill_valid  (tc_fill_valid),
      .tc_fill_idx    (tc_fill_idx),
      .tc_fill_delta  (tc_fill_delta),
      .tc_rd_valid    (tc_rd_valid),
      .tc_rd_idx      (tc_rd_idx),
      .tc_rd_delta    (tc_rd_delta),
      .ev_orphan      (ev_orphan),
      .ev_replace     (ev_replace),
      .m_eg_valid     (eg_valid),
      .m_eg_ready     (eg_ready),
      .m_eg_data      (eg_data),
      .m_eg_keep      (eg_keep),
      .m_eg_sof       (eg_sof),
      .m_eg_eof       (eg_eof),
      .m_eg_status    (eg_status),
      .m_eg_desc      (eg_desc),
      .m_eg_ts        (eg_ts),
      .m_eg_raw       (eg_raw),
      .ev_tail_drop   (switch_tail_drop)
  );

  // ===========================================================================
  // Egress editors
  // ===========================================================================
  wire [           `TM_NPORT-1:0] ed_valid;
  wire [           `TM_NPORT-1:0] ed_ready;
  wire [`TM_NPORT*`TM_DATA_W-1:0] ed_data;
  wire [`TM_NPORT*`TM_KEEP_W-1:0] ed_keep;
  wire [           `TM_NPORT-1:0] ed_sof;
  wire [           `TM_NPORT-1:0] ed_eof;
  wire [`TM_NPORT*`TM_STAT_W-1:0] ed_status;
  wire [`TM_NPORT*`TM_DESC_W-1:0] ed_desc;
  wire [`TM_NPORT*`TM_TIME_W-1:0] ed_ts;
  wire [ `TM_NPORT*`TM_RAW_W-1:0] ed_raw;

  genvar p;
  generate
    for (p = 0; p < `TM_NPORT; p = p + 1) begin : g_edit
      tm_frame_edit #(
          .RING(p < 2),
          .HOST(p == `TM_DEST_HOST)
      ) u_edit (
          .clk           (clk),
          .rst           (rst),
          .cfg_mode      (cfg_mode),
          .cfg_prp_keep  (cfg_prp_keep),
          .cfg_netid     (cfg_netid),
          .cfg_redbox_lan(cfg_redbox_lan),
          .s_valid (eg_valid[p]),
          .s_ready (eg_ready[p]),
          .s_data  (eg_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .s_keep  (eg_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .s_sof   (eg_sof[p]),
          .s_eof   (eg_eof[p]),
          .s_status(eg_status[p*`TM_STAT_W+:`TM_STAT_W]),
          .s_desc  (eg_desc[p*`TM_DESC_W+:`TM_DESC_W]),
          .s_ts    (eg_ts[p*`TM_TIME_W+:`TM_TIME_W]),
          .s_raw   (eg_raw[p*`TM_RAW_W+:`TM_RAW_W]),
          .m_valid (ed_valid[p]),
          .m_ready (ed_ready[p]),
          .m_data  (ed_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .m_keep  (ed_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .m_sof   (ed_sof[p]),
          .m_eof   (ed_eof[p]),
          .m_status(ed_status[p*`TM_STAT_W+:`TM_STAT_W]),
          .m_desc  (ed_desc[p*`TM_DESC_W+:`TM_DESC_W]),
          .m_ts    (ed_ts[p*`TM_TIME_W+:`TM_TIME_W]),
          .m_raw   (ed_raw[p*`TM_RAW_W+:`TM_RAW_W])
      );
    end
  endgenerate

  localparam HOST_DESC = `TM_DEST_HOST * `TM_DESC_W;
  wire [3*`TM_TIME_W-1:0] ed_ts_ring_il_unused = ed_ts[0+:3*`TM_TIME_W];
  wire [ 2*`TM_RAW_W-1:0] ed_raw_stream_unused = ed_raw[2*`TM_RAW_W+:2*`TM_RAW_W];

  // ===========================================================================
  // Ring ports: editors, transmit MACs and peer delay
  // ===========================================================================
  wire [             1:0] mac_tx_ts_valid;
  wire [2*`TM_TIME_W-1:0] mac_tx_ts_time;
  wire [         2*9-1:0] mac_tx_ts_tag;
  wire [             1:0] mac_tx_ev_frame;
  wire [             1:0] pd_delay_valid;
  wire [             1:0] pd_nrr_valid;
  wire [             1:0] pd_pending;
  wire [        2*32-1:0] pd_delay;
  wire [        2*32-1:0] pd_nrr;
  wire [         2*6-1:0] ev_pd;
  wire [             1:0] ring_enable = {ring_b_enable, ring_a_enable};
  wire [        2*32-1:0] xgmii_rxd_ring = {xgmii_b_rxd, xgmii_a_rxd};
  wire [         2*4-1:0] xgmii_rxc_ring = {xgmii_b_rxc, xgmii_a_rxc};
  wire [        2*32-1:0] xgmii_txd_ring;
  wire [         2*4-1:0] xgmii_txc_ring;

  assign xgmii_a_txd = xgmii_txd_ring[0+:32];
  assign xgmii_b_txd = xgmii_txd_ring[32+:32];
  assign xgmii_a_txc = xgmii_txc_ring[0+:4];
  assign xgmii_b_txc = xgmii_txc_ring[4+:4];

  // ---------------------------------------------------------------------------
  // Tail drops of the switch, the ring MACs and the stream adapters
  // ---------------------------------------------------------------------------
  // A counter takes one event a cycle, so a port drop that meets a switch drop
  // of the same queue is owed to a later cycle.
  wire [      2*`TM_NCLASS-1:0] mac_tx_ev_drop;
  wire [        `TM_NCLASS-1:0] il_tx_ev_drop;
  wire [        `TM_NCLASS-1:0] host_tx_ev_drop;
  wire [`TM_NPORT*`TM_NCLASS-1:0] port_ev_drop = {host_tx_ev_drop, il_tx_ev_drop, mac_tx_ev_drop};
  wire [`TM_NPORT*`TM_NCLASS-1:0] ev_tail_drop;

  generate
    for (p = 0; p < `TM_NPORT * `TM_NCLASS; p = p + 1) begin : g_tail_drop
      reg  [1:0] owed_reg;
      wire [2:0] events = {2'b00, switch_tail_drop[p]} + {2'b00, port_ev_drop[p]} + {1'b0, owed_reg};

      always @(posedge clk) begin
        if (rst) owed_reg <= 2'd0;
        else if (events == 3'd0) owed_reg <= 2'd0;
        else if (events > 3'd3) owed_reg <= 2'd3;
        else owed_reg <= events[1:0] - 2'd1;
      end

      assign ev_tail_drop[p] = (events != 3'd0);
    end
  endgenerate

  // each editor adds the link delay and asymmetry of the port its frames came in by
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_ring
      localparam OTHER = 1 - p;
      localparam [15:0] PORT_NUMBER = p + 1;

      tm_ring_port #(
          .PORT_NUMBER(PORT_NUMBER)
      ) u_port (
          .clk                 (clk),
          .rst                 (rst),
          .cfg_enable          (ring_enable[p]),
          .sweep_start         (mode_sweep),
          .cfg_max_len         (cfg_max_len),
          .cfg_rx_latency      (cfg_phy_rx_lat[p*`TM_LAT_W+:`TM_LAT_W]),
          .cfg_tx_latency      (cfg_phy_tx_lat[p*`TM_LAT_W+:`TM_LAT_W]),
          .time_bus            (time_bus),
          .raw_bus             (raw_bus),
          .cfg_pd_resp_enable  (cfg_pd_resp_enable[p]),
          .cfg_pd_init_enable  (cfg_pd_init_enable[p]),
          .cfg_pd_one_step     (cfg_pd_one_step[p]),
          .cfg_pd_avg_depth    (cfg_pd_avg_depth[p*4+:4]),
          .cfg_pd_interval     (cfg_pd_interval[p*32+:32]),
          .cfg_pd_max_delay    (cfg_pd_max_delay[p*32+:32]),
          .cfg_pd_min_delay    (cfg_pd_min_delay[p*32+:32]),
          .cfg_pd_loss_limit   (cfg_pd_loss_limit[p*8+:8]),
          .cfg_clock_id        (cfg_clock_id),
          .cfg_ptp_domain      (cfg_ptp_domain),
          .cfg_ptp_sdo         (cfg_ptp_sdo),
          .cfg_ptp_log_interval(cfg_ptp_log_interval),
          .cfg_own_mac         (cfg_own_mac),
          .cfg_pd_restart      (pd_restart[p]),
          .in_link_delay       (pd_delay[OTHER*32+:32]),
          .in_asym             (cfg_asym[OTHER*`TM_LAT_W+:`TM_LAT_W]),
          .xgmii_rxd           (xgmii_rxd_ring[p*32+:32]),
          .xgmii_rxc           (xgmii_rxc_ring[p*4+:4]),
          .xgmii_txd           (xgmii_txd_ring[p*32+:32]),
          .xgmii_txc           (xgmii_txc_ring[p*4+:4]),
          .m_rx_valid          (rx_valid[p]),
          .m_rx_data           (rx_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .m_rx_keep           (rx_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .m_rx_sof            (rx_sof[p]),
          .m_rx_eof            (rx_eof[p]),
          .m_rx_status         (rx_status[p*`TM_STAT_W+:`TM_STAT_W]),
          .m_rx_ts             (rx_ts[p*`TM_TIME_W+:`TM_TIME_W]),
          .m_rx_raw            (rx_raw[p*`TM_RAW_W+:`TM_RAW_W]),
          .m_rx_max_len        (rx_max_len[p*`TM_LEN_W+:`TM_LEN_W]),
          .s_eg_valid          (ed_valid[p]),
          .s_eg_ready          (ed_ready[p]),
          .s_eg_data           (ed_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .s_eg_keep           (ed_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .s_eg_sof            (ed_sof[p]),
          .s_eg_eof            (ed_eof[p]),
          .s_eg_status         (ed_status[p*`TM_STAT_W+:`TM_STAT_W]),
          .s_eg_desc           (ed_desc[p*`TM_DESC_W+:`TM_DESC_W]),
          .s_eg_raw            (ed_raw[p*`TM_RAW_W+:`TM_RAW_W]),
          .m_loc_valid         (loc_valid[p]),
          .m_loc_ready         (loc_ready[p]),
          .m_loc_data          (loc_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .m_loc_keep          (loc_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .m_loc_sof           (loc_sof[p]),
          .m_loc_eof           (loc_eof[p]),
          .m_loc_tag           (loc_tag[p*8+:8]),
          .m_loc_ts_req        (loc_ts_req[p]),
          .m_loc_edit          (loc_edit[p]),
          .tbl_fill_valid      (tc_fill_valid[p]),
          .tbl_fill_idx        (tc_fill_idx[p*`TM_TC_IDX_W+:`TM_TC_IDX_W]),
          .tbl_fill_delta      (tc_fill_delta[p*`TM_TC_DELTA_W+:`TM_TC_DELTA_W]),
          .tbl_rd_valid        (tc_rd_valid[p]),
          .tbl_rd_idx          (tc_rd_idx[p*`TM_TC_IDX_W+:`TM_TC_IDX_W]),
          .tbl_rd_delta        (tc_rd_delta[p*`TM_TC_DELTA_W+:`TM_TC_DELTA_W]),
          .ts_valid            (mac_tx_ts_valid[p]),
          .ts_tag              (mac_tx_ts_tag[p*9+:9]),
          .ts_time             (mac_tx_ts_time[p*`TM_TIME_W+:`TM_TIME_W]),
          .pd_delay            (pd_delay[p*32+:32]),
          .pd_nrr              (pd_nrr[p*32+:32]),
          .pd_delay_valid      (pd_delay_valid[p]),
          .pd_nrr_valid        (pd_nrr_valid[p]),
          .pd_pending          (pd_pending[p]),
          .ev_rx_frame         (mac_rx_ev_frame[p]),
          .ev_rx_fcs           (mac_rx_ev_fcs[p]),
          .ev_rx_runt          (mac_rx_ev_runt[p]),
          .ev_rx_oversize      (mac_rx_ev_oversize[p]),
          .ev_rx_preamble      (mac_rx_ev_preamble[p]),
          .ev_tx_frame         (mac_tx_ev_frame[p]),
          .ev_tx_drop          (mac_tx_ev_drop[p*`TM_NCLASS+:`TM_NCLASS]),
          .ev_pd               (ev_pd[p*6+:6])
      );
    end
  endgenerate

  // ===========================================================================
  // Stream egress adapters
  // ===========================================================================
  wire il_ev_tx;
  wire host_ev_tx;

  tm_axis_tx #(
      .HOST(0)
  ) u_il_tx (
      .clk          (clk),
      .rst          (rst),
      .sweep_start  (mode_sweep),
      .init_done    (init_done),
      .s_valid      (ed_valid[`TM_DEST_IL]),
      .s_ready      (ed_ready[`TM_DEST_IL]),
      .s_data       (ed_data[`TM_DEST_IL*`TM_DATA_W+:`TM_DATA_W]),
      .s_keep       (ed_keep[`TM_DEST_IL*`TM_KEEP_W+:`TM_KEEP_W]),
      .s_sof        (ed_sof[`TM_DEST_IL]),
      .s_eof        (ed_eof[`TM_DEST_IL]),
      .s_status     (ed_status[`TM_DEST_IL*`TM_STAT_W+:`TM_STAT_W]),
      .s_desc       (ed_desc[`TM_DEST_IL*`TM_DESC_W+:`TM_DESC_W]),
      .s_ts         ({`TM_TIME_W{1'b0}}),
      .m_axis_tdata (m_il_tdata),
      .m_axis_tkeep (m_il_tkeep),
      .m_axis_tlast (m_il_tlast),
      .m_axis_tuser (m_il_tuser),
      .m_axis_tvalid(m_il_tvalid),
      .m_axis_tready(m_il_tready),
      .ev_tx        (il_ev_tx),
      .ev_drop      (il_tx_ev_drop)
  );

  tm_axis_tx #(
      .HOST(1)
  ) u_host_tx (
      .clk          (clk),
      .rst          (rst),
      .sweep_start  (mode_sweep),
      .init_done    (init_done),
      .s_valid      (ed_valid[`TM_DEST_HOST]),
      .s_ready      (ed_ready[`TM_DEST_HOST]),
      .s_data       (ed_data[`TM_DEST_HOST*`TM_DATA_W+:`TM_DATA_W]),
      .s_keep       (ed_keep[`TM_DEST_HOST*`TM_KEEP_W+:`TM_KEEP_W]),
      .s_sof        (ed_sof[`TM_DEST_HOST]),
      .s_eof        (ed_eof[`TM_DEST_HOST]),
      .s_status     (ed_status[`TM_DEST_HOST*`TM_STAT_W+:`TM_STAT_W]),
      .s_desc       (ed_desc[HOST_DESC+:`TM_DESC_W]),
      .s_ts         (ed_ts[`TM_DEST_HOST*`TM_TIME_W+:`TM_TIME_W]),
      .m_axis_tdata (m_host_tdata),
      .m_axis_tkeep (m_host_tkeep),
      .m_axis_tlast (m_host_tlast),
      .m_axis_tuser (m_host_tuser),
      .m_axis_tvalid(m_host_tvalid),
      .m_axis_tready(m_host_tready),
      .ev_tx        (host_ev_tx),
      .ev_drop      (host_tx_ev_drop)
  );

  // ===========================================================================
  // Registers and counters
  // ===========================================================================
  wire                    reg_wr_valid;
  wire [            15:0] reg_wr_addr;
  wire [            31:0] reg_wr_data;
  wire [             3:0] reg_wr_strb;
  wire                    reg_rd_valid;
  wire [            15:0] reg_rd_addr;
  wire                    servo_rd_hit;
  wire [            31:0] servo_rd_data;
  wire                    sup_rd_hit;
  wire [            31:0] sup_rd_data;
  wire [             1:0] servo_clock_state;
  wire [            13:0] ev_servo;
  wire [             5:0] ev_sup;
  wire                    ev_ring_break;
  wire                    ev_servo_reject;
  wire                    ev_servo_state;
  wire                    ev_node_full;
  wire [ `TM_NPORT*2-1:0] ev_port_r3;

  // port p: {window restart, no trailer} at 2p
  genvar q;
  generate
    for (q = 0; q < `TM_NPORT; q = q + 1) begin : g_ev_r3
      if (q < 3) begin : g_table
        assign ev_port_r3[2*q+:2] = {ev_window_restart[q], ev_no_trailer[q]};
      end else begin : g_host
        assign ev_port_r3[2*q+:2] = {1'b0, ev_no_trailer[q]};
      end
    end
  endgenerate

  // events of port p, counter k, at bit 14p + k
  wire [13:0] events_a = {
    ev_length_error[0],
    ev_suppressed[0],
    mac_rx_ev_preamble[0],
    ev_own[0],
    ev_untagged[0],
    ev_stale[0],
    mac_rx_ev_oversize[0],
    mac_rx_ev_runt[0],
    mac_rx_ev_fcs[0],
    ev_wrong_lan[0],
    ev_duplicate[0],
    ev_unique[0],
    mac_rx_ev_frame[0],
    mac_tx_ev_frame[0]
  };
  wire [13:0] events_b = {
    ev_length_error[1],
    ev_suppressed[1],
    mac_rx_ev_preamble[1],
    ev_own[1],
    ev_untagged[1],
    ev_stale[1],
    mac_rx_ev_oversize[1],
    mac_rx_ev_runt[1],
    mac_rx_ev_fcs[1],
    ev_wrong_lan[1],
    ev_duplicate[1],
    ev_unique[1],
    mac_rx_ev_frame[1],
    mac_tx_ev_frame[1]
  };
  wire [13:0] events_il = {
    ev_length_error[2],
    ev_suppressed[2],
    il_ev_preamble,
    ev_own[2],
    ev_untagged[2],
    ev_stale[2],
    il_ev_oversize,
    il_ev_runt,
    il_ev_fcs,
    ev_wrong_lan[2],
    ev_duplicate[2],
    ev_unique[2],
    il_ev_rx,
    il_ev_tx
  };
  wire [13:0] events_host = {
    ev_length_error[3],
    ev_suppressed[3],
    host_ev_preamble,
    ev_own[3],
    ev_untagged[3],
    ev_stale[3],
    host_ev_oversize,
    host_ev_runt,
    host_ev_fcs,
    ev_wrong_lan[3],
    ev_duplicate[3],
    ev_unique[3],
    host_ev_rx,
    host_ev_tx
  };

  tm_host_regs u_regs (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .init_done           (init_done),
      .buf_free            (free_cells),
      .cfg_port_enable     (cfg_port_enable),
      .cfg_mode            (cfg_mode),
      .cfg_own_mac         (cfg_own_mac),
      .cfg_max_len         (cfg_max_len),
      .cfg_aging           (cfg_aging),
      .cfg_suppress_age    (cfg_suppress_age),
      .cfg_ptp_class       (cfg_ptp_class),
      .cfg_sup_class       (cfg_sup_class),
      .cfg_host_addr       (cfg_host_addr),
      .cfg_pcp_map         (cfg_pcp_map),
      .cfg_strict          (cfg_strict),
      .cfg_quantum         (cfg_quantum),
      .cfg_reserve         (cfg_reserve),
      .cfg_limit           (cfg_limit),
      .cfg_phy_rx_lat      (cfg_phy_rx_lat),
      .cfg_phy_tx_lat      (cfg_phy_tx_lat),
      .cfg_phc_addend      (cfg_phc_addend),
      .phc_set_valid       (phc_set_valid),
      .phc_set_sec         (phc_set_sec),
      .phc_set_ns          (phc_set_ns),
      .phc_step_valid      (phc_step_valid),
      .phc_step_sec        (phc_step_sec),
      .phc_step_ns         (phc_step_ns),
      .time_bus            (time_bus),
      .cfg_clock_state     (cfg_clock_state),
      .cfg_pps_enable      (cfg_pps_enable),
      .cfg_pps_width       (cfg_pps_width),
      .cfg_clock_id        (cfg_clock_id),
      .cfg_ptp_domain      (cfg_ptp_domain),
      .cfg_ptp_sdo         (cfg_ptp_sdo),
      .cfg_ptp_log_interval(cfg_ptp_log_interval),
      .cap_count           (cap_count),
      .cap_head            (cap_head),
      .cap_pop             (cap_pop),
      .ev_cap_overflow     (ev_cap_overflow),
      .cfg_tc_enable       (cfg_tc_enable),
      .cfg_tc_age          (cfg_tc_age),
      .cfg_asym            (cfg_asym),
      .cfg_pd_resp_enable  (cfg_pd_resp_enable),
      .cfg_pd_init_enable  (cfg_pd_init_enable),
      .cfg_pd_one_step     (cfg_pd_one_step),
      .cfg_pd_avg_depth    (cfg_pd_avg_depth),
      .cfg_pd_interval     (cfg_pd_interval),
      .cfg_pd_max_delay    (cfg_pd_max_delay),
      .cfg_pd_min_delay    (cfg_pd_min_delay),
      .cfg_pd_loss_limit   (cfg_pd_loss_limit),
      .pd_restart          (pd_restart),
      .pd_delay            (pd_delay),
      .pd_nrr              (pd_nrr),
      .pd_delay_valid      (pd_delay_valid),
      .pd_nrr_valid        (pd_nrr_valid),
      .pd_pending          (pd_pending),
      .ts_valid            (mac_tx_ts_valid),
      .ts_tag              (mac_tx_ts_tag),
      .ts_time             (mac_tx_ts_time),
      .ev_port             ({events_host, events_il, events_b, events_a}),
      .ev_tail_drop        (ev_tail_drop),
      .ev_evict            (ev_evict),
      .ev_orphan           (ev_orphan),
      .ev_replace          (ev_replace),
      .ev_pd               (ev_pd),
      .cfg_prp_keep        (cfg_prp_keep),
      .cfg_redbox_lan      (cfg_redbox_lan),
      .cfg_netid           (cfg_netid),
      .cfg_skew_time       (cfg_skew_time),
      .mode_sweep          (mode_sweep),
      .servo_active        (servo_active),
      .servo_clock_state   (servo_clock_state),
      .reg_wr_valid        (reg_wr_valid),
      .reg_wr_addr         (reg_wr_addr),
      .reg_wr_data         (reg_wr_data),
      .reg_wr_strb         (reg_wr_strb),
      .reg_rd_valid        (reg_rd_valid),
      .reg_rd_addr         (reg_rd_addr),
      .servo_rd_hit        (servo_rd_hit),
      .servo_rd_data       (servo_rd_data),
      .sup_rd_hit          (sup_rd_hit),
      .sup_rd_data         (sup_rd_data),
      .ev_port_r3          (ev_port_r3),
      .ev_servo            (ev_servo),
      .ev_sup              (ev_sup),
      .ev_ring_break       (ev_ring_break),
      .ev_servo_reject     (ev_servo_reject),
      .ev_servo_state      (ev_servo_state),
      .ev_node_full        (ev_node_full)
  );

  // ===========================================================================
  // Supervision and node table
  // ===========================================================================
  wire                  redbox_mode = (cfg_mode == `TM_MODE_REDBOX_SAN) |
                                      (cfg_mode == `TM_MODE_REDBOX_PRP);

  tm_supervision u_supervision (
      .clk          (clk),
      .rst          (rst),
      .reg_wr_valid (reg_wr_valid),
      .reg_wr_addr  (reg_wr_addr),
      .reg_wr_data  (reg_wr_data),
      .reg_wr_strb  (reg_wr_strb),
      .reg_rd_valid (reg_rd_valid),
      .reg_rd_addr  (reg_rd_addr),
      .reg_rd_hit   (sup_rd_hit),
      .reg_rd_data  (sup_rd_data),
      .cfg_mode     (cfg_mode),
      .cfg_own_mac  (cfg_own_mac),
      .cfg_sup_class(cfg_sup_class),
      .cfg_il_enable(cfg_port_enable[`TM_DEST_IL]),
      .sweep_start  (mode_sweep),
      .init_done    (sup_init_done),
      .rx_valid     (rx_valid),
      .rx_data      (rx_data),
      .rx_keep      (rx_keep),
      .rx_sof       (rx_sof),
      .rx_eof       (rx_eof),
      .rx_status    (rx_status),
      .learn_valid  (hdr_valid[2] & redbox_mode),
      .learn_mac    (hdr[2*`TM_HDR_W+48+:48]),
      .m_sup_tdata  (sup_tdata),
      .m_sup_tkeep  (sup_tkeep),
      .m_sup_tlast  (sup_tlast),
      .m_sup_tuser  (sup_tuser),
      .m_sup_tvalid (sup_tvalid),
      .m_sup_tready (sup_tready),
      .ev_count     (ev_sup),
      .ev_ring_break(ev_ring_break),
      .ev_node_full (ev_node_full)
  );

  // ===========================================================================
  // Servo and time-source monitor
  // ===========================================================================
  wire [`TM_SERVO_STATE_W-1:0] servo_state_unused;

  tm_servo u_servo (
      .clk               (clk),
      .rst               (rst),
      .reg_wr_valid      (reg_wr_valid),
      .reg_wr_addr       (reg_wr_addr),
      .reg_wr_data       (reg_wr_data),
      .reg_wr_strb       (reg_wr_strb),
      .reg_rd_valid      (reg_rd_valid),
      .reg_rd_addr       (reg_rd_addr),
      .reg_rd_hit        (servo_rd_hit),
      .reg_rd_data       (servo_rd_data),
      .rx_valid          (rx_valid),
      .rx_data           (rx_data),
      .rx_keep           (rx_keep),
      .rx_sof            (rx_sof),
      .rx_eof            (rx_eof),
      .rx_status         (rx_status),
      .rx_ts             (rx_ts),
      .pd_delay          (pd_delay),
      .asym              (cfg_asym),
      .cfg_nominal_addend(cfg_phc_addend),
      .pps_cap_valid     (pps_cap_valid),
      .pps_cap_time      (pps_cap_time),
      .srv_active        (servo_active),
      .srv_addend        (srv_addend),
      .srv_step_valid    (srv_step_valid),
      .srv_step_sec      (srv_step_sec),
      .srv_step_ns       (srv_step_ns),
      .clock_state       (servo_clock_state),
      .state             (servo_state_unused),
      .ev_count          (ev_servo),
      .ev_reject         (ev_servo_reject),
      .ev_state_change   (ev_servo_state)
  );

endmodule
