// =============================================================================
// tm_hsr_engine_chk.sv : top-level port assertions
// =============================================================================

module tm_hsr_engine_chk (
    input wire        clk,
    input wire        rst,
    input wire        init_done,
    input wire        s_il_tready,
    input wire        s_host_tready,
    input wire        m_il_tvalid,
    input wire        m_host_tvalid,
    input wire [31:0] xgmii_a_txd,
    input wire [ 3:0] xgmii_a_txc,
    input wire [31:0] xgmii_b_txd,
    input wire [ 3:0] xgmii_b_txc,
    input wire        pps_out
);

  localparam [31:0] IDLE_D = 32'h0707_0707;

  // no stream port takes or offers a transfer in reset or before initialization
  a_stream_quiet :
  assert property (@(posedge clk)
      (rst || !init_done) |-> !s_il_tready && !s_host_tready && !m_il_tvalid && !m_host_tvalid);

  // ring transmit sends idles until initialization is done
  a_ring_idle_a :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> xgmii_a_txc == 4'hF && xgmii_a_txd == IDLE_D);

  a_ring_idle_b :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> xgmii_b_txc == 4'hF && xgmii_b_txd == IDLE_D);

  a_pps_low :
  assert property (@(posedge clk) !pps_out);

endmodule

bind tm_hsr_engine tm_hsr_engine_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .init_done    (init_done),
    .s_il_tready  (s_il_tready),
    .s_host_tready(s_host_tready),
    .m_il_tvalid  (m_il_tvalid),
    .m_host_tvalid(m_host_tvalid),
    .xgmii_a_txd  (xgmii_a_txd),
    .xgmii_a_txc  (xgmii_a_txc),
    .xgmii_b_txd  (xgmii_b_txd),
    .xgmii_b_txc  (xgmii_b_txc),
    .pps_out      (pps_out)
);
