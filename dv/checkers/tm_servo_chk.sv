// =============================================================================
// tm_servo_chk.sv : servo clock state, step and vote invariants
// =============================================================================
`include "tm_defs.vh"

module tm_servo_chk (
    input wire                         clk,
    input wire                         rst,
    input wire                         cfg_enable,
    input wire                         cfg_enable_a,
    input wire                         cfg_enable_b,
    input wire [                  7:0] cfg_miss_limit,
    input wire [                 31:0] cfg_round_period,
    input wire [`TM_SERVO_STATE_W-1:0] state,
    input wire [                  1:0] clock_state,
    input wire                         srv_active,
    input wire                         srv_step_valid,
    input wire                         ev_missed,
    input wire [                  7:0] missed_count,
    input wire                         ev_offset,
    input wire                         offset_unlock,
    input wire                         ev_step,
    input wire                         ev_state_change,
    input wire                         vote_decide,
    input wire [                  2:0] vote_outcome,
    input wire                         vote_judging,
    input wire                         vote_retry,
    input wire                         vote_tie,
    input wire [                  2:0] vote_ring_out,
    input wire [                 32:0] vote_whole_a,
    input wire [                 32:0] vote_whole_b,
    input wire                         vote_has_offset,
    input wire                         vote_no_majority,
    input wire [                  2:0] vote_part,
    input wire [                  2:0] vote_flagged,
    input wire [                 32:0] vote_whole_ref,
    input wire [                  2:0] vote_rejects,
    input wire                         servo_idle,
    input wire                         round_close,
    input wire                         vote_idle,
    input wire                         servo_take,
    input wire                         ring_valid,
    input wire                         ring_ready,
    input wire [                 49:0] ring_phase
);

  localparam [2:0] OUT_ONE = 3'd0;
  localparam [2:0] OUT_TWO_AGREE = 3'd1;
  localparam [2:0] OUT_TWO_SPLIT = 3'd2;
  localparam [2:0] OUT_THREE_MEDIAN = 3'd3;
  localparam [2:0] OUT_THREE_REJECT = 3'd4;
  localparam [2:0] OUT_THREE_SPLIT = 3'd5;
  localparam [2:0] OUT_WHOLE_SPLIT = 3'd6;

  // checks start after the first reset, because the state is random before it
  reg reset_seen;
  reg armed;
  initial begin
    reset_seen = 1'b0;
    armed = 1'b0;
  end
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    armed <= reset_seen && !rst;
  end

  wire locked = (state == `TM_SERVO_LOCKED);
  wire holdover = (state == `TM_SERVO_HOLDOVER);

  // ---------------------------------------------------------------------------
  // PPS gate
  // ---------------------------------------------------------------------------
  ap_gate_locked_only_locked :
  assert property (@(posedge clk) disable iff (!armed)
      (clock_state == `TM_CLOCK_LOCKED) |-> locked)
  else $error("tm_servo: PPS gate code LOCKED in state %0d", state);

  ap_gate_holdover_only_holdover :
  assert property (@(posedge clk) disable iff (!armed)
      (clock_state == `TM_CLOCK_HOLDOVER) |-> holdover)
  else $error("tm_servo: PPS gate code HOLDOVER in state %0d", state);

  ap_gate_follows_state :
  assert property (@(posedge clk) disable iff (!armed)
      (locked || holdover) |-> (clock_state != `TM_CLOCK_UNSYNC))
  else $error("tm_servo: PPS gate closed in state %0d", state);

  // ---------------------------------------------------------------------------
  // Leaving LOCKED
  // ---------------------------------------------------------------------------
  ap_miss_limit_floor :
  assert property (@(posedge clk) disable iff (!armed) cfg_miss_limit >= 8'd2)
  else $error("tm_servo: MISS_LIMIT %0d below 2", cfg_miss_limit);

  // a single missed round, the first since the last offset, keeps LOCKED
  ap_one_miss_keeps_lock :
  assert property (@(posedge clk) disable iff (!armed)
      locked && cfg_enable && ev_missed && (missed_count == 8'd0) && !ev_step |=> locked)
  else $error("tm_servo: one missed round left LOCKED");

  // LOCKED ends only by an unlock offset, a step, missed rounds or a disable
  ap_leave_locked_cause :
  assert property (@(posedge clk) disable iff (!armed)
      locked ##1 !locked |-> $past(
      !cfg_enable || ev_step || (ev_offset && offset_unlock) || ev_missed
  ))
  else $error("tm_servo: LOCKED left without a cause, now state %0d", state);

  ap_holdover_from_misses :
  assert property (@(posedge clk) disable iff (!armed)
      locked ##1 holdover |-> $past(ev_missed && (missed_count >= 8'd1)))
  else $error("tm_servo: LOCKED to HOLDOVER before two missed rounds");

  // The run counts missed rounds since the last offset, step or disable, and
  // the quiet count the cycles since then, while the round period stays put.
  reg [ 1:0] miss_run;
  reg [33:0] quiet;
  reg        period_moved;
  reg [31:0] period_seen;
  wire quiet_restart = !cfg_enable || ev_offset || ev_step;

  always @(posedge clk) begin
    period_seen <= cfg_round_period;
    if (rst || quiet_restart) begin
      miss_run     <= 2'd0;
      quiet        <= 34'd0;
      period_moved <= 1'b0;
    end else begin
      if (ev_missed && miss_run != 2'd3) miss_run <= miss_run + 2'd1;
      if (quiet != {34{1'b1}}) quiet <= quiet + 34'd1;
      if (cfg_round_period != period_seen) period_moved <= 1'b1;
    end
  end

  ap_holdover_two_rounds :
  assert property (@(posedge clk) disable iff (!armed)
      locked ##1 holdover |-> $past(
      ev_missed && (miss_run != 2'd0) &&
      (period_moved || ({1'b0, quiet} + 35'd1 >= {2'b00, cfg_round_period, 1'b0}))
  ))
  else $error("tm_servo: LOCKED to HOLDOVER before two whole missed rounds");

  // ---------------------------------------------------------------------------
  // Step and state events
  // ---------------------------------------------------------------------------
  ap_step_single_cycle :
  assert property (@(posedge clk) disable iff (!armed) srv_step_valid |=> !srv_step_valid)
  else $error("tm_servo: srv_step_valid held for two cycles");

  ap_step_only_active :
  assert property (@(posedge clk) disable iff (!armed) srv_step_valid |-> srv_active)
  else $error("tm_servo: step while the servo is not active");

  ap_state_change_event :
  assert property (@(posedge clk) disable iff (!armed) (state != $past(state)) |=> ev_state_change)
  else $error("tm_servo: state change without its interrupt event");

  ap_free_run_when_disabled :
  assert property (@(posedge clk) disable iff (!armed) !cfg_enable |=> (state == `TM_SERVO_FREE_RUN))
  else $error("tm_servo: state %0d with the servo disabled", state);

  // ---------------------------------------------------------------------------
  // Whole seconds of A and B
  // ---------------------------------------------------------------------------
  // the clock state read by the vote must hold the outcome of the round before
  ap_vote_after_servo :
  assert property (@(posedge clk) disable iff (!armed) vote_judging |-> servo_idle)
  else $error("tm_servo: round voted while the servo still works on the one before");

  ap_tie_break_state :
  assert property (@(posedge clk) disable iff (!armed) vote_retry |-> $past(locked || holdover))
  else $error("tm_servo: whole seconds settled by the local clock in state %0d", $past(state));

  ap_tie_break_keeps_zero :
  assert property (@(posedge clk) disable iff (!armed)
      vote_retry |-> ((vote_whole_a == 33'd0) != (vote_whole_b == 33'd0)))
  else $error("tm_servo: tie-break with W_A %0d and W_B %0d", vote_whole_a, vote_whole_b);

  ap_tie_break_rejects_other :
  assert property (@(posedge clk) disable iff (!armed)
      vote_retry |=> vote_tie && (vote_whole_ref == 33'd0) &&
      (vote_ring_out == ((vote_whole_a == 33'd0) ? 3'b010 : 3'b001)))
  else $error("tm_servo: tie-break kept the wrong ring source");

  ap_tie_break_counted :
  assert property (@(posedge clk) disable iff (!armed)
      vote_decide && vote_tie |=> ((vote_rejects & vote_ring_out) == vote_ring_out) &&
      ((vote_flagged & vote_ring_out) == vote_ring_out))
  else $error("tm_servo: ring source left out by the tie-break not flagged and counted");

  ap_whole_split_no_offset :
  assert property (@(posedge clk) disable iff (!armed)
      vote_decide && (vote_outcome == OUT_WHOLE_SPLIT) |=>
      !vote_has_offset && vote_no_majority && (vote_flagged == vote_part))
  else $error("tm_servo: whole-second split used an offset");

  // ---------------------------------------------------------------------------
  // Lone ring source
  // ---------------------------------------------------------------------------
  // The vote reads the state and the enables in the cycle before its decision.
  wire        lone_a = vote_part[0] && !vote_part[1];
  wire        lone_b = vote_part[1] && !vote_part[0];
  wire [ 2:0] lone_mask = {1'b0, lone_b, lone_a};
  wire [32:0] lone_whole = lone_a ? vote_whole_a : vote_whole_b;
  wire        lone_guard = (locked || holdover) && cfg_enable_a && cfg_enable_b;

  ap_lone_ring_rejected :
  assert property (@(posedge clk) disable iff (!armed)
      vote_decide && (lone_a || lone_b) && (lone_whole != 33'd0) && $past(lone_guard) |=>
      ((vote_rejects & lone_mask) == lone_mask) && ((vote_flagged & lone_mask) == lone_mask) &&
      (vote_whole_ref == 33'd0) && (vote_has_offset == vote_part[2]) && !vote_no_majority)
  else $error("tm_servo: lone ring source off the local second used in LOCKED or HOLDOVER");

  ap_lone_ring_kept :
  assert property (@(posedge clk) disable iff (!armed)
      vote_decide && (lone_a || lone_b) && !((lone_whole != 33'd0) && $past(lone_guard)) |=>
      ((vote_rejects & lone_mask) == 3'b000) && (vote_whole_ref == lone_whole))
  else $error("tm_servo: lone ring source rejected although its seconds stand");

  // ---------------------------------------------------------------------------
  // Disable between a round's close and the servo taking it
  // ---------------------------------------------------------------------------
  // A round that the vote held in any cycle with the servo disabled, or that the
  // servo took while disabled, applies no offset and no step, even once the
  // servo is enabled again.
  reg held_disabled;
  reg taken_disabled;

  always @(posedge clk) begin
    if (rst) begin
      held_disabled  <= 1'b0;
      taken_disabled <= 1'b0;
    end else begin
      if (vote_idle) held_disabled <= round_close && !cfg_enable;
      else if (!cfg_enable) held_disabled <= 1'b1;
      if (servo_take) taken_disabled <= held_disabled || !cfg_enable;
    end
  end

  ap_disabled_round_dropped :
  assert property (@(posedge clk) disable iff (!armed) taken_disabled |-> !ev_offset && !ev_step)
  else $error("tm_servo: a round held across a disable was applied");

  // ---------------------------------------------------------------------------
  // Ring sample handshake
  // ---------------------------------------------------------------------------
  ap_ring_sample_held :
  assert property (@(posedge clk) disable iff (!armed || !cfg_enable)
      ring_valid && !ring_ready |=> ring_valid && $stable(ring_phase))
  else $error("tm_servo: ring sample dropped or changed before it was taken");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_vote_one :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_ONE);
  c_vote_two_agree :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_TWO_AGREE);
  c_vote_two_split :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_TWO_SPLIT);
  c_vote_three_median :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_THREE_MEDIAN);
  c_vote_three_reject :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_THREE_REJECT);
  c_vote_three_split :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_THREE_SPLIT);
  c_vote_whole_split :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_outcome == OUT_WHOLE_SPLIT);
  c_vote_whole_tie :
  cover property (@(posedge clk) disable iff (rst) vote_decide && vote_tie);

  `define TM_SERVO_MOVE(name, from, to) \
  name : cover property (@(posedge clk) disable iff (rst) (state == (from)) ##1 (state == (to)));

  `TM_SERVO_MOVE(c_free_run_to_locking, `TM_SERVO_FREE_RUN, `TM_SERVO_LOCKING)
  `TM_SERVO_MOVE(c_locking_to_locked, `TM_SERVO_LOCKING, `TM_SERVO_LOCKED)
  `TM_SERVO_MOVE(c_locked_to_locking, `TM_SERVO_LOCKED, `TM_SERVO_LOCKING)
  `TM_SERVO_MOVE(c_locked_to_holdover, `TM_SERVO_LOCKED, `TM_SERVO_HOLDOVER)
  `TM_SERVO_MOVE(c_locking_to_free_run, `TM_SERVO_LOCKING, `TM_SERVO_FREE_RUN)
  `TM_SERVO_MOVE(c_holdover_to_locked, `TM_SERVO_HOLDOVER, `TM_SERVO_LOCKED)
  `TM_SERVO_MOVE(c_holdover_to_locking, `TM_SERVO_HOLDOVER, `TM_SERVO_LOCKING)
  `TM_SERVO_MOVE(c_holdover_to_unsync, `TM_SERVO_HOLDOVER, `TM_SERVO_UNSYNC)
  `TM_SERVO_MOVE(c_unsync_to_locking, `TM_SERVO_UNSYNC, `TM_SERVO_LOCKING)
  `TM_SERVO_MOVE(c_locked_to_free_run, `TM_SERVO_LOCKED, `TM_SERVO_FREE_RUN)
  `TM_SERVO_MOVE(c_holdover_to_free_run, `TM_SERVO_HOLDOVER, `TM_SERVO_FREE_RUN)
  `TM_SERVO_MOVE(c_unsync_to_free_run, `TM_SERVO_UNSYNC, `TM_SERVO_FREE_RUN)

  `undef TM_SERVO_MOVE

  c_locking_step_restart :
  cover property (@(posedge clk) disable iff (rst) (state == `TM_SERVO_LOCKING) && ev_step);

endmodule

bind tm_servo tm_servo_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .cfg_enable     (cfg_enable),
    .cfg_enable_a   (cfg_enable_a),
    .cfg_enable_b   (cfg_enable_b),
    .cfg_miss_limit (cfg_miss_limit),
    .cfg_round_period(cfg_round_period),
    .state          (state),
    .clock_state    (clock_state),
    .srv_active     (srv_active),
    .srv_step_valid (srv_step_valid),
    .ev_missed      (ev_missed),
    .missed_count   (u_state.missed_reg),
    .ev_offset      (ev_offset),
    .offset_unlock  (offset_unlock),
    .ev_step        (ev_step),
    .ev_state_change(ev_state_change),
    .vote_decide    (u_vote.decide),
    .vote_outcome   (u_vote.outcome),
    .vote_judging   (u_vote.state_reg == 3'd6),
    .vote_retry     (u_vote.retry),
    .vote_tie       (u_vote.tie_reg),
    .vote_ring_out  (u_vote.ring_out_reg),
    .vote_whole_a   (u_vote.whole_a_reg),
    .vote_whole_b   (u_vote.whole_b_reg),
    .vote_has_offset(u_vote.m_has_offset),
    .vote_no_majority(u_vote.m_no_majority),
    .vote_part      (u_vote.m_part),
    .vote_flagged   (u_vote.m_flagged),
    .vote_whole_ref (u_vote.m_whole_ref),
    .vote_rejects   (u_vote.ev_reject),
    .servo_idle     (u_pi.state_reg == 5'd0),
    .round_close    (round_close),
    .vote_idle      (u_vote.state_reg == 3'd0),
    .servo_take     (result_valid && result_ready),
    .ring_valid     (ring_valid),
    .ring_ready     (ring_ready),
    .ring_phase     (ring_phase)
);
