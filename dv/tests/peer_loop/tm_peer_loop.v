// =============================================================================
// tm_peer_loop.v : XGMII crossover for the link partner self-test
// =============================================================================
module tm_peer_loop (
    input  wire        clk,
    input  wire [31:0] xgmii_a_rxd,
    input  wire [ 3:0] xgmii_a_rxc,
    output reg  [31:0] xgmii_a_txd,
    output reg  [ 3:0] xgmii_a_txc,
    input  wire [31:0] xgmii_b_rxd,
    input  wire [ 3:0] xgmii_b_rxc,
    output reg  [31:0] xgmii_b_txd,
    output reg  [ 3:0] xgmii_b_txc
);

  always @(posedge clk) begin
    xgmii_a_txd <= xgmii_b_rxd;
    xgmii_a_txc <= xgmii_b_rxc;
    xgmii_b_txd <= xgmii_a_rxd;
    xgmii_b_txc <= xgmii_a_rxc;
  end

endmodule
