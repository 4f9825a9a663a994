// =============================================================================
// tm_servo_vote.v : relative values and 2F+1 vote of a round
// =============================================================================
`include "tm_defs.vh"

module tm_servo_vote (
    input wire clk,
    input wire rst,

    input wire [29:0] cfg_vote_threshold,
    input wire        cfg_enable,
    input wire        cfg_enable_a,
    input wire        cfg_enable_b,
    input wire        flush,

    // PPS gate code of the clock state, and the servo done with the last round
    input wire [1:0] clock_state,
    input wire       servo_idle,

    // closed round
    input  wire        s_close,
    input  wire        s_stale,
    input  wire [ 2:0] s_part,
    input  wire [32:0] s_whole_a,
    input  wire [49:0] s_phase_a,
    input  wire [32:0] s_whole_b,
    input  wire [49:0] s_phase_b,
    input  wire [49:0] s_phase_pps,
    output wire        s_ready,

    // result, held until the servo has taken it
    output wire        m_valid,
    input  wire        m_ready,
    output wire        m_has_offset,
    output wire [49:0] m_relative,
    output wire [32:0] m_whole_ref,
    output wire [ 2:0] m_part,
    output wire [ 2:0] m_flagged,
    output wire        m_no_majority,
    output wire        m_not_voted,
    output wire [32:0] m_whole_a,
    output wire [49:0] m_phase_a,
    output wire [32:0] m_whole_b,
    output wire [49:0] m_phase_b,
    output wire [49:0] m_phase_pps,
    output wire        m_stale,

    output wire [2:0] ev_reject,
    output wire       ev_no_majority
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Relative values are 50 bits. A ring port more than a second from the
  // reference is placed at plus or minus 2^48 instead of 2^62: that is still
  // farther than the largest vote threshold from every other value, so every
  // comparison and outcome is the same.
  localparam REL_W = 50;
  localparam DIFF_W = REL_W + 1;
  localparam [33:0] SECOND_NS = 34'd1_000_000_000;
  localparam [REL_W-1:0] FAR_AHEAD = {2'b01, {(REL_W - 2) {1'b0}}};
  localparam [REL_W-1:0] FAR_BEHIND = {2'b11, {(REL_W - 2) {1'b0}}};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WHOLE = 3'd1;
  localparam [2:0] ST_RELATIVE = 3'd2;
  localparam [2:0] ST_DIFF = 3'd3;
  localparam [2:0] ST_AGREE = 3'd4;
  localparam [2:0] ST_LATCH = 3'd5;
  localparam [2:0] ST_DECIDE = 3'd6;
  localparam [2:0] ST_OUT = 3'd7;

  // outcomes, also the cover points of the checker
  localparam [2:0] OUT_ONE = 3'd0;
  localparam [2:0] OUT_TWO_AGREE = 3'd1;
  localparam [2:0] OUT_TWO_SPLIT = 3'd2;
  localparam [2:0] OUT_THREE_MEDIAN = 3'd3;
  localparam [2:0] OUT_THREE_REJECT = 3'd4;
  localparam [2:0] OUT_THREE_SPLIT = 3'd5;
  localparam [2:0] OUT_WHOLE_SPLIT = 3'd6;

  localparam A = 0;
  localparam B = 1;
  localparam P = 2;

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // The difference and agreement states each last two cycles for their
  // split adders. The decision waits for the servo to finish the round before,
  // so that the clock state it reads already holds that round's outcome. A
  // whole-second split settled by the local clock runs the pairs once more,
  // with the kept ring source as the reference.
  reg [2:0] state_reg;
  reg       settle_reg;
  wire      retry;

  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= ST_IDLE;
      settle_reg <= 1'b0;
    end else if (flush) begin
      state_reg  <= ST_IDLE;
      settle_reg <= 1'b0;
    end else begin
      settle_reg <= 1'b0;
      case (state_reg)
        ST_IDLE:     if (s_close) state_reg <= ST_WHOLE;
        ST_WHOLE:    state_reg <= ST_RELATIVE;
        ST_RELATIVE: state_reg <= ST_DIFF;
        ST_DIFF, ST_AGREE: begin
          settle_reg <= !settle_reg;
          if (settle_reg) state_reg <= state_reg + 3'd1;
        end
        ST_LATCH:    if (servo_idle) state_reg <= ST_DECIDE;
        ST_DECIDE:   state_reg <= retry ? ST_RELATIVE : ST_OUT;
        ST_OUT:      if (m_ready) state_reg <= ST_IDLE;
        default:     state_reg <= ST_IDLE;
      endcase
    end
  end

  assign s_ready = (state_reg == ST_IDLE) && !flush;

  // A round held here or in the round queue while the servo is disabled, even
  // for one cycle, is marked stale. The servo still reports it but applies
  // nothing of it, so a round closed before a disable never acts after the
  // servo is enabled.
  reg stale_reg;

  always @(posedge clk) begin
    if (rst || flush) stale_reg <= 1'b0;
    else if (state_reg == ST_IDLE) stale_reg <= s_close && (!cfg_enable || s_stale);
    else if (!cfg_enable) stale_reg <= 1'b1;
  end

  // ===========================================================================
  // Relative values
  // ===========================================================================
  reg  [      2:0] part_reg;
  reg  [     32:0] whole_a_reg;
  reg  [     32:0] whole_b_reg;
  reg  [     49:0] phase_a_reg;
  reg  [     49:0] phase_b_reg;
  reg  [     49:0] phase_pps_reg;
  reg  [     33:0] whole_diff_reg;
  reg  [     33:0] phase_b_up_reg;
  reg  [     33:0] phase_b_down_reg;
  reg  [REL_W-1:0] rel_a_reg;
  reg  [REL_W-1:0] rel_b_reg;
  reg  [REL_W-1:0] rel_p_reg;
  reg  [     32:0] whole_ref_reg;
  reg              whole_differ_reg;
  reg              zero_a_reg;
  reg              zero_b_reg;
  reg              tie_reg;
  reg  [      2:0] ring_out_reg;
  reg  [      2:0] lone_out_reg;

  // B is relative to A only when both take part, A being the reference; a
  // whole second is added on the nanosecond part, whose low bits it leaves.
  // After a tie-break B is either the reference or out of the vote.
  wire             both_ring = part_reg[A] && part_reg[B];
  wire             diff_zero = (whole_diff_reg == 34'd0);
  wire             diff_plus = (whole_diff_reg == 34'd1);
  wire             diff_minus = (whole_diff_reg == {34{1'b1}});
  reg  [REL_W-1:0] rel_b;

  always @(*) begin
    if (!both_ring || diff_zero || tie_reg) rel_b = phase_b_reg;
    else if (diff_plus) rel_b = {phase_b_up_reg, phase_b_reg[15:0]};
    else if (diff_minus) rel_b = {phase_b_down_reg, phase_b_reg[15:0]};
    else if (whole_diff_reg[33]) rel_b = FAR_BEHIND;
    else rel_b = FAR_AHEAD;
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && s_close) begin
      part_reg      <= s_part;
      whole_a_reg   <= s_whole_a;
      whole_b_reg   <= s_whole_b;
      phase_a_reg   <= s_phase_a;
      phase_b_reg   <= s_phase_b;
      phase_pps_reg <= s_phase_pps;
    end
    if (state_reg == ST_WHOLE) begin
      whole_diff_reg   <= {whole_b_reg[32], whole_b_reg} - {whole_a_reg[32], whole_a_reg};
      phase_b_up_reg   <= phase_b_reg[49:16] + SECOND_NS;
      phase_b_down_reg <= phase_b_reg[49:16] - SECOND_NS;
      whole_ref_reg    <= part_reg[A] ? whole_a_reg : (part_reg[B] ? whole_b_reg : 33'd0);
      zero_a_reg       <= (whole_a_reg == 33'd0);
      zero_b_reg       <= (whole_b_reg == 33'd0);
    end
    if (state_reg == ST_RELATIVE) begin
      rel_a_reg        <= phase_a_reg;
      rel_b_reg        <= rel_b;
      rel_p_reg        <= phase_pps_reg;
      whole_differ_reg <= !diff_zero;
    end
    if (retry || ((state_reg == ST_DECIDE) && (lone_out_reg != 3'b000))) whole_ref_reg <= 33'd0;
  end

  // ===========================================================================
  // Pair differences, means and agreement
  // ===========================================================================
  // pairs: 0 A-B, 1 A-PPS, 2 B-PPS
  wire [DIFF_W-1:0] rel_wide                                                        [0:2];
  wire [DIFF_W-1:0] other_wide                                                      [0:2];
  wire [DIFF_W-1:0] diff                                                            [0:2];
  wire [ REL_W-1:0] mean                                                            [0:2];
  wire [DIFF_W-1:0] above                                                           [0:2];
  wire [DIFF_W-1:0] below                                                           [0:2];
  wire [DIFF_W-1:0] threshold = {{(DIFF_W - 46) {1'b0}}, cfg_vote_threshold, 16'd0};

  assign rel_wide[0]   = {rel_a_reg[REL_W-1], rel_a_reg};
  assign rel_wide[1]   = {rel_a_reg[REL_W-1], rel_a_reg};
  assign rel_wide[2]   = {rel_b_reg[REL_W-1], rel_b_reg};
  assign other_wide[0] = {rel_b_reg[REL_W-1], rel_b_reg};
  assign other_wide[1] = {rel_p_reg[REL_W-1], rel_p_reg};
  assign other_wide[2] = {rel_p_reg[REL_W-1], rel_p_reg};

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_pair
      wire [DIFF_W-1:0] first = rel_wide[k];
      wire [DIFF_W-1:0] second = other_wide[k];

      tm_servo_add #(
          .WIDTH(DIFF_W)
      ) u_diff (
          .clk     (clk),
          .a       (first),
          .b       (second),
          .invert  (1'b1),
          .carry_in(1'b1),
          .sum     (diff[k])
      );

      // floor of the mean, with the carry of the two dropped low bits
      tm_servo_add #(
          .WIDTH(REL_W)
      ) u_mean (
          .clk     (clk),
          .a       (first[DIFF_W-1:1]),
          .b       (second[DIFF_W-1:1]),
          .invert  (1'b0),
          .carry_in(first[0] & second[0]),
          .sum     (mean[k])
      );

      // agreement is threshold - diff >= 0 and threshold + diff >= 0
      tm_servo_add #(
          .WIDTH(DIFF_W)
      ) u_above (
          .clk     (clk),
          .a       (threshold),
          .b       (diff[k]),
          .invert  (1'b1),
          .carry_in(1'b1),
          .sum     (above[k])
      );

      tm_servo_add #(
          .WIDTH(DIFF_W)
      ) u_below (
          .clk     (clk),
          .a       (threshold),
          .b       (diff[k]),
          .invert  (1'b0),
          .carry_in(1'b0),
          .sum     (below[k])
      );
    end
  endgenerate

  reg     [      2:0] agree_reg;
  reg     [      2:0] negative_reg;
  reg     [REL_W-1:0] mean_reg     [0:2];
  reg                 local_reg;

  integer             j;

  // A ring source alone in its round and off the local second is taken out in
  // LOCKED and HOLDOVER while both ring sources are enabled. Otherwise one lost
  // Follow_Up on the good direction would let a faulty one step the clock.
  wire                local_now = (clock_state == `TM_CLOCK_LOCKED) ||
                                  (clock_state == `TM_CLOCK_HOLDOVER);
  wire                lone_check = local_now && cfg_enable_a && cfg_enable_b;
  wire                lone_a = part_reg[A] && !part_reg[B] && !zero_a_reg;
  wire                lone_b = part_reg[B] && !part_reg[A] && !zero_b_reg;

  always @(posedge clk) begin
    if (state_reg == ST_LATCH) begin
      for (j = 0; j < 3; j = j + 1) begin
        agree_reg[j]    <= !above[j][DIFF_W-1] && !below[j][DIFF_W-1];
        negative_reg[j] <= diff[j][DIFF_W-1];
        mean_reg[j]     <= mean[j];
      end
      local_reg    <= local_now;
      lone_out_reg <= {1'b0, lone_check && lone_b, lone_check && lone_a};
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  reg  [      2:0] outcome;
  reg  [      2:0] flagged;
  reg  [REL_W-1:0] relative;

  // A and B a whole second or more apart that do not agree; only the local
  // clock settles it, taking the ring source within half a second of it
  wire             whole_split = both_ring && whole_differ_reg && !agree_reg[0] && !tie_reg;
  wire             tie_break = whole_split && local_reg && (zero_a_reg != zero_b_reg);
  wire [      2:0] left_out = ring_out_reg | lone_out_reg;
  wire [      2:0] part = part_reg & ~left_out;
  wire [      2:0] pair_live = {part[B] && part[P], part[A] && part[P], part[A] && part[B]};
  wire [      2:0] pair_agree = agree_reg & pair_live;
  wire [      1:0] sources = {1'b0, part[A]} + {1'b0, part[B]} + {1'b0, part[P]};
  wire [      1:0] agreeing = {1'b0, pair_agree[0]} + {1'b0, pair_agree[1]} + {1'b0, pair_agree[2]};

  // median from the signs of the differences: a < b, a < p, b < p
  wire             a_below_b = negative_reg[0];
  wire             a_below_p = negative_reg[1];
  wire             b_below_p = negative_reg[2];

  function [REL_W-1:0] pick3;
    input [1:0] index;
    input [REL_W-1:0] first;
    input [REL_W-1:0] second;
    input [REL_W-1:0] third;
    begin
      case (index)
        2'd0:    pick3 = first;
        2'd1:    pick3 = second;
        default: pick3 = third;
      endcase
    end
  endfunction

  // the only live or the only agreeing pair, and the lone source
  wire [1:0] live_pair = pair_live[0] ? 2'd0 : (pair_live[1] ? 2'd1 : 2'd2);
  wire [1:0] agree_pair = pair_agree[0] ? 2'd0 : (pair_agree[1] ? 2'd1 : 2'd2);
  wire [1:0] lone = part[A] ? 2'd0 : (part[B] ? 2'd1 : 2'd2);
  wire [1:0] median = (a_below_b != a_below_p) ? 2'd0 : ((a_below_b == b_below_p) ? 2'd1 : 2'd2);
  wire       live_agree = (live_pair == 2'd0) ? pair_agree[0] :
                          ((live_pair == 2'd1) ? pair_agree[1] : pair_agree[2]);

  wire [REL_W-1:0] lone_value = pick3(lone, rel_a_reg, rel_b_reg, rel_p_reg);
  wire [REL_W-1:0] median_value = pick3(median, rel_a_reg, rel_b_reg, rel_p_reg);
  wire [REL_W-1:0] live_mean = pick3(live_pair, mean_reg[0], mean_reg[1], mean_reg[2]);
  wire [REL_W-1:0] agree_mean = pick3(agree_pair, mean_reg[0], mean_reg[1], mean_reg[2]);

  function [2:0] third_of;
    input [1:0] pair;
    begin
      case (pair)
        2'd0:    third_of = 3'b100;
        2'd1:    third_of = 3'b010;
        default: third_of = 3'b001;
      endcase
    end
  endfunction

  always @(*) begin
    outcome  = OUT_ONE;
    flagged  = 3'b000;
    relative = lone_value;
    if (whole_split) begin
      outcome = OUT_WHOLE_SPLIT;
      flagged = part_reg;
    end else begin
      case (sources)
        2'd2: begin
          if (live_agree) begin
            outcome  = OUT_TWO_AGREE;
            relative = live_mean;
          end else begin
            outcome = OUT_TWO_SPLIT;
            flagged = part_reg;
          end
        end
        2'd3: begin
          if (agreeing == 2'd0) begin
            outcome = OUT_THREE_SPLIT;
            flagged = part_reg;
          end else if (agreeing == 2'd1) begin
            outcome  = OUT_THREE_REJECT;
            flagged  = third_of(agree_pair);
            relative = agree_mean;
          end else begin
            outcome  = OUT_THREE_MEDIAN;
            relative = median_value;
          end
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================
  reg         has_offset_reg;
  reg  [49:0] relative_reg;
  reg  [ 2:0] flagged_reg;
  reg         no_majority_reg;
  reg         not_voted_reg;
  reg  [ 2:0] reject_reg;
  reg         split_reg;

  wire        judge = (state_reg == ST_DECIDE) && !flush;
  wire        decide = judge && !tie_break;
  wire        split = (outcome == OUT_TWO_SPLIT) || (outcome == OUT_THREE_SPLIT) ||
                      (outcome == OUT_WHOLE_SPLIT);
  wire [ 2:0] rejected = ((outcome == OUT_THREE_REJECT) ? flagged : 3'b000) | left_out;

  assign retry = judge && tie_break;

  always @(posedge clk) begin
    if (rst) begin
      reject_reg <= 3'b000;
      split_reg  <= 1'b0;
    end else begin
      reject_reg <= decide ? rejected : 3'b000;
      split_reg  <= decide && split;
    end
  end

  // tie-break: the ring source whose W is not 0 leaves the vote
  always @(posedge clk) begin
    if (rst || flush || (state_reg == ST_IDLE)) begin
      tie_reg     <= 1'b0;
      ring_out_reg <= 3'b000;
    end else if (retry) begin
      tie_reg     <= 1'b1;
      ring_out_reg <= zero_a_reg ? 3'b010 : 3'b001;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      has_offset_reg  <= !split && (sources != 2'd0);
      relative_reg    <= relative;
      flagged_reg     <= flagged | left_out;
      no_majority_reg <= split;
      not_voted_reg   <= (sources == 2'd1);
    end
  end

  assign m_valid        = (state_reg == ST_OUT);
  assign m_has_offset   = has_offset_reg;
  assign m_relative     = relative_reg;
  assign m_whole_ref    = whole_ref_reg;
  assign m_part         = part_reg;
  assign m_flagged      = flagged_reg;
  assign m_no_majority  = no_majority_reg;
  assign m_not_voted    = not_voted_reg;
  assign m_whole_a      = whole_a_reg;
  assign m_phase_a      = phase_a_reg;
  assign m_whole_b      = whole_b_reg;
  assign m_phase_b      = phase_b_reg;
  assign m_phase_pps    = phase_pps_reg;
  assign m_stale        = stale_reg;
  assign ev_reject      = reject_reg;
  assign ev_no_majority = split_reg;

endmodule
