// =============================================================================
// tb_axis.v : testbench top for the AXI4-Stream adapters
// =============================================================================
`include "tm_defs.vh"

module tb_axis (
    input wire clk,
    input wire rst,

    // ingress adapter
    input  wire                  init_done,
    input  wire                  sweep_start,
    input  wire                  cfg_enable,
    input  wire [ `TM_LEN_W-1:0] cfg_max_len,
    input  wire [`TM_DATA_W-1:0] rx_axis_tdata,
    input  wire [`TM_KEEP_W-1:0] rx_axis_tkeep,
    input  wire                  rx_axis_tlast,
    input  wire [ `TM_HTX_W-1:0] rx_axis_tuser,
    input  wire                  rx_axis_tvalid,
    output wire                  rx_axis_tready,
    output wire                  rx_valid,
    input  wire                  rx_ready,
    output wire [`TM_DATA_W-1:0] rx_data,
    output wire [`TM_KEEP_W-1:0] rx_keep,
    output wire                  rx_sof,
    output wire                  rx_eof,
    output wire [`TM_STAT_W-1:0] rx_status,
    output wire                  rx_start_valid,
    output wire [ `TM_HTX_W-1:0] rx_start_side,
    output wire                  rx_end_valid,
    output wire [`TM_STAT_W-1:0] rx_end_status,
    output wire [ `TM_LEN_W-1:0] rx_end_len,
    output wire                  rx_ev_rx,
    output wire                  rx_ev_fcs_error,
    output wire                  rx_ev_runt,
    output wire                  rx_ev_oversize,
    output wire                  rx_ev_bad_preamble,
    output wire                  rx_start_wait,
    input  wire                  rx_start_grant,
    output wire                  rx_start_cancel,
    output wire                  rx_start_return,

    // host egress adapter
    input  wire                  htx_valid,
    output wire                  htx_ready,
    input  wire [`TM_DATA_W-1:0] htx_data,
    input  wire [`TM_KEEP_W-1:0] htx_keep,
    input  wire                  htx_sof,
    input  wire                  htx_eof,
    input  wire [`TM_STAT_W-1:0] htx_status,
    input  wire [`TM_DESC_W-1:0] htx_desc,
    input  wire [`TM_TIME_W-1:0] htx_ts,
    output wire [`TM_DATA_W-1:0] htx_axis_tdata,
    output wire [`TM_KEEP_W-1:0] htx_axis_tkeep,
    output wire                  htx_axis_tlast,
    output wire [ `TM_HRX_W-1:0] htx_axis_tuser,
    output wire                  htx_axis_tvalid,
    input  wire                  htx_axis_tready,
    output wire                  htx_ev_tx,

    // interlink egress adapter
    input  wire                      itx_valid,
    output wire                      itx_ready,
    input  wire [    `TM_DATA_W-1:0] itx_data,
    input  wire [    `TM_KEEP_W-1:0] itx_keep,
    input  wire                      itx_sof,
    input  wire                      itx_eof,
    input  wire [    `TM_STAT_W-1:0] itx_status,
    input  wire [    `TM_DESC_W-1:0] itx_desc,
    input  wire [    `TM_TIME_W-1:0] itx_ts,
    output wire [    `TM_DATA_W-1:0] itx_axis_tdata,
    output wire [    `TM_KEEP_W-1:0] itx_axis_tkeep,
    output wire                      itx_axis_tlast,
    output wire [`TM_IL_TUSER_W-1:0] itx_axis_tuser,
    output wire                      itx_axis_tvalid,
    input  wire                      itx_axis_tready,
    output wire                      itx_ev_tx
);

  tm_axis_rx u_rx (
      .clk            (clk),
      .rst            (rst),
      .cfg_enable     (cfg_enable),
      .init_done      (init_done),
      .sweep_start    (sweep_start),
      .cfg_max_len    (cfg_max_len),
      .s_axis_tdata   (rx_axis_tdata),
      .s_axis_tkeep   (rx_axis_tkeep),
      .s_axis_tlast   (rx_axis_tlast),
      .s_axis_tuser   (rx_axis_tuser),
      .s_axis_tvalid  (rx_axis_tvalid),
      .s_axis_tready  (rx_axis_tready),
      .m_valid        (rx_valid),
      .m_ready        (rx_ready),
      .m_data         (rx_data),
      .m_keep         (rx_keep),
      .m_sof          (rx_sof),
      .m_eof          (rx_eof),
      .m_status       (rx_status),
      .start_valid    (rx_start_valid),
      .start_side     (rx_start_side),
      .end_valid      (rx_end_valid),
      .end_status     (rx_end_status),
      .end_len        (rx_end_len),
      .ev_rx          (rx_ev_rx),
      .ev_fcs_error   (rx_ev_fcs_error),
      .ev_runt        (rx_ev_runt),
      .ev_oversize    (rx_ev_oversize),
      .ev_bad_preamble(rx_ev_bad_preamble),
      .start_wait     (rx_start_wait),
      .start_grant    (rx_start_grant),
      .start_cancel   (rx_start_cancel),
      .start_return   (rx_start_return)
  );

  tm_axis_tx #(
      .HOST(1)
  ) u_host_tx (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (htx_valid),
      .s_ready      (htx_ready),
      .s_data       (htx_data),
      .s_keep       (htx_keep),
      .s_sof        (htx_sof),
      .s_eof        (htx_eof),
      .s_status     (htx_status),
      .s_desc       (htx_desc),
      .s_ts         (htx_ts),
      .m_axis_tdata (htx_axis_tdata),
      .m_axis_tkeep (htx_axis_tkeep),
      .m_axis_tlast (htx_axis_tlast),
      .m_axis_tuser (htx_axis_tuser),
      .m_axis_tvalid(htx_axis_tvalid),
      .m_axis_tready(htx_axis_tready),
      .ev_tx        (htx_ev_tx)
  );

  tm_axis_tx #(
      .HOST(0)
  ) u_il_tx (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (itx_valid),
      .s_ready      (itx_ready),
      .s_data       (itx_data),
      .s_keep       (itx_keep),
      .s_sof        (itx_sof),
      .s_eof        (itx_eof),
      .s_status     (itx_status),
      .s_desc       (itx_desc),
      .s_ts         (itx_ts),
      .m_axis_tdata (itx_axis_tdata),
      .m_axis_tkeep (itx_axis_tkeep),
      .m_axis_tlast (itx_axis_tlast),
      .m_axis_tuser (itx_axis_tuser),
      .m_axis_tvalid(itx_axis_tvalid),
      .m_axis_tready(itx_axis_tready),
      .ev_tx        (itx_ev_tx)
  );

endmodule
