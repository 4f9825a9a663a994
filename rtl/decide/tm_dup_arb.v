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
    input  wire                record_req,
    input  wire                commit_req,
    input  wire                scrub_req,

    // grant
    output wire                issue,
    output wire                grant_commit,
    output wire                grant_scrub,
    output wire                grant_mark,
    output wire                grant_record,
    output wire [`TM_NREQ-1:0] grant_lookup
);

  // round-robin places: ring A, ring B, and the interlink side (interlink
  // LOOKUP, its record writes and MARK)
  localparam [1:0] PLACE_A = 2'd0;
  localparam [1:0] PLACE_B = 2'd1;
  localparam [1:0] PLACE_SIDE = 2'd2;

  // a ring LOOKUP waiting this many cycles goes ahead of COMMITs and places
  localparam [2:0] URGENT_WAIT = 3'd6;

  // ---------------------------------------------------------------------------
  // Older number first on one source, A first on the same number
  // ---------------------------------------------------------------------------
  wire [15:0] seq_a = ring_seq[0+:16];
  wire [15:0] seq_b = ring_seq[16+:16];
  wire        both_ask = lk_valid[`TM_PORT_A] && lk_valid[`TM_PORT_B];
  wire        same_src = ring_src[0+:48] == ring_src[48+:48];

  // A is held when (a - b) mod 2^16 lies in 1 to 32,767, B at any other
  // difference but 32,768. Both follow from the top bits and a compare of the
  // low 15 bits, which keeps a full subtraction and its zero test off the
  // grant path.
  wire        low_above = seq_a[14:0] > seq_b[14:0];
  wire        low_below = seq_a[14:0] < seq_b[14:0];
  wire        top_same = seq_a[15] == seq_b[15];
  wire        newer_a = both_ask && (top_same ? low_above : low_below);
  wire        newer_b = both_ask && (top_same ? !low_above : low_above);
  wire        hold_a = same_src && newer_a;
  wire        hold_b = same_src && newer_b;

  // ---------------------------------------------------------------------------
  // Interlink side: record writes first, then LOOKUP and MARK in turn
  // ---------------------------------------------------------------------------
  reg         mark_turn_reg;
  wire        il_ask = lk_valid[`TM_PORT_IL];
  wire        side_record = record_req;
  wire        side_mark = !record_req && mk_valid && (!il_ask || mark_turn_reg);
  wire        side_il = !record_req && il_ask && (!mk_valid || !mark_turn_reg);

  // ---------------------------------------------------------------------------
  // Ring waits
  // ---------------------------------------------------------------------------
  // A request is held until it is taken, so a count of 6 means it is still
  // waiting. The urgent port takes the pointer and the interlink side sits
  // out, so a port held back for the other's older number passes its turn to
  // that port. Both are registers, which keeps them off the grant path.
  reg  [ 2:0] wait_a_reg;
  reg  [ 2:0] wait_b_reg;
  wire        urgent_a = wait_a_reg == URGENT_WAIT;
  wire        urgent_b = wait_b_reg == URGENT_WAIT;
  wire        urgent = urgent_a || urgent_b;

  // ---------------------------------------------------------------------------
  // Round robin over the three places
  // ---------------------------------------------------------------------------
  // both urgent: the pointer order, which puts B first only from B
  reg  [ 1:0] rr_reg;
  wire [ 1:0] rr_now = !urgent ? rr_reg : (urgent_b && (!urgent_a || rr_reg == PLACE_B)) ? PLACE_B : PLACE_A;

  // first place from the pointer on that asks, one-hot
  function [2:0] rr_grant;
    input [2:0] asks;
    input [1:0] first;
    begin
      case (first)
        PLACE_B:    rr_grant = asks[1] ? 3'b010 : asks[2] ? 3'b100 : asks[0] ? 3'b001 : 3'b000;
        PLACE_SIDE: rr_grant = asks[2] ? 3'b100 : asks[0] ? 3'b001 : asks[1] ? 3'b010 : 3'b000;
        default:    rr_grant = asks[0] ? 3'b001 : asks[1] ? 3'b010 : asks[2] ? 3'b100 : 3'b000;
      endcase
    end
  endfunction

  wire       side_ask = (record_req || il_ask || mk_valid) && !urgent;
  wire [2:0] ask_free = {side_ask, lk_valid[`TM_PORT_B], lk_valid[`TM_PORT_A]};

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  // The ring compares come late, so the round robin runs without the holds,
  // and a held port then passes its win on to the next place that asks. A
  // held port always has the other port asking, so from A the win goes to B,
  // and from B to the interlink side or else to A.
  wire       open = slot && (urgent || !commit_req);
  wire       rr_win = open && |ask_free;
  wire [2:0] win_free = {3{open}} & rr_grant(ask_free, rr_now);
  wire       pass_a = hold_a && win_free[PLACE_A];
  wire       pass_b = hold_b && win_free[PLACE_B];
  wire       win_a = win_free[PLACE_A] && !hold_a || pass_b && !side_ask;
  wire       win_b = win_free[PLACE_B] && !hold_b || pass_a;
  wire       win_side = win_free[PLACE_SIDE] || pass_b && side_ask;

  assign grant_commit = slot && commit_req && !urgent;
  assign grant_lookup = {win_side && side_il, win_b, win_a};
  assign grant_mark   = win_side && side_mark;
  assign grant_record = win_side && side_record;
  assign grant_scrub  = open && !(|ask_free) && scrub_req;
  assign issue        = grant_commit || rr_win || grant_scrub;
  assign lk_ready     = grant_lookup;
  assign mk_ready     = grant_mark;

  // A ring port held back for the other port's older number is next after
  // that grant. Moving on past it would let the interlink side pass it twice,
  // and its verdict would miss the 14-cycle bound. The interlink side keeps
  // the pointer through its record writes, and through a MARK that an
  // interlink LOOKUP waits behind.
  always @(posedge clk) begin
    if (rst) rr_reg <= PLACE_A;
    else if (rr_win) begin
      if (win_b && hold_a) rr_reg <= PLACE_A;
      else if (win_a && hold_b) rr_reg <= PLACE_B;
      else if (win_side && (side_record || (side_mark && il_ask))) rr_reg <= PLACE_SIDE;
      else if (win_side) rr_reg <= PLACE_A;
      else if (win_a) rr_reg <= PLACE_B;
      else rr_reg <= PLACE_SIDE;
    end
  end

  always @(posedge clk) begin
    if (rst) mark_turn_reg <= 1'b0;
    else if (grant_mark) mark_turn_reg <= 1'b0;
    else if (grant_lookup[`TM_PORT_IL]) mark_turn_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst || !lk_valid[`TM_PORT_A] || win_a) wait_a_reg <= 3'd0;
    else if (wait_a_reg != URGENT_WAIT) wait_a_reg <= wait_a_reg + 3'd1;
  end

  always @(posedge clk) begin
    if (rst || !lk_valid[`TM_PORT_B] || win_b) wait_b_reg <= 3'd0;
    else if (wait_b_reg != URGENT_WAIT) wait_b_reg <= wait_b_reg + 3'd1;
  end

endmodule
