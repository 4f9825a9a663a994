// =============================================================================
// tm_ring_port.v : one ring port's MACs, editor and peer delay
// =============================================================================
`include "tm_defs.vh"

module tm_ring_port #(
    parameter [15:0] PORT_NUMBER = 16'd1
) (
    input wire clk,
    input wire rst,

    // port configuration
    input wire                  cfg_enable,
    input wire                  sweep_start,
    input wire [ `TM_LEN_W-1:0] cfg_max_len,
    input wire [ `TM_LAT_W-1:0] cfg_rx_latency,
    input wire [ `TM_LAT_W-1:0] cfg_tx_latency,
    input wire [`TM_TIME_W-1:0] time_bus,
    input wire [ `TM_RAW_W-1:0] raw_bus,

    // peer-delay configuration
    input wire        cfg_pd_resp_enable,
    input wire        cfg_pd_init_enable,
    input wire        cfg_pd_one_step,
    input wire [ 3:0] cfg_pd_avg_depth,
    input wire [31:0] cfg_pd_interval,
    input wire [31:0] cfg_pd_max_delay,
    input wire [31:0] cfg_pd_min_delay,
    input wire [ 7:0] cfg_pd_loss_limit,
    input wire [63:0] cfg_clock_id,
    input wire [ 7:0] cfg_ptp_domain,
    input wire [ 3:0] cfg_ptp_sdo,
    input wire [ 7:0] cfg_ptp_log_interval,
    input wire [47:0] cfg_own_mac,
    input wire        cfg_pd_restart,

    // link delay and asymmetry of the other ring port, added to frames it forwards here
    input wire [31:0] in_link_delay,
    input wire [31:0] in_asym,

    // XGMII
    input  wire [31:0] xgmii_rxd,
    input  wire [ 3:0] xgmii_rxc,
    output wire [31:0] xgmii_txd,
    output wire [ 3:0] xgmii_txc,

    // receive stream
    output wire                  m_rx_valid,
    output wire [`TM_DATA_W-1:0] m_rx_data,
    output wire [`TM_KEEP_W-1:0] m_rx_keep,
    output wire                  m_rx_sof,
    output wire                  m_rx_eof,
    output wire [`TM_STAT_W-1:0] m_rx_status,
    output wire [`TM_TIME_W-1:0] m_rx_ts,
    output wire [ `TM_RAW_W-1:0] m_rx_raw,
    output wire [ `TM_LEN_W-1:0] m_rx_max_len,

    // egress stream from the frame editor
    input  wire                  s_eg_valid,
    output wire                  s_eg_ready,
    input  wire [`TM_DATA_W-1:0] s_eg_data,
    input  wire [`TM_KEEP_W-1:0] s_eg_keep,
    input  wire                  s_eg_sof,
    input  wire                  s_eg_eof,
    input  wire [`TM_STAT_W-1:0] s_eg_status,
    input  wire [`TM_DESC_W-1:0] s_eg_desc,
    input  wire [ `TM_RAW_W-1:0] s_eg_raw,

    // local frames into the switch
    output wire                  m_loc_valid,
    input  wire                  m_loc_ready,
    output wire [`TM_DATA_W-1:0] m_loc_data,
    output wire [`TM_KEEP_W-1:0] m_loc_keep,
    output wire                  m_loc_sof,
    output wire                  m_loc_eof,
    output wire [           7:0] m_loc_tag,
    output wire                  m_loc_ts_req,
    output wire                  m_loc_edit,

    // residence table of this egress
    output wire                      tbl_fill_valid,
    output wire [  `TM_TC_IDX_W-1:0] tbl_fill_idx,
    output wire [`TM_TC_DELTA_W-1:0] tbl_fill_delta,
    output wire                      tbl_rd_valid,
    output wire [  `TM_TC_IDX_W-1:0] tbl_rd_idx,
    input  wire [`TM_TC_DELTA_W-1:0] tbl_rd_delta,

    // host transmit timestamps
    output wire                  ts_valid,
    output wire [           8:0] ts_tag,
    output wire [`TM_TIME_W-1:0] ts_time,

    // peer-delay results
    output wire [31:0] pd_delay,
    output wire [31:0] pd_nrr,
    output wire        pd_delay_valid,
    output wire        pd_nrr_valid,
    output wire        pd_pending,

    // events
    output wire       ev_rx_frame,
    output wire       ev_rx_fcs,
    output wire       ev_rx_runt,
    output wire       ev_rx_oversize,
    output wire       ev_rx_preamble,
    output wire                  ev_tx_frame,
    output wire [`TM_NCLASS-1:0] ev_tx_drop,
    output wire [           5:0] ev_pd
);

  // ===========================================================================
  // Receive MAC
  // ===========================================================================
  wire ev_xgmii_unused;

  tm_mac_rx u_mac_rx (
      .clk            (clk),
      .rst            (rst),
      .cfg_enable     (cfg_enable),
      .cfg_max_len    (cfg_max_len),
      .cfg_rx_latency (cfg_rx_latency),
      .time_bus       (time_bus),
      .raw_bus        (raw_bus),
      .xgmii_rxd      (xgmii_rxd),
      .xgmii_rxc      (xgmii_rxc),
      .m_valid        (m_rx_valid),
      .m_data         (m_rx_data),
      .m_keep         (m_rx_keep),
      .m_sof          (m_rx_sof),
      .m_eof          (m_rx_eof),
      .m_status       (m_rx_status),
      .m_ts           (m_rx_ts),
      .m_raw          (m_rx_raw),
      .m_max_len      (m_rx_max_len),
      .ev_frame       (ev_rx_frame),
      .ev_fcs_err     (ev_rx_fcs),
      .ev_runt        (ev_rx_runt),
      .ev_oversize    (ev_rx_oversize),
      .ev_bad_preamble(ev_rx_preamble),
      .ev_xgmii_err   (ev_xgmii_unused)
  );

  // ===========================================================================
  // Transparent-clock editor
  // ===========================================================================
  wire                     tx_valid;
  wire                     tx_ready;
  wire [   `TM_DATA_W-1:0] tx_data;
  wire [   `TM_KEEP_W-1:0] tx_keep;
  wire                     tx_sof;
  wire                     tx_eof;
  wire [   `TM_STAT_W-1:0] tx_status;
  wire [   `TM_DESC_W-1:0] tx_desc;
  wire                     mac_ts_valid;
  wire [   `TM_TIME_W-1:0] mac_ts_time;
  wire [    `TM_RAW_W-1:0] mac_ts_raw;
  wire [`TM_MAC_TAG_W-1:0] mac_ts_tag;

  tm_tc_edit u_tc_edit (
      .clk           (clk),
      .rst           (rst),
      .in_link_delay (in_link_delay),
      .in_asym       (in_asym),
      .s_valid       (s_eg_valid),
      .s_ready       (s_eg_ready),
      .s_data        (s_eg_data),
      .s_keep        (s_eg_keep),
      .s_sof         (s_eg_sof),
      .s_eof         (s_eg_eof),
      .s_status      (s_eg_status),
      .s_desc        (s_eg_desc),
      .s_raw         (s_eg_raw),
      .m_valid       (tx_valid),
      .m_ready       (tx_ready),
      .m_data        (tx_data),
      .m_keep        (tx_keep),
      .m_sof         (tx_sof),
      .m_eof         (tx_eof),
      .m_status      (tx_status),
      .m_desc        (tx_desc),
      .mac_ts_valid  (mac_ts_valid),
      .mac_ts_raw    (mac_ts_raw),
      .tbl_fill_valid(tbl_fill_valid),
      .tbl_fill_idx  (tbl_fill_idx),
      .tbl_fill_delta(tbl_fill_delta),
      .tbl_rd_valid  (tbl_rd_valid),
      .tbl_rd_idx    (tbl_rd_idx),
      .tbl_rd_delta  (tbl_rd_delta)
  );

  // ===========================================================================
  // Transmit MAC
  // ===========================================================================
  wire ev_underrun_unused;
  wire mac_drop;

  tm_mac_tx u_mac_tx (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .sweep_start(sweep_start),
      .cfg_tx_latency(cfg_tx_latency),
      .time_bus(time_bus),
      .raw_bus(raw_bus),
      .s_valid(tx_valid),
      .s_ready(tx_ready),
      .s_data(tx_data),
      .s_keep(tx_keep),
      .s_sof(tx_sof),
      .s_eof(tx_eof),
      .s_status(tx_status),
      .s_tag({tx_desc[`TM_DESC_LOCAL], tx_desc[`TM_DESC_TS_REQ], tx_desc[`TM_DESC_HOST_TAG]}),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc),
      .ts_valid(mac_ts_valid),
      .ts_time(mac_ts_time),
      .ts_raw(mac_ts_raw),
      .ts_tag(mac_ts_tag),
      .ev_frame(ev_tx_frame),
      .ev_underrun(ev_underrun_unused),
      .ev_drop(mac_drop)
  );

  // frames the MAC drops count as tail drops of their class, local frames apart
  reg [`TM_CLASS_W-1:0] drop_class_reg;
  reg                   drop_local_reg;

  always @(posedge clk) begin
    if (tx_valid && tx_ready && tx_sof) begin
      drop_class_reg <= tx_desc[`TM_DESC_CLASS];
      drop_local_reg <= tx_desc[`TM_DESC_LOCAL];
    end
  end

  assign ev_tx_drop = (mac_drop && !drop_local_reg) ? ({{(`TM_NCLASS - 1) {1'b0}}, 1'b1} << drop_class_reg) :
                                                      {`TM_NCLASS{1'b0}};

  // reports of local frames go to the peer-delay engine, the rest to the host
  wire report_local = mac_ts_valid & mac_ts_tag[`TM_MAC_TAG_LOCAL];

  assign ts_valid = mac_ts_valid & ~mac_ts_tag[`TM_MAC_TAG_LOCAL];
  assign ts_tag   = mac_ts_tag[8:0];
  assign ts_time  = mac_ts_time;

  // ===========================================================================
  // Peer delay
  // ===========================================================================
  tm_pdelay #(
      .PORT_NUMBER(PORT_NUMBER)
  ) u_pdelay (
      .clk              (clk),
      .rst              (rst),
      .cfg_resp_enable  (cfg_pd_resp_enable),
      .cfg_init_enable  (cfg_pd_init_enable),
      .cfg_resp_one_step(cfg_pd_one_step),
      .cfg_avg_depth    (cfg_pd_avg_depth),
      .cfg_interval     (cfg_pd_interval),
      .cfg_max_delay    (cfg_pd_max_delay),
      .cfg_min_delay    (cfg_pd_min_delay),
      .cfg_loss_limit   (cfg_pd_loss_limit),
      .cfg_clock_id     (cfg_clock_id),
      .cfg_domain       (cfg_ptp_domain),
      .cfg_sdo_id       (cfg_ptp_sdo),
      .cfg_log_interval (cfg_ptp_log_interval),
      .cfg_own_mac      (cfg_own_mac),
      .cfg_restart      (cfg_pd_restart),
      .s_valid          (m_rx_valid),
      .s_data           (m_rx_data),
      .s_keep           (m_rx_keep),
      .s_sof            (m_rx_sof),
      .s_eof            (m_rx_eof),
      .s_status         (m_rx_status),
      .s_ts             (m_rx_ts),
      .s_raw            (m_rx_raw),
      .m_loc_valid      (m_loc_valid),
      .m_loc_ready      (m_loc_ready),
      .m_loc_data       (m_loc_data),
      .m_loc_keep       (m_loc_keep),
      .m_loc_sof        (m_loc_sof),
      .m_loc_eof        (m_loc_eof),
      .m_loc_tag        (m_loc_tag),
      .m_loc_ts_req     (m_loc_ts_req),
      .m_loc_edit       (m_loc_edit),
      .ts_valid         (report_local),
      .ts_tag           (mac_ts_tag[`TM_MAC_TAG_ID]),
      .ts_time          (mac_ts_time),
      .ts_raw           (mac_ts_raw),
      .link_delay       (pd_delay),
      .nrr              (pd_nrr),
      .delay_valid      (pd_delay_valid),
      .nrr_valid        (pd_nrr_valid),
      .resp_pending     (pd_pending),
      .ev_lost          (ev_pd[0]),
      .ev_double        (ev_pd[1]),
      .ev_bound         (ev_pd[2]),
      .ev_busy          (ev_pd[3]),
      .ev_restart       (ev_pd[4]),
      .ev_answered      (ev_pd[5])
  );

endmodule
