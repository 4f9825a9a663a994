// =============================================================================
// pps_gate_prop.sv : servo gate code and PPS starts behind it
// =============================================================================
`include "tm_defs.vh"

module pps_gate_prop (
    input wire clk,
    input wire rst,

    // servo state machine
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
    input wire [39:0] integral,

    // clock and PPS registers
    input wire [39:0] cfg_addend,
    input wire        set_valid,
    input wire [47:0] set_sec,
    input wire [31:0] set_ns,
    input wire        step_valid,
    input wire [31:0] step_sec,
    input wire [31:0] step_ns,
    input wire [ 1:0] host_clock_state,
    input wire        cfg_pps_enable,
    input wire [27:0] cfg_pps_width,
    input wire        srv_step_valid,
    input wire [31:0] srv_step_sec,
    input wire [31:0] srv_step_ns
);

  localparam [31:0] NS_PER_SEC = 32'd1_000_000_000;

  wire [`TM_SERVO_STATE_W-1:0] state;
  wire [                  1:0] servo_clock_state;
  wire                         srv_active;
  wire [                 39:0] srv_addend;

  tm_servo_state u_state (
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
      .srv_active        (srv_active),
      .srv_addend        (srv_addend),
      .state             (state),
      .clock_state       (servo_clock_state),
      .integral_clear    (),
      .ev_missed         (),
      .ev_state_change   ()
  );

  // The register block hands the PHC the servo's code while the servo is
  // active and the host's CLOCK_STATE otherwise.
  wire [1:0] clock_state = srv_active ? servo_clock_state : host_clock_state;
  wire       pps_out;

  tm_phc u_phc (
      .clk            (clk),
      .rst            (rst),
      .cfg_addend     (cfg_addend),
      .set_valid      (set_valid),
      .set_sec        (set_sec),
      .set_ns         (set_ns),
      .step_valid     (step_valid),
      .step_sec       (step_sec),
      .step_ns        (step_ns),
      .time_bus       (),
      .raw_bus        (),
      .cfg_clock_state(clock_state),
      .cfg_pps_enable (cfg_pps_enable),
      .cfg_pps_width  (cfg_pps_width),
      .pps_out        (pps_out),
      .cap_in         (3'd0),
      .cap_pop        (3'd0),
      .cap_count      (),
      .cap_head       (),
      .ev_cap_overflow(),
      .srv_active     (srv_active),
      .srv_addend     (srv_addend),
      .srv_step_valid (srv_step_valid),
      .srv_step_sec   (srv_step_sec),
      .srv_step_ns    (srv_step_ns),
      .pps_cap_valid  (),
      .pps_cap_time   ()
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, set and step values as the registers take them
  // ---------------------------------------------------------------------------
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    else assume (!rst);
    assume (set_ns < NS_PER_SEC);
    assume (step_ns < NS_PER_SEC);
    assume (srv_step_ns < NS_PER_SEC);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  reg pps_prev_reg;
  reg gate_prev_reg;
  reg servo_prev_reg;
  reg servo_open_prev_reg;

  wire locked = (state == `TM_SERVO_LOCKED);
  wire holdover = (state == `TM_SERVO_HOLDOVER);
  wire gate = cfg_pps_enable & ((clock_state == `TM_CLOCK_LOCKED) |
      (clock_state == `TM_CLOCK_HOLDOVER));

  always @(posedge clk) begin
    pps_prev_reg        <= pps_out;
    gate_prev_reg       <= gate;
    servo_prev_reg      <= srv_active;
    servo_open_prev_reg <= locked | holdover;
  end

  always @(posedge clk) begin
    if (started_reg && !rst) begin
      // the servo's code opens the gate in LOCKED and HOLDOVER only
      if (servo_clock_state == `TM_CLOCK_LOCKED) assert (locked);
      if (servo_clock_state == `TM_CLOCK_HOLDOVER) assert (holdover);

      // a pulse starts only behind an open gate, and under the servo only in
      // LOCKED or HOLDOVER
      if (pps_out && !pps_prev_reg) begin
        assert (gate_prev_reg);
        if (servo_prev_reg) assert (servo_open_prev_reg);
      end
    end
  end

endmodule
