// =============================================================================
// tb_tc_edit.v : correction editor in front of a transmit MAC
// =============================================================================
`include "tm_defs.vh"

module tb_tc_edit (
    input wire clk,
    input wire rst,

    // editor side
    input  wire [     `TM_LAT_W-1:0] in_link_delay,
    input  wire [     `TM_LAT_W-1:0] in_asym,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [    `TM_DATA_W-1:0] s_data,
    input  wire [    `TM_KEEP_W-1:0] s_keep,
    input  wire                      s_sof,
    input  wire                      s_eof,
    input  wire [    `TM_STAT_W-1:0] s_status,
    input  wire [    `TM_DESC_W-1:0] s_desc,
    input  wire [     `TM_RAW_W-1:0] s_raw,
    output wire                      tbl_fill_valid,
    output wire [  `TM_TC_IDX_W-1:0] tbl_fill_idx,
    output wire [`TM_TC_DELTA_W-1:0] tbl_fill_delta,
    output wire                      tbl_rd_valid,
    output wire [  `TM_TC_IDX_W-1:0] tbl_rd_idx,
    input  wire [`TM_TC_DELTA_W-1:0] tbl_rd_delta,

    // MAC side
    input  wire                     cfg_enable,
    input  wire [    `TM_LAT_W-1:0] cfg_tx_latency,
    input  wire [   `TM_TIME_W-1:0] time_bus,
    input  wire [    `TM_RAW_W-1:0] raw_bus,
    output wire [             31:0] xgmii_txd,
    output wire [              3:0] xgmii_txc,
    output wire                     ts_valid,
    output wire [   `TM_TIME_W-1:0] ts_time,
    output wire [    `TM_RAW_W-1:0] ts_raw,
    output wire [`TM_MAC_TAG_W-1:0] ts_tag,

    // stream between the two, for the delay measurement
    output wire m_valid,
    output wire m_ready,
    output wire m_sof
);

  wire [`TM_DATA_W-1:0] m_data;
  wire [`TM_KEEP_W-1:0] m_keep;
  wire                  m_eof;
  wire [`TM_STAT_W-1:0] m_status;
  wire [`TM_DESC_W-1:0] m_desc;
  wire                  ev_frame_unused;
  wire                  ev_underrun_unused;

  tm_tc_edit u_edit (
      .clk           (clk),
      .rst           (rst),
      .in_link_delay (in_link_delay),
      .in_asym       (in_asym),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (s_data),
      .s_keep        (s_keep),
      .s_sof         (s_sof),
      .s_eof         (s_eof),
      .s_status      (s_status),
      .s_desc        (s_desc),
      .s_raw         (s_raw),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .m_keep        (m_keep),
      .m_sof         (m_sof),
      .m_eof         (m_eof),
      .m_status      (m_status),
      .m_desc        (m_desc),
      .mac_ts_valid  (ts_valid),
      .mac_ts_raw    (ts_raw),
      .tbl_fill_valid(tbl_fill_valid),
      .tbl_fill_idx  (tbl_fill_idx),
      .tbl_fill_delta(tbl_fill_delta),
      .tbl_rd_valid  (tbl_rd_valid),
      .tbl_rd_idx    (tbl_rd_idx),
      .tbl_rd_delta  (tbl_rd_delta)
  );

  tm_mac_tx u_mac (
      .clk           (clk),
      .rst           (rst),
      .cfg_enable    (cfg_enable),
      .cfg_tx_latency(cfg_tx_latency),
      .time_bus      (time_bus),
      .raw_bus       (raw_bus),
      .s_valid       (m_valid),
      .s_ready       (m_ready),
      .s_data        (m_data),
      .s_keep        (m_keep),
      .s_sof         (m_sof),
      .s_eof         (m_eof),
      .s_status      (m_status),
      .s_tag         ({m_desc[`TM_DESC_LOCAL], m_desc[`TM_DESC_TS_REQ], m_desc[`TM_DESC_HOST_TAG]}),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .ts_valid      (ts_valid),
      .ts_time       (ts_time),
      .ts_raw        (ts_raw),
      .ts_tag        (ts_tag),
      .ev_frame      (ev_frame_unused),
      .ev_underrun   (ev_underrun_unused)
  );

endmodule
