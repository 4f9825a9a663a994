// =============================================================================
// tm_servo_state.v : clock state, round timer, holdover and addend
// =============================================================================
`include "tm_defs.vh"

module tm_servo_state (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [ 7:0] cfg_lock_count,
    // MISS_LIMIT as the registers store it, never below 2
    input wire [ 7:0] cfg_miss_limit,
    input wire [31:0] cfg_round_period,
    input wire [31:0] cfg_holdover_limit,
    input wire [39:0] cfg_nominal,

    // round outcomes
    input wire        ev_offset,
    input wire        offset_lock,
    input wire        offset_unlock,
    input wire        ev_step,
    input wire [39:0] pi_addend,
    input wire [39:0] integral,

    output wire                         srv_active,
    output wire [                 39:0] srv_addend,
    output wire [`TM_SERVO_STATE_W-1:0] state,
    output wire [                  1:0] clock_state,
    output wire                         integral_clear,
    output wire                         ev_missed,
    output wire                         ev_state_change
);


  // ===========================================================================
  // Round timer and missed rounds
  // ===========================================================================
  reg [`TM_SERVO_STATE_W-1:0] state_reg;
  reg [31:0] timer_reg;
  reg [7:0] missed_reg;
  reg enable_reg;

  wire used = ev_offset || ev_step;
  wire [31:0] period_last = (cfg_round_period == 32'd0) ? 32'd0 : cfg_round_period - 32'd1;
  wire missed = cfg_enable && enable_reg && !used && (timer_reg >= period_last);
  wire [7:0] missed_next = (missed_reg == 8'hFF) ? missed_reg : missed_reg + 8'd1;
  wire miss_out = missed && (missed_next >= cfg_miss_limit);

  always @(posedge clk) begin
    if (rst) begin
      timer_reg  <= 32'd0;
      missed_reg <= 8'd0;
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= cfg_enable;
      if (!cfg_enable || !enable_reg || used) begin
        timer_reg  <= 32'd0;
        missed_reg <= 8'd0;
      end else if (missed) begin
        timer_reg  <= 32'd0;
        missed_reg <= missed_next;
      end else begin
        timer_reg <= timer_reg + 32'd1;
      end
    end
  end

  // ===========================================================================
  // Holdover timer, in units of 256 cycles
  // ===========================================================================
  reg [7:0] hold_cycles_reg;
  reg [31:0] hold_units_reg;

  wire hold_out = (state_reg == `TM_SERVO_HOLDOVER) && (hold_units_reg >= cfg_holdover_limit);

  always @(posedge clk) begin
    if (rst || (state_reg != `TM_SERVO_HOLDOVER)) begin
      hold_cycles_reg <= 8'd0;
      hold_units_reg  <= 32'd0;
    end else begin
      hold_cycles_reg <= hold_cycles_reg + 8'd1;
      if ((hold_cycles_reg == 8'hFF) && (hold_units_reg != 32'hFFFF_FFFF))
        hold_units_reg <= hold_units_reg + 32'd1;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [                  7:0] lock_count_reg;
  reg  [`TM_SERVO_STATE_W-1:0] state_next;
  reg                          lock_restart;
  reg                          lock_advance;

  wire [                  7:0] lock_needed = (cfg_lock_count == 8'd0) ? 8'd1 : cfg_lock_count;
  wire [                  7:0] lock_count_next = lock_count_reg + 8'd1;

  always @(*) begin
    state_next   = state_reg;
    lock_restart = 1'b0;
    lock_advance = 1'b0;
    if (!cfg_enable) begin
      state_next = `TM_SERVO_FREE_RUN;
    end else if (ev_step) begin
      state_next   = `TM_SERVO_LOCKING;
      lock_restart = 1'b1;
    end else if (ev_offset) begin
      case (state_reg)
        `TM_SERVO_LOCKING: begin
          if (offset_lock) begin
            lock_advance = 1'b1;
            if (lock_count_next >= lock_needed) state_next = `TM_SERVO_LOCKED;
          end else begin
            lock_restart = 1'b1;
          end
        end
        `TM_SERVO_LOCKED: begin
          if (offset_unlock) begin
            state_next   = `TM_SERVO_LOCKING;
            lock_restart = 1'b1;
          end
        end
        `TM_SERVO_HOLDOVER: begin
          if (offset_lock) begin
            state_next = `TM_SERVO_LOCKED;
          end else begin
            state_next   = `TM_SERVO_LOCKING;
            lock_restart = 1'b1;
          end
        end
        default: begin
          state_next   = `TM_SERVO_LOCKING;
          lock_restart = 1'b1;
        end
      endcase
    end else if (miss_out && (state_reg == `TM_SERVO_LOCKED)) begin
      state_next = `TM_SERVO_HOLDOVER;
    end else if (miss_out && (state_reg == `TM_SERVO_LOCKING)) begin
      state_next = `TM_SERVO_FREE_RUN;
    end else if (hold_out) begin
      state_next = `TM_SERVO_UNSYNC;
    end
  end

  function [1:0] gate_code;
    input [`TM_SERVO_STATE_W-1:0] code;
    begin
      case (code)
        `TM_SERVO_LOCKED:   gate_code = `TM_CLOCK_LOCKED;
        `TM_SERVO_HOLDOVER: gate_code = `TM_CLOCK_HOLDOVER;
        `TM_SERVO_UNSYNC:   gate_code = `TM_CLOCK_EXPIRED;
        default:            gate_code = `TM_CLOCK_UNSYNC;
      endcase
    end
  endfunction

  reg [1:0] clock_state_reg;
  reg       change_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= `TM_SERVO_FREE_RUN;
      clock_state_reg <= `TM_CLOCK_UNSYNC;
      lock_count_reg  <= 8'd0;
      change_reg      <= 1'b0;
    end else begin
      state_reg       <= state_next;
      clock_state_reg <= gate_code(state_next);
      change_reg      <= (state_next != state_reg);
      if (lock_restart || (state_next != `TM_SERVO_LOCKING)) lock_count_reg <= 8'd0;
      else if (lock_advance) lock_count_reg <= lock_count_next;
    end
  end

  // ===========================================================================
  // Addend to the PHC
  // ===========================================================================
  reg  [39:0] addend_reg;
  reg  [39:0] hold_addend_reg;
  reg         active_reg;

  wire [41:0] hold_sum;

  tm_servo_add #(
      .WIDTH(42)
  ) u_hold_sum (
      .clk     (clk),
      .a       ({2'b00, cfg_nominal}),
      .b       ({{2{integral[39]}}, integral}),
      .invert  (1'b0),
      .carry_in(1'b0),
      .sum     (hold_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      active_reg      <= 1'b0;
      addend_reg      <= 40'd0;
      hold_addend_reg <= 40'd0;
    end else begin
      active_reg <= cfg_enable;
      if (hold_sum[41]) hold_addend_reg <= 40'd0;
      else if (hold_sum[40]) hold_addend_reg <= 40'hFF_FFFF_FFFF;
      else hold_addend_reg <= hold_sum[39:0];
      case (state_reg)
        `TM_SERVO_LOCKING, `TM_SERVO_LOCKED:  addend_reg <= pi_addend;
        `TM_SERVO_HOLDOVER, `TM_SERVO_UNSYNC: addend_reg <= hold_addend_reg;
        default:                              addend_reg <= cfg_nominal;
      endcase
    end
  end

  assign srv_active      = active_reg;
  assign srv_addend      = addend_reg;
  assign state           = state_reg;
  assign clock_state     = clock_state_reg;
  assign integral_clear  = (state_reg == `TM_SERVO_FREE_RUN) && !used;
  assign ev_missed       = missed;
  assign ev_state_change = change_reg;

endmodule
