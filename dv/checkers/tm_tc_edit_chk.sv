// =============================================================================
// tm_tc_edit_chk.sv : assertions for tm_tc_edit
// =============================================================================
`include "tm_defs.vh"

module tm_tc_edit_chk (
    input wire                    clk,
    input wire                    rst,
    input wire                    s_valid,
    input wire                    s_ready,
    input wire                    s_sof,
    input wire                    s_eof,
    input wire [  `TM_KEEP_W-1:0] s_keep,
    input wire [  `TM_STAT_W-1:0] s_status,
    input wire [  `TM_DESC_W-1:0] s_desc,
    input wire                    m_valid,
    input wire                    m_ready,
    input wire [  `TM_DATA_W-1:0] m_data,
    input wire [  `TM_KEEP_W-1:0] m_keep,
    input wire                    m_sof,
    input wire                    m_eof,
    input wire [  `TM_STAT_W-1:0] m_status,
    input wire                    tbl_fill_valid,
    input wire [`TM_TC_IDX_W-1:0] tbl_fill_idx,
    input wire                    tbl_rd_valid,
    input wire [`TM_TC_IDX_W-1:0] tbl_rd_idx
);

  // ---------------------------------------------------------------------------
  // Frame tracking on both sides
  // ---------------------------------------------------------------------------
  reg in_open_reg;
  reg out_open_reg;
  reg [2:0] bubbles_reg;
  reg follow_reg;

  wire in_take = s_valid && s_ready;
  wire out_take = m_valid && m_ready;

  // beats missing inside an input frame enter the line and must leave it inside the same frame
  wire bubble_in = s_ready && in_open_reg && !s_valid;
  wire bubble_out = out_open_reg && !m_valid;

  always @(posedge clk) begin
    if (rst) begin
      in_open_reg  <= 1'b0;
      out_open_reg <= 1'b0;
      bubbles_reg  <= 3'd0;
      follow_reg   <= 1'b0;
    end else begin
      if (in_take) in_open_reg <= !s_eof;
      if (out_take) out_open_reg <= !m_eof;
      bubbles_reg <= bubbles_reg + {2'd0, bubble_in} - {2'd0, bubble_out};
      follow_reg  <= in_take && s_sof && s_desc[`TM_DESC_TC_OP] == `TM_TC_FOLLOW;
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
  ) && $stable(
      m_status
  ))
  else $error("tm_tc_edit_chk: output changed while stalled");

  a_ready_follows_mac :
  assert property (@(posedge clk) disable iff (rst) s_ready == (!m_valid || m_ready))
  else $error("tm_tc_edit_chk: input held for another reason than the MAC");

  a_stall_at_first_beat :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |-> m_sof)
  else $error("tm_tc_edit_chk: the MAC stalled inside a frame");

  a_sof_framing :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_sof == !out_open_reg)
  else $error("tm_tc_edit_chk: start of frame out of place");

  a_keep_shape :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> (m_eof ? (m_keep == 4'b0001 || m_keep == 4'b0011 || m_keep == 4'b0111 || m_keep == 4'b1111) : m_keep == 4'b1111))
  else $error("tm_tc_edit_chk: keep not contiguous or partial inside a frame");

  // no gap toward the MAC inside a frame unless the source left one
  a_no_own_gap :
  assert property (@(posedge clk) disable iff (rst) bubble_out |-> bubbles_reg != 3'd0)
  else $error("tm_tc_edit_chk: output gap inside a frame that the source did not leave");

  // ---------------------------------------------------------------------------
  // Every beat leaves 5 line moves after it entered, as the formal proof
  // states it: the line moves whenever its last stage is free or taken
  // ---------------------------------------------------------------------------
  reg [4:0] ref_valid_reg;
  reg [4:0] ref_sof_reg;
  reg [4:0] ref_eof_reg;
  reg [`TM_KEEP_W-1:0] ref_keep_reg[0:4];
  reg [`TM_STAT_W-1:0] ref_status_reg[0:4];
  wire ref_move = !ref_valid_reg[4] || m_ready;
  integer k;
  always @(posedge clk) begin
    if (rst) ref_valid_reg <= 5'd0;
    else if (ref_move) ref_valid_reg <= {ref_valid_reg[3:0], s_valid};
    if (ref_move) begin
      ref_sof_reg       <= {ref_sof_reg[3:0], s_sof};
      ref_eof_reg       <= {ref_eof_reg[3:0], s_eof};
      ref_keep_reg[0]   <= s_keep;
      ref_status_reg[0] <= s_status;
      for (k = 1; k < 5; k = k + 1) begin
        ref_keep_reg[k]   <= ref_keep_reg[k-1];
        ref_status_reg[k] <= ref_status_reg[k-1];
      end
    end
  end

  a_constant_delay :
  assert property (@(posedge clk) disable iff (rst) s_ready == ref_move && m_valid == ref_valid_reg[4])
  else $error("tm_tc_edit_chk: beat left after other than 5 line moves");

  a_delayed_framing :
  assert property (@(posedge clk) disable iff (rst) m_valid |->
                   m_sof == ref_sof_reg[4] && m_eof == ref_eof_reg[4] &&
                   m_keep == ref_keep_reg[4] && m_status == ref_status_reg[4])
  else $error("tm_tc_edit_chk: framing, keep or status changed in the line");

  // ---------------------------------------------------------------------------
  // Residence table ports
  // ---------------------------------------------------------------------------
  a_read_per_follow :
  assert property (@(posedge clk) disable iff (rst) tbl_rd_valid == follow_reg)
  else $error("tm_tc_edit_chk: table read without its Follow_Up first beat");

  a_fill_read_apart :
  assert property (@(posedge clk) disable iff (rst) tbl_fill_valid && tbl_rd_valid |-> tbl_fill_idx != tbl_rd_idx)
  else $error("tm_tc_edit_chk: fill and read of one entry in one cycle");

endmodule

bind tm_tc_edit tm_tc_edit_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_sof         (s_sof),
    .s_eof         (s_eof),
    .s_keep        (s_keep),
    .s_status      (s_status),
    .s_desc        (s_desc),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_keep        (m_keep),
    .m_sof         (m_sof),
    .m_eof         (m_eof),
    .m_status      (m_status),
    .tbl_fill_valid(tbl_fill_valid),
    .tbl_fill_idx  (tbl_fill_idx),
    .tbl_rd_valid  (tbl_rd_valid),
    .tbl_rd_idx    (tbl_rd_idx)
);
