// =============================================================================
// tb_frame_edit.v : ring, interlink and host editors side by side
// =============================================================================
`include "tm_defs.vh"

module tb_frame_edit (
    input wire clk,
    input wire rst,

    // mode, shared by the three instances
    input wire [`TM_MODE_W-1:0] cfg_mode,
    input wire                  cfg_prp_keep,
    input wire [           2:0] cfg_netid,
    input wire                  cfg_redbox_lan,

    // ring instance, A or B by the descriptor's PATH
    input  wire                  ring_s_valid,
    output wire                  ring_s_ready,
    input  wire [`TM_DATA_W-1:0] ring_s_data,
    input  wire [`TM_KEEP_W-1:0] ring_s_keep,
    input  wire                  ring_s_sof,
    input  wire                  ring_s_eof,
    input  wire [`TM_STAT_W-1:0] ring_s_status,
    input  wire [`TM_DESC_W-1:0] ring_s_desc,
    input  wire [`TM_TIME_W-1:0] ring_s_ts,
    input  wire [ `TM_RAW_W-1:0] ring_s_raw,
    output wire                  ring_m_valid,
    input  wire                  ring_m_ready,
    output wire [`TM_DATA_W-1:0] ring_m_data,
    output wire [`TM_KEEP_W-1:0] ring_m_keep,
    output wire                  ring_m_sof,
    output wire                  ring_m_eof,
    output wire [`TM_STAT_W-1:0] ring_m_status,
    output wire [`TM_DESC_W-1:0] ring_m_desc,
    output wire [`TM_TIME_W-1:0] ring_m_ts,
    output wire [ `TM_RAW_W-1:0] ring_m_raw,

    // interlink instance
    input  wire                  il_s_valid,
    output wire                  il_s_ready,
    input  wire [`TM_DATA_W-1:0] il_s_data,
    input  wire [`TM_KEEP_W-1:0] il_s_keep,
    input  wire                  il_s_sof,
    input  wire                  il_s_eof,
    input  wire [`TM_STAT_W-1:0] il_s_status,
    input  wire [`TM_DESC_W-1:0] il_s_desc,
    input  wire [`TM_TIME_W-1:0] il_s_ts,
    input  wire [ `TM_RAW_W-1:0] il_s_raw,
    output wire                  il_m_valid,
    input  wire                  il_m_ready,
    output wire [`TM_DATA_W-1:0] il_m_data,
    output wire [`TM_KEEP_W-1:0] il_m_keep,
    output wire                  il_m_sof,
    output wire                  il_m_eof,
    output wire [`TM_STAT_W-1:0] il_m_status,
    output wire [`TM_DESC_W-1:0] il_m_desc,
    output wire [`TM_TIME_W-1:0] il_m_ts,
    output wire [ `TM_RAW_W-1:0] il_m_raw,

    // host instance
    input  wire                  host_s_valid,
    output wire                  host_s_ready,
    input  wire [`TM_DATA_W-1:0] host_s_data,
    input  wire [`TM_KEEP_W-1:0] host_s_keep,
    input  wire                  host_s_sof,
    input  wire                  host_s_eof,
    input  wire [`TM_STAT_W-1:0] host_s_status,
    input  wire [`TM_DESC_W-1:0] host_s_desc,
    input  wire [`TM_TIME_W-1:0] host_s_ts,
    input  wire [ `TM_RAW_W-1:0] host_s_raw,
    output wire                  host_m_valid,
    input  wire                  host_m_ready,
    output wire [`TM_DATA_W-1:0] host_m_data,
    output wire [`TM_KEEP_W-1:0] host_m_keep,
    output wire                  host_m_sof,
    output wire                  host_m_eof,
    output wire [`TM_STAT_W-1:0] host_m_status,
    output wire [`TM_DESC_W-1:0] host_m_desc,
    output wire [`TM_TIME_W-1:0] host_m_ts,
    output wire [ `TM_RAW_W-1:0] host_m_raw
);

  tm_frame_edit #(
      .RING(1),
      .HOST(0)
  ) u_ring (
      .clk           (clk),
      .rst           (rst),
      .cfg_mode      (cfg_mode),
      .cfg_prp_keep  (cfg_prp_keep),
      .cfg_netid     (cfg_netid),
      .cfg_redbox_lan(cfg_redbox_lan),
      .s_valid       (ring_s_valid),
      .s_ready       (ring_s_ready),
      .s_data        (ring_s_data),
      .s_keep        (ring_s_keep),
      .s_sof         (ring_s_sof),
      .s_eof         (ring_s_eof),
      .s_status      (ring_s_status),
      .s_desc        (ring_s_desc),
      .s_ts          (ring_s_ts),
      .s_raw         (ring_s_raw),
      .m_valid       (ring_m_valid),
      .m_ready       (ring_m_ready),
      .m_data        (ring_m_data),
      .m_keep        (ring_m_keep),
      .m_sof         (ring_m_sof),
      .m_eof         (ring_m_eof),
      .m_status      (ring_m_status),
      .m_desc        (ring_m_desc),
      .m_ts          (ring_m_ts),
      .m_raw         (ring_m_raw)
  );

  tm_frame_edit #(
      .RING(0),
      .HOST(0)
  ) u_il (
      .clk           (clk),
      .rst           (rst),
      .cfg_mode      (cfg_mode),
      .cfg_prp_keep  (cfg_prp_keep),
      .cfg_netid     (cfg_netid),
      .cfg_redbox_lan(cfg_redbox_lan),
      .s_valid       (il_s_valid),
      .s_ready       (il_s_ready),
      .s_data        (il_s_data),
      .s_keep        (il_s_keep),
      .s_sof         (il_s_sof),
      .s_eof         (il_s_eof),
      .s_status      (il_s_status),
      .s_desc        (il_s_desc),
      .s_ts          (il_s_ts),
      .s_raw         (il_s_raw),
      .m_valid       (il_m_valid),
      .m_ready       (il_m_ready),
      .m_data        (il_m_data),
      .m_keep        (il_m_keep),
      .m_sof         (il_m_sof),
      .m_eof         (il_m_eof),
      .m_status      (il_m_status),
      .m_desc        (il_m_desc),
      .m_ts          (il_m_ts),
      .m_raw         (il_m_raw)
  );

  tm_frame_edit #(
      .RING(0),
      .HOST(1)
  ) u_host (
      .clk           (clk),
      .rst           (rst),
      .cfg_mode      (cfg_mode),
      .cfg_prp_keep  (cfg_prp_keep),
      .cfg_netid     (cfg_netid),
      .cfg_redbox_lan(cfg_redbox_lan),
      .s_valid       (host_s_valid),
      .s_ready       (host_s_ready),
      .s_data        (host_s_data),
      .s_keep        (host_s_keep),
      .s_sof         (host_s_sof),
      .s_eof         (host_s_eof),
      .s_status      (host_s_status),
      .s_desc        (host_s_desc),
      .s_ts          (host_s_ts),
      .s_raw         (host_s_raw),
      .m_valid       (host_m_valid),
      .m_ready       (host_m_ready),
      .m_data        (host_m_data),
      .m_keep        (host_m_keep),
      .m_sof         (host_m_sof),
      .m_eof         (host_m_eof),
      .m_status      (host_m_status),
      .m_desc        (host_m_desc),
      .m_ts          (host_m_ts),
      .m_raw         (host_m_raw)
  );

endmodule
