// =============================================================================
// tm_cover_top.sv : top-level cover points
// =============================================================================

module tm_cover_top (
    input wire       clk,
    input wire       rst,
    input wire [1:0] rx_valid,
    input wire [1:0] rx_sof,
    input wire [1:0] rx_eof,
    input wire [3:0] xgmii_a_txc,
    input wire [3:0] xgmii_b_txc,
    input wire       s_il_tvalid,
    input wire       s_il_tready,
    input wire       s_il_tlast,
    input wire       m_il_tvalid,
    input wire       m_il_tready,
    input wire       m_il_tlast,
    input wire       s_host_tvalid,
    input wire       s_host_tready,
    input wire       s_host_tlast,
    input wire       m_host_tvalid,
    input wire       m_host_tready,
    input wire       m_host_tlast
);

  // ---------------------------------------------------------------------------
  // Frames open at each port
  // ---------------------------------------------------------------------------
  reg [1:0] rx_open_reg;
  reg [1:0] tx_open_reg;
  reg       il_in_open_reg;
  reg       il_out_open_reg;
  reg       host_in_open_reg;
  reg       host_out_open_reg;
  integer   p;

  always @(posedge clk) begin
    if (rst) begin
      rx_open_reg       <= 2'd0;
      tx_open_reg       <= 2'd0;
      il_in_open_reg    <= 1'b0;
      il_out_open_reg   <= 1'b0;
      host_in_open_reg  <= 1'b0;
      host_out_open_reg <= 1'b0;
    end else begin
      for (p = 0; p < 2; p = p + 1) begin
        if (rx_valid[p] && rx_eof[p]) rx_open_reg[p] <= 1'b0;
        else if (rx_valid[p] && rx_sof[p]) rx_open_reg[p] <= 1'b1;
      end
      tx_open_reg[0] <= xgmii_a_txc != 4'hF;
      tx_open_reg[1] <= xgmii_b_txc != 4'hF;
      if (s_il_tvalid && s_il_tready) il_in_open_reg <= !s_il_tlast;
      if (m_il_tvalid && m_il_tready) il_out_open_reg <= !m_il_tlast;
      if (s_host_tvalid && s_host_tready) host_in_open_reg <= !s_host_tlast;
      if (m_host_tvalid && m_host_tready) host_out_open_reg <= !m_host_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset while a frame is open, in or out, at every port
  // ---------------------------------------------------------------------------
  c_reset_traffic_ring_a :
  cover property (@(posedge clk) rst && (rx_open_reg[0] || tx_open_reg[0]));

  c_reset_traffic_ring_b :
  cover property (@(posedge clk) rst && (rx_open_reg[1] || tx_open_reg[1]));

  c_reset_traffic_interlink :
  cover property (@(posedge clk) rst && (il_in_open_reg || il_out_open_reg));

  c_reset_traffic_host :
  cover property (@(posedge clk) rst && (host_in_open_reg || host_out_open_reg));

endmodule

bind tm_hsr_engine tm_cover_top u_cover (
    .clk          (clk),
    .rst          (rst),
    .rx_valid     (rx_valid),
    .rx_sof       (rx_sof),
    .rx_eof       (rx_eof),
    .xgmii_a_txc  (xgmii_a_txc),
    .xgmii_b_txc  (xgmii_b_txc),
    .s_il_tvalid  (s_il_tvalid),
    .s_il_tready  (s_il_tready),
    .s_il_tlast   (s_il_tlast),
    .m_il_tvalid  (m_il_tvalid),
    .m_il_tready  (m_il_tready),
    .m_il_tlast   (m_il_tlast),
    .s_host_tvalid(s_host_tvalid),
    .s_host_tready(s_host_tready),
    .s_host_tlast (s_host_tlast),
    .m_host_tvalid(m_host_tvalid),
    .m_host_tready(m_host_tready),
    .m_host_tlast (m_host_tlast)
);
