// =============================================================================
// tm_cover_servo.sv : servo vote and clock state cover points
// =============================================================================
`include "tm_defs.vh"

module tm_cover_servo (
    input wire                         clk,
    input wire                         rst,
    input wire                         cfg_enable,
    input wire [`TM_SERVO_STATE_W-1:0] state,
    input wire                         ev_step,
    input wire                         ev_missed,
    input wire                         vote_decide,
    input wire [                  2:0] vote_outcome,
    input wire                         vote_tie,
    input wire [                  2:0] vote_ring_out,
    input wire [                  2:0] vote_lone_out,
    input wire [                  2:0] vote_part,
    input wire                         vote_local,
    input wire                         vote_whole_agree,
    input wire                         vote_busy,
    input wire                         vote_stale
);

  // outcome codes of tm_servo_vote
  localparam [2:0] OUT_ONE = 3'd0;
  localparam [2:0] OUT_TWO_AGREE = 3'd1;
  localparam [2:0] OUT_TWO_SPLIT = 3'd2;
  localparam [2:0] OUT_THREE_MEDIAN = 3'd3;
  localparam [2:0] OUT_THREE_REJECT = 3'd4;
  localparam [2:0] OUT_THREE_SPLIT = 3'd5;
  localparam [2:0] OUT_WHOLE_SPLIT = 3'd6;

  wire free_run = state == `TM_SERVO_FREE_RUN;
  wire locking = state == `TM_SERVO_LOCKING;
  wire locked = state == `TM_SERVO_LOCKED;
  wire holdover = state == `TM_SERVO_HOLDOVER;
  wire unsync = state == `TM_SERVO_UNSYNC;

  // ---------------------------------------------------------------------------
  // Vote outcomes
  // ---------------------------------------------------------------------------
  c_servo_vote_one :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_ONE);

  c_servo_vote_two_agree :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_TWO_AGREE);

  c_servo_vote_two_split :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_TWO_SPLIT);

  c_servo_vote_three_median :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_THREE_MEDIAN);

  c_servo_vote_three_reject :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_THREE_REJECT);

  c_servo_vote_three_split :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_THREE_SPLIT);

  // ---------------------------------------------------------------------------
  // A and B apart in whole seconds
  // ---------------------------------------------------------------------------
  c_servo_whole_keep_a :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_tie && vote_ring_out == 3'b010);

  c_servo_whole_keep_b :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_tie && vote_ring_out == 3'b001);

  c_servo_whole_holdover :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_tie && holdover);

  c_servo_whole_pps_agree :
  cover property (@(posedge clk) disable iff (rst)
      vote_decide && vote_tie && vote_outcome == OUT_TWO_AGREE);

  c_servo_whole_pps_split :
  cover property (@(posedge clk) disable iff (rst)
      vote_decide && vote_tie && vote_outcome == OUT_TWO_SPLIT);

  c_servo_whole_alone :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_tie && vote_outcome == OUT_ONE);

  c_servo_whole_split_state :
  cover property (@(posedge clk) disable iff (rst)
      vote_decide && vote_outcome == OUT_WHOLE_SPLIT && !vote_local);

  c_servo_whole_split_no_zero :
  cover property (@(posedge clk) disable iff (rst)
      vote_decide && vote_outcome == OUT_WHOLE_SPLIT && vote_local);

  c_servo_whole_agree :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_whole_agree);

  // ---------------------------------------------------------------------------
  // Lone ring source rejected
  // ---------------------------------------------------------------------------
  c_servo_lone_pps :
  cover property (@(posedge clk) disable iff (rst)
      vote_decide && (vote_lone_out != 3'b000) && vote_part[2]);

  c_servo_lone_alone :
  cover property (@(posedge clk) disable iff (rst)
      vote_decide && (vote_lone_out != 3'b000) && !vote_part[2]);

  // ---------------------------------------------------------------------------
  // State transitions with the servo enabled
  // ---------------------------------------------------------------------------
  c_servo_free_run_to_locking :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && free_run ##1 locking);

  c_servo_locking_to_locked :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && locking ##1 locked);

  c_servo_locked_to_locking :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && locked ##1 locking);

  // a step in LOCKING restarts the lock counter and keeps the state
  c_servo_locking_step :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && locking && ev_step ##1 locking);

  c_servo_locked_to_holdover :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && locked && ev_missed ##1 holdover);

  c_servo_locking_to_free_run :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && locking && ev_missed ##1 free_run);

  c_servo_holdover_to_locked :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && holdover ##1 locked);

  c_servo_holdover_to_locking :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && holdover ##1 locking);

  c_servo_holdover_to_unsync :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && holdover ##1 unsync);

  c_servo_unsync_to_locking :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && unsync ##1 locking);

  // ---------------------------------------------------------------------------
  // Disable from every state the servo can leave
  // ---------------------------------------------------------------------------
  c_servo_disable_locking :
  cover property (@(posedge clk) disable iff (rst) !cfg_enable && locking);

  c_servo_disable_locked :
  cover property (@(posedge clk) disable iff (rst) !cfg_enable && locked);

  c_servo_disable_holdover :
  cover property (@(posedge clk) disable iff (rst) !cfg_enable && holdover);

  c_servo_disable_unsync :
  cover property (@(posedge clk) disable iff (rst) !cfg_enable && unsync);

  // a round held by the vote across a disable, and the servo enabled again before it is taken
  c_servo_disable_in_vote :
  cover property (@(posedge clk) disable iff (rst) !cfg_enable && vote_busy);

  c_servo_enable_stale :
  cover property (@(posedge clk) disable iff (rst) cfg_enable && vote_busy && vote_stale);

endmodule

bind tm_servo tm_cover_servo u_cover (
    .clk         (clk),
    .rst         (rst),
    .cfg_enable  (cfg_enable),
    .state       (state_now),
    .ev_step     (ev_step),
    .ev_missed   (ev_missed),
    .vote_decide (u_vote.decide),
    .vote_outcome(u_vote.outcome),
    .vote_tie    (u_vote.tie_reg),
    .vote_ring_out(u_vote.ring_out_reg),
    .vote_lone_out(u_vote.lone_out_reg),
    .vote_part   (u_vote.part_reg),
    .vote_local  (u_vote.local_reg),
    .vote_whole_agree(u_vote.both_ring && u_vote.whole_differ_reg && u_vote.agree_reg[0] &&
                      !u_vote.tie_reg),
    .vote_busy   (u_vote.state_reg != 3'd0),
    .vote_stale  (u_vote.stale_reg)
);
