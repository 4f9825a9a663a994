// =============================================================================
// tb_frame_edit.v : ring and stream editor instances side by side
// =============================================================================
`include "tm_defs.vh"

module tb_frame_edit (
    input wire clk,
    input wire rst,

    // ring instance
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
    input  wire                  strip_s_valid,
    output wire                  strip_s_ready,
    input  wire [`TM_DATA_W-1:0] strip_s_data,
    input  wire [`TM_KEEP_W-1:0] strip_s_keep,
    input  wire                  strip_s_sof,
    input  wire                  strip_s_eof,
    input  wire [`TM_STAT_W-1:0] strip_s_status,
    input  wire [`TM_DESC_W-1:0] strip_s_desc,
    input  wire [`TM_TIME_W-1:0] strip_s_ts,
    input  wire [ `TM_RAW_W-1:0] strip_s_raw,
    output wire                  strip_m_valid,
    input  wire                  strip_m_ready,
    output wire [`TM_DATA_W-1:0] strip_m_data,
    output wire [`TM_KEEP_W-1:0] strip_m_keep,
    output wire                  strip_m_sof,
    output wire                  strip_m_eof,
    output wire [`TM_STAT_W-1:0] strip_m_status,
    output wire [`TM_DESC_W-1:0] strip_m_desc,
    output wire [`TM_TIME_W-1:0] strip_m_ts,
    output wire [ `TM_RAW_W-1:0] strip_m_raw
);

  tm_frame_edit #(
      .RING(1)
  ) u_ring (
      .clk     (clk),
      .rst     (rst),
      .s_valid (ring_s_valid),
      .s_ready (ring_s_ready),
      .s_data  (ring_s_data),
      .s_keep  (ring_s_keep),
      .s_sof   (ring_s_sof),
      .s_eof   (ring_s_eof),
      .s_status(ring_s_status),
      .s_desc  (ring_s_desc),
      .s_ts    (ring_s_ts),
      .s_raw   (ring_s_raw),
      .m_valid (ring_m_valid),
      .m_ready (ring_m_ready),
      .m_data  (ring_m_data),
      .m_keep  (ring_m_keep),
      .m_sof   (ring_m_sof),
      .m_eof   (ring_m_eof),
      .m_status(ring_m_status),
      .m_desc  (ring_m_desc),
      .m_ts    (ring_m_ts),
      .m_raw   (ring_m_raw)
  );

  tm_frame_edit #(
      .RING(0)
  ) u_strip (
      .clk     (clk),
      .rst     (rst),
      .s_valid (strip_s_valid),
      .s_ready (strip_s_ready),
      .s_data  (strip_s_data),
      .s_keep  (strip_s_keep),
      .s_sof   (strip_s_sof),
      .s_eof   (strip_s_eof),
      .s_status(strip_s_status),
      .s_desc  (strip_s_desc),
      .s_ts    (strip_s_ts),
      .s_raw   (strip_s_raw),
      .m_valid (strip_m_valid),
      .m_ready (strip_m_ready),
      .m_data  (strip_m_data),
      .m_keep  (strip_m_keep),
      .m_sof   (strip_m_sof),
      .m_eof   (strip_m_eof),
      .m_status(strip_m_status),
      .m_desc  (strip_m_desc),
      .m_ts    (strip_m_ts),
      .m_raw   (strip_m_raw)
  );

endmodule
