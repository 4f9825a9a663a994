// =============================================================================
// tm_mac_tx_chk.sv : transmit handshake rules
// =============================================================================
`include "tm_defs.vh"

module tm_mac_tx_chk (
    input wire        clk,
    input wire        rst,
    input wire        s_valid,
    input wire        s_ready,
    input wire [31:0] s_data,
    input wire [ 3:0] s_keep,
    input wire        s_sof,
    input wire        s_eof,
    input wire [31:0] xgmii_txd,
    input wire [ 3:0] xgmii_txc,
    input wire        ev_underrun,
    input wire        cfg_enable,
    input wire        sweep_start,
    input wire        idle_take
);

  // the underrun rule can be lifted by a test of the defensive path
  reg allow_underrun;
  reg in_frame;
  reg armed;
  initial begin
    allow_underrun = 1'b0;
    in_frame = 1'b0;
    armed = 1'b0;
  end

  always @(posedge clk) begin
    armed <= armed || rst;
    if (rst) in_frame <= 1'b0;
    else if (s_valid && s_ready && s_eof) in_frame <= 1'b0;
    else if (s_valid && s_ready && s_sof) in_frame <= 1'b1;
  end

  ap_no_underrun :
  assert property (@(posedge clk) disable iff (rst || !armed || allow_underrun) in_frame |-> s_valid)
  else $error("tm_mac_tx: source underrun inside a frame");

  ap_no_sof_in_frame :
  assert property (@(posedge clk) disable iff (rst || !armed) in_frame && s_valid |-> !s_sof)
  else $error("tm_mac_tx: sof inside an open frame");

  ap_ready_in_frame :
  assert property (@(posedge clk) disable iff (rst || !armed) in_frame && s_valid |-> s_ready)
  else $error("tm_mac_tx: ready dropped inside a frame");

  ap_valid_held :
  assert property (@(posedge clk) disable iff (rst || !armed)
      s_valid && !s_ready |=> s_valid && $stable(s_data) && $stable(s_sof))
  else $error("tm_mac_tx: beat withdrawn before it was taken");

  ap_keep_full :
  assert property (@(posedge clk) disable iff (rst || !armed) s_valid && !s_eof |-> s_keep == 4'b1111)
  else $error("tm_mac_tx: partial keep before the last beat");

  ap_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst || !armed)
      s_valid && s_eof |-> s_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("tm_mac_tx: keep %b not contiguous", s_keep);

  ap_start_lane0 :
  assert property (@(posedge clk) disable iff (rst || !armed)
      !(xgmii_txc[1] && xgmii_txd[15:8] == 8'hFB) && !(xgmii_txc[2] && xgmii_txd[23:16] == 8'hFB) &&
      !(xgmii_txc[3] && xgmii_txd[31:24] == 8'hFB))
  else $error("tm_mac_tx: Start outside lane 0");

  ap_idle_in_reset :
  assert property (@(posedge clk) disable iff (!armed) $past(rst) |-> xgmii_txc == 4'hF && xgmii_txd == 32'h07070707)
  else $error("tm_mac_tx: not idle in reset");

  // A first beat that arrives while enabled, or within 63 cycles of the
  // enable falling and before a mode change, is sent and never dropped.
  reg [6:0] since_enable;
  initial since_enable = 7'h7F;
  always @(posedge clk) begin
    if (rst) since_enable <= 7'h7F;
    else if (sweep_start) since_enable <= 7'h7F;
    else if (cfg_enable) since_enable <= 7'd0;
    else if (since_enable != 7'h7F) since_enable <= since_enable + 1'b1;
  end

  ap_start_not_dropped :
  assert property (@(posedge clk) disable iff (rst || !armed)
      idle_take && s_sof |-> sweep_start || (!cfg_enable && since_enable >= 7'd63))
  else $error("tm_mac_tx: first beat dropped %0d cycles after the enable fell", since_enable);

endmodule

bind tm_mac_tx tm_mac_tx_chk u_chk (
    .clk        (clk),
    .rst        (rst),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_data     (s_data),
    .s_keep     (s_keep),
    .s_sof      (s_sof),
    .s_eof      (s_eof),
    .xgmii_txd  (xgmii_txd),
    .xgmii_txc  (xgmii_txc),
    .ev_underrun(ev_underrun),
    .cfg_enable (cfg_enable),
    .sweep_start(sweep_start),
    .idle_take  (idle_take)
);
