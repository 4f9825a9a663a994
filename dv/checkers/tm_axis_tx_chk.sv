// =============================================================================
// tm_axis_tx_chk.sv : assertions for the AXI4-Stream egress adapter
// =============================================================================
`include "tm_defs.vh"

module tm_axis_tx_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  s_valid,
    input wire                  s_ready,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [`TM_DATA_W-1:0] m_axis_tdata,
    input wire [`TM_KEEP_W-1:0] m_axis_tkeep,
    input wire                  m_axis_tlast,
    input wire                  m_axis_sof,
    input wire                  m_axis_bad,
    input wire                  m_axis_tvalid,
    input wire                  m_axis_tready,
    input wire [           1:0] count_reg
);

  reg open_reg;
  always @(posedge clk) begin
    if (rst) open_reg <= 1'b0;
    else if (m_axis_tvalid && m_axis_tready) open_reg <= ~m_axis_tlast;
  end

  // ---------------------------------------------------------------------------
  // AXI4-Stream master rules
  // ---------------------------------------------------------------------------
  // the valid register follows a reset from its first edge, and the check
  // waits for one real edge after a random start
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_valid_in_reset :
  assert property (@(posedge clk) clocked && rst |=> !m_axis_tvalid);

  a_valid_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_sof, m_axis_bad}
  ));

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 4'hF);

  a_sof_first_beat :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> m_axis_sof == !open_reg);

  a_bad_on_last :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid && m_axis_bad |-> m_axis_tlast);

  // ---------------------------------------------------------------------------
  // Input and queue
  // ---------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) rst |=> !s_ready);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) count_reg <= 2);

endmodule

bind tm_axis_tx tm_axis_tx_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_sof        (s_sof),
    .s_eof        (s_eof),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_sof   (m_axis_tuser[`TM_TUSER_SOF]),
    .m_axis_bad   (m_axis_tuser[`TM_TUSER_BAD]),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .count_reg    (count_reg)
);
