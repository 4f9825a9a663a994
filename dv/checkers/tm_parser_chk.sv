// =============================================================================
// tm_parser_chk.sv : assertions for tm_parser
// =============================================================================
`include "tm_defs.vh"

module tm_parser_chk (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire s_ready,
    input wire s_sof,
    input wire s_eof,
    input wire hdr_valid,
    input wire ptp_valid,
    input wire end_valid,
    input wire [`TM_LEN_W-1:0] end_len,
    input wire [`TM_RCT_W-1:0] end_rct,
    input wire in_frame_reg,
    input wire hdr_done_reg
);

  // ---------------------------------------------------------------------------
  // Frame bookkeeping
  // ---------------------------------------------------------------------------
  // open counts header pulses not yet matched by an end pulse
  reg [1:0] open_reg;
  reg       ptp_seen_reg;
  always @(posedge clk) begin
    if (rst) begin
      open_reg     <= 2'd0;
      ptp_seen_reg <= 1'b0;
    end else begin
      open_reg <= open_reg + {1'b0, hdr_valid} - {1'b0, end_valid};
      if (end_valid) ptp_seen_reg <= 1'b0;
      else if (ptp_valid) ptp_seen_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse order
  // ---------------------------------------------------------------------------
  a_end_after_hdr :
  assert property (@(posedge clk) disable iff (rst) end_valid |-> (open_reg == 2'd1 && !hdr_valid) || (open_reg == 2'd0 && hdr_valid))
  else $error("tm_parser_chk: end pulse without its header");

  a_one_hdr :
  assert property (@(posedge clk) disable iff (rst) hdr_valid |-> open_reg == 2'd0)
  else $error("tm_parser_chk: second header inside a frame");

  a_ptp_inside :
  assert property (@(posedge clk) disable iff (rst) ptp_valid |-> (open_reg == 2'd1 || hdr_valid) && !ptp_seen_reg)
  else $error("tm_parser_chk: PTP pulse outside a frame or repeated");

  // ---------------------------------------------------------------------------
  // Trailer record
  // ---------------------------------------------------------------------------
  wire [`TM_LEN_W-1:0] rct_size = {2'b00, end_rct[`TM_RCT_SIZE]};

  a_rct_valid_suffix :
  assert property (@(posedge clk) disable iff (rst) end_valid && end_rct[`TM_RCT_VALID] |-> end_rct[`TM_RCT_SUFFIX])
  else $error("tm_parser_chk: valid trailer without its suffix");

  a_rct_valid_size :
  assert property (@(posedge clk) disable iff (rst) end_valid && end_rct[`TM_RCT_VALID] |-> rct_size >= 14'd6 && (rct_size + 14'd14 == end_len || rct_size + 14'd18 == end_len))
  else $error("tm_parser_chk: valid trailer whose size does not fit the length");

  a_rct_room :
  assert property (@(posedge clk) disable iff (rst) end_valid && end_len < 14'd20 |-> end_rct == {`TM_RCT_W{1'b0}})
  else $error("tm_parser_chk: trailer record of a frame too short to hold one");

  // ---------------------------------------------------------------------------
  // Stream framing
  // ---------------------------------------------------------------------------
  a_no_nested_sof :
  assert property (@(posedge clk) disable iff (rst) (s_valid && s_ready && s_sof) |-> !in_frame_reg)
  else $error("tm_parser_chk: start of frame inside an open frame");

endmodule

bind tm_parser tm_parser_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .s_sof       (s_sof),
    .s_eof       (s_eof),
    .hdr_valid   (hdr_valid),
    .ptp_valid   (ptp_valid),
    .end_valid   (end_valid),
    .end_len     (end_len),
    .end_rct     (end_rct),
    .in_frame_reg(in_frame_reg),
    .hdr_done_reg(hdr_done_reg)
);
