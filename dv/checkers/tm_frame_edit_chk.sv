// =============================================================================
// tm_frame_edit_chk.sv : assertions for tm_frame_edit
// =============================================================================
`include "tm_defs.vh"

module tm_frame_edit_chk #(
    parameter RING = 1
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  s_valid,
    input wire                  s_ready,
    input wire [`TM_DATA_W-1:0] s_data,
    input wire                  m_valid,
    input wire                  m_ready,
    input wire [`TM_DATA_W-1:0] m_data,
    input wire [`TM_KEEP_W-1:0] m_keep,
    input wire                  m_sof,
    input wire                  m_eof,
    input wire                  s_eof,
    input wire                  tag_hold_valid,
    input wire                  tag_tail,
    input wire                  tag_valid,
    input wire                  rct_tail
);

  // ---------------------------------------------------------------------------
  // Output frame tracking
  // ---------------------------------------------------------------------------
  reg open_reg;
  reg [2:0] inside_reg;
  always @(posedge clk) begin
    if (rst) begin
      open_reg   <= 1'b0;
      inside_reg <= 3'd0;
    end else begin
      if (m_valid && m_ready) open_reg <= !m_eof;
      inside_reg <= inside_reg + {2'b00, s_valid && s_ready && s_eof} - {2'b00, m_valid && m_ready && m_eof};
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_hold_output :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ) && $stable(
      m_keep
  ) && $stable(
      m_sof
  ) && $stable(
      m_eof
  ))
  else $error("tm_frame_edit_chk: output changed while stalled");

  a_keep_shape :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> (m_eof ? (m_keep == 4'b0001 || m_keep == 4'b0011 || m_keep == 4'b0111 || m_keep == 4'b1111) : m_keep == 4'b1111))
  else $error("tm_frame_edit_chk: keep not contiguous or partial inside a frame");

  a_sof_framing :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_sof == !open_reg)
  else $error("tm_frame_edit_chk: start of frame out of place");

  // ---------------------------------------------------------------------------
  // Frames in flight
  // ---------------------------------------------------------------------------
  // the trailer cut holds at most one frame's end, the tag editor two, the append one
  a_frames_bounded :
  assert property (@(posedge clk) disable iff (rst) inside_reg <= 3'd4)
  else $error("tm_frame_edit_chk: more frame ends taken than the stages can hold");

  a_append_tail_valid :
  assert property (@(posedge clk) disable iff (rst) rct_tail |-> m_valid && open_reg)
  else $error("tm_frame_edit_chk: trailer beat outside a frame or missing");

  // the ring instance stalls only its input, never its output, while data is at hand
  if (RING) begin : g_ring
    a_no_underrun :
    assert property (@(posedge clk) disable iff (rst) open_reg && !m_valid |-> !tag_valid && $past(
        !tag_hold_valid && !tag_tail
    ))
    else $error("tm_frame_edit_chk: output gap inside a frame with data held");
  end

endmodule

bind tm_frame_edit tm_frame_edit_chk #(
    .RING(RING)
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_keep        (m_keep),
    .m_sof         (m_sof),
    .m_eof         (m_eof),
    .s_eof         (s_eof),
    .tag_hold_valid(u_tag.hold_valid_reg),
    .tag_tail      (u_tag.tail_reg),
    .tag_valid     (tag_valid),
    .rct_tail      (u_rct.tail_reg)
);
