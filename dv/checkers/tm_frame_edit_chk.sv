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
    input wire                  hold_valid_reg,
    input wire                  tail_reg
);

  // ---------------------------------------------------------------------------
  // Output frame tracking
  // ---------------------------------------------------------------------------
  reg open_reg;
  always @(posedge clk) begin
    if (rst) open_reg <= 1'b0;
    else if (m_valid && m_ready) open_reg <= !m_eof;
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

  // the ring instance stalls only its input, never its output, while data is at hand
  if (RING) begin : g_ring
    a_no_underrun :
    assert property (@(posedge clk) disable iff (rst) open_reg && !m_valid |-> $past(
        !hold_valid_reg && !tail_reg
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
    .hold_valid_reg(hold_valid_reg),
    .tail_reg      (tail_reg)
);
