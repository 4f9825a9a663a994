// =============================================================================
// tm_hsr_engine_chk.sv : top-level port assertions
// =============================================================================
`include "tm_defs.vh"

module tm_hsr_engine_chk (
    input wire        clk,
    input wire        rst,
    input wire        init_done,
    input wire        s_il_tvalid,
    input wire        s_il_tready,
    input wire        s_il_tlast,
    input wire        s_il_sof,
    input wire        s_host_tvalid,
    input wire        s_host_tready,
    input wire        s_host_tlast,
    input wire        s_host_sof,
    input wire        m_il_tvalid,
    input wire        m_host_tvalid,
    input wire [31:0] xgmii_a_txd,
    input wire [ 3:0] xgmii_a_txc,
    input wire [31:0] xgmii_b_txd,
    input wire [ 3:0] xgmii_b_txc,
    input wire        pps_out
);

  localparam [31:0] IDLE_D = 32'h0707_0707;

  // No stream port takes or offers a transfer from the first edge of a reset
  // or before initialization. The rst of the cycle before is 0 until the
  // first edge, which a random start may bring before reset is driven.
  bit past_rst = 1'b0;
  always @(posedge clk) past_rst <= rst;

  a_stream_quiet :
  assert property (@(posedge clk)
      (past_rst || (!rst && !init_done)) |-> !s_il_tready && !s_host_tready && !m_il_tvalid && !m_host_tvalid);

  // ring transmit sends idles until initialization is done
  a_ring_idle_a :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> xgmii_a_txc == 4'hF && xgmii_a_txd == IDLE_D);

  a_ring_idle_b :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> xgmii_b_txc == 4'hF && xgmii_b_txd == IDLE_D);

  a_pps_low :
  assert property (@(posedge clk) !pps_out);

  // A frame whose first beat was taken is taken at the stream rate. The
  // buffer stalls an open stream frame for at most 32 cycles (switch
  // checker), and the ingress adapter adds its two-entry queue, its held beat
  // and its registered ready, so tready stays low inside a frame for at most
  // 40 cycles. A frame started by a start bit inside an open frame is taken
  // without a grant and may wait for it inside, so it is left out.
  localparam IN_STALL_MAX = 40;

  wire [1:0] in_valid = {s_host_tvalid, s_il_tvalid};
  wire [1:0] in_ready = {s_host_tready, s_il_tready};
  wire [1:0] in_last = {s_host_tlast, s_il_tlast};
  wire [1:0] in_sof = {s_host_sof, s_il_sof};

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_in
      reg       open_reg;
      reg       cut_reg;
      reg [6:0] stall_reg;
      wire      take = in_valid[s] && in_ready[s] && (open_reg || in_sof[s]);
      wire      stalled = open_reg && !cut_reg && in_valid[s] && !in_ready[s];
      always @(posedge clk) begin
        if (rst) begin
          open_reg  <= 1'b0;
          cut_reg   <= 1'b0;
          stall_reg <= 7'd0;
        end else begin
          if (take) open_reg <= !in_last[s];
          if (take) cut_reg <= !in_last[s] && (cut_reg || (open_reg && in_sof[s]));
          if (!stalled) stall_reg <= 7'd0;
          else if (stall_reg != 7'h7F) stall_reg <= stall_reg + 1'b1;
        end
      end
      a_open_frame_streams :
      assert property (@(posedge clk) disable iff (rst) stall_reg <= IN_STALL_MAX)
      else $error("tm_hsr_engine_chk: %s frame held inside the frame for more than %0d cycles",
                  s ? "host" : "interlink", IN_STALL_MAX);
    end
  endgenerate

endmodule

bind tm_hsr_engine tm_hsr_engine_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .init_done    (init_done),
    .s_il_tvalid  (s_il_tvalid),
    .s_il_tready  (s_il_tready),
    .s_il_tlast   (s_il_tlast),
    .s_il_sof     (s_il_tuser[`TM_TUSER_SOF]),
    .s_host_tvalid(s_host_tvalid),
    .s_host_tready(s_host_tready),
    .s_host_tlast (s_host_tlast),
    .s_host_sof   (s_host_tuser[`TM_TUSER_SOF]),
    .m_il_tvalid  (m_il_tvalid),
    .m_host_tvalid(m_host_tvalid),
    .xgmii_a_txd  (xgmii_a_txd),
    .xgmii_a_txc  (xgmii_a_txc),
    .xgmii_b_txd  (xgmii_b_txd),
    .xgmii_b_txc  (xgmii_b_txc),
    .pps_out      (pps_out)
);
