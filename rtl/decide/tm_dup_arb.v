// =============================================================================
// tm_dup_arb.v : duplicate-table issue arbiter
// =============================================================================
`include "tm_defs.vh"

module tm_dup_arb (
    input wire clk,
    input wire rst,

    // an issue may start this cycle
    input wire slot,

    // requests
    input  wire [`TM_NREQ-1:0] lk_valid,
    input  wire [        95:0] ring_src,
    input  wire [        31:0] ring_seq,
    output wire [`TM_NREQ-1:0] lk_ready,
    input  wire                mk_valid,
    output wire                mk_ready,
    input  wire                commit_req,
    input  wire                scrub_req,

    // grant
    output wire                issue,
    output wire                grant_commit,
    output wire                grant_scrub,
    output wire                grant_mark,
    output wire [`TM_NREQ-1:0] grant_lookup
);

  localparam NRR = `TM_NREQ + 1;

  // ---------------------------------------------------------------------------
  // Older number first on one source, A first on the same number
  // ---------------------------------------------------------------------------
  wire [   47:0] src_a = ring_src[0+:48];
  wire [   47:0] src_b = ring_src[48+:48];
  wire [   15:0] a_minus_b = ring_seq[0+:16] - ring_seq[16+:16];
  wire [   15:0] b_minus_a = ring_seq[16+:16] - ring_seq[0+:16];
  wire           both = lk_valid[`TM_PORT_A] && lk_valid[`TM_PORT_B] && src_a == src_b;
  wire           hold_a = both && a_minus_b != 16'd0 && !a_minus_b[15];
  wire           hold_b = both && (b_minus_a == 16'd0 || !b_minus_a[15]);

  // ---------------------------------------------------------------------------
  // Round robin over the lookups and MARK
  // ---------------------------------------------------------------------------
  wire [NRR-1:0] ask;
  assign ask[`TM_NREQ-1:0] = lk_valid & ~{{(`TM_NREQ - 2) {1'b0}}, hold_b, hold_a};
  assign ask[`TM_NREQ] = mk_valid;

  // four requesters, so the pointer wraps on its own two bits
  reg [1:0] rr_reg;
  reg [NRR-1:0] pick;
  reg [1:0] idx;
  integer k;

  always @(*) begin
    pick = {NRR{1'b0}};
    for (k = NRR - 1; k >= 0; k = k - 1) begin
      idx = rr_reg + k[1:0];
      if (ask[idx]) begin
        pick      = {NRR{1'b0}};
        pick[idx] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  wire open = slot && !commit_req;
  wire rr_win = open && |ask;

  assign grant_commit = slot && commit_req;
  assign grant_lookup = rr_win ? pick[`TM_NREQ-1:0] : {`TM_NREQ{1'b0}};
  assign grant_mark   = rr_win && pick[`TM_NREQ];
  assign grant_scrub  = open && !(|ask) && scrub_req;
  assign issue        = grant_commit || rr_win || grant_scrub;
  assign lk_ready     = grant_lookup;
  assign mk_ready     = grant_mark;

  // A ring port held back for the other port's older number is next after
  // that grant. Moving on past it would let MARK pass it twice, and its
  // verdict would miss the 14-cycle bound.
  always @(posedge clk) begin
    if (rst) rr_reg <= 2'd0;
    else if (rr_win) begin
      if (pick[`TM_PORT_B] && hold_a) rr_reg <= `TM_PORT_A;
      else if (pick[`TM_PORT_A] && hold_b) rr_reg <= `TM_PORT_B;
      else for (k = 0; k < NRR; k = k + 1) if (pick[k]) rr_reg <= k[1:0] + 2'd1;
    end
  end

endmodule
