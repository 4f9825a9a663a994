// =============================================================================
// servo_miss_prop.sv : LOCKED left for HOLDOVER after two missed rounds
// =============================================================================
`include "tm_defs.vh"

module servo_miss_prop (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [ 7:0] cfg_lock_count,
    input wire [ 7:0] cfg_miss_limit,
    input wire [31:0] cfg_round_period,
    input wire [31:0] cfg_holdover_limit,
    input wire [39:0] cfg_nominal,
    input wire        ev_offset,
    input wire        offset_lock,
    input wire        offset_unlock,
    input wire        ev_step,
    input wire [39:0] pi_addend,
    input wire [39:0] integral
);

  wire [`TM_SERVO_STATE_W-1:0] state;
  wire [                  1:0] clock_state;
  wire                         ev_missed;

  tm_servo_state dut (
      .clk               (clk),
      .rst               (rst),
      .cfg_enable        (cfg_enable),
      .cfg_lock_count    (cfg_lock_count),
      .cfg_miss_limit    (cfg_miss_limit),
      .cfg_round_period  (cfg_round_period),
      .cfg_holdover_limit(cfg_holdover_limit),
      .cfg_nominal       (cfg_nominal),
      .ev_offset         (ev_offset),
      .offset_lock       (offset_lock),
      .offset_unlock     (offset_unlock),
      .ev_step           (ev_step),
      .pi_addend         (pi_addend),
      .integral          (integral),
      .srv_active        (),
      .srv_addend        (),
      .state             (state),
      .clock_state       (clock_state),
      .integral_clear    (),
      .ev_missed         (ev_missed),
      .ev_state_change   ()
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, round period fixed after it
  // ---------------------------------------------------------------------------
  // The registers store MISS_LIMIT at its floor of 2.
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    else assume (!rst);
    assume (cfg_miss_limit >= 8'd2);
  end

  always @(posedge clk) begin
    if (started_reg) assume (cfg_round_period == $past(cfg_round_period));
  end

  // ---------------------------------------------------------------------------
  // Reference: missed rounds and quiet cycles since the last offset
  // ---------------------------------------------------------------------------
  // A round is missed when the period passes with no offset or step. The run
  // counts missed-round pulses since the last offset, step or disable, and the
  // quiet count counts the cycles since then.
  reg  [ 1:0] run_reg;
  reg  [33:0] quiet_reg;

  wire        quiet_restart = !cfg_enable || ev_offset || ev_step;
  wire [33:0] period = {2'd0, cfg_round_period};

  always @(posedge clk) begin
    if (rst || quiet_restart) begin
      run_reg   <= 2'd0;
      quiet_reg <= 34'd0;
    end else begin
      if (ev_missed && run_reg != 2'd3) run_reg <= run_reg + 2'd1;
      if (quiet_reg != {34{1'b1}}) quiet_reg <= quiet_reg + 34'd1;
    end
  end

  wire locked = (state == `TM_SERVO_LOCKED);
  wire locked_next = (dut.state_next == `TM_SERVO_LOCKED);
  wire holdover_next = (dut.state_next == `TM_SERVO_HOLDOVER);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (started_reg && !rst) begin
      // LOCKED is left for HOLDOVER only on a second missed round in a row
      if (locked && holdover_next) begin
        assert (ev_missed);
        assert (run_reg != 2'd0);
        assert ({1'b0, quiet_reg} + 35'd1 >= {period, 1'b0});
      end

      // any other way out of LOCKED needs an offset, a step or a disable
      if (locked && !locked_next && !holdover_next) assert (quiet_restart);

      // invariants for the induction
      assert (dut.missed_reg <= {6'd0, run_reg} || run_reg == 2'd3);
      assert ({2'd0, dut.timer_reg} <= quiet_reg);
      if (dut.missed_reg != 8'd0) assert (quiet_reg >= period + {2'd0, dut.timer_reg});
    end
  end

endmodule
