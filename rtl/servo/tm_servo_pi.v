// =============================================================================
// tm_servo_pi.v : step decision, PI update and round report
// =============================================================================
`include "tm_defs.vh"

module tm_servo_pi (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [21:0] cfg_kp,
    input wire [21:0] cfg_ki,
    input wire [29:0] cfg_step_threshold,
    input wire [29:0] cfg_lock_threshold,
    input wire [29:0] cfg_unlock_threshold,
    input wire [39:0] cfg_nominal,
    input wire        integral_clear,

    // vote result and the round's own samples
    input  wire        s_valid,
    output wire        s_ready,
    input  wire        s_has_offset,
    input  wire [49:0] s_relative,
    input  wire [32:0] s_whole_ref,
    input  wire [ 2:0] s_part,
    input  wire [ 2:0] s_flagged,
    input  wire        s_no_majority,
    input  wire        s_not_voted,
    input  wire [32:0] s_whole_a,
    input  wire [49:0] s_phase_a,
    input  wire [32:0] s_whole_b,
    input  wire [49:0] s_phase_b,
    input  wire [49:0] s_phase_pps,
    input  wire        s_stale,

    // step through the PHC, and the flush of every stored sample
    output wire        step_valid,
    output wire [31:0] step_sec,
    output wire [31:0] step_ns,
    output wire        flush,

    // round outcome for the state machine
    output wire        ev_offset,
    output wire        offset_lock,
    output wire        offset_unlock,
    output wire        ev_step,
    output wire [39:0] pi_addend,
    output wire [39:0] integral,

    // report, all fields change together
    output wire        publish,
    output wire [10:0] report_status,
    output wire [63:0] report_offset_a,
    output wire [63:0] report_offset_b,
    output wire [63:0] report_offset_pps,
    output wire [63:0] report_offset_used,
    output wire [39:0] report_integral
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Offsets are 51 bits, a 35-bit nanosecond part above 16 fraction bits. A
  // second has zero fraction bits, so it is added on the nanosecond part.
  localparam OFFSET_W = 51;
  localparam [34:0] SECOND_NS = 35'd1_000_000_000;
  localparam [46:0] SECOND = 47'd65_536_000_000_000;
  localparam [35:0] STEP_SECOND_NS = 36'd1_000_000_000;
  // beyond this many whole seconds a reported offset saturates whatever its phase
  localparam signed [32:0] WHOLE_FAR = 33'sd140_739;
  localparam [63:0] SAT_HIGH = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam [63:0] SAT_LOW = 64'h8000_0000_0000_0000;
  localparam [39:0] INTEGRAL_HIGH = 40'h7F_FFFF_FFFF;
  localparam [39:0] INTEGRAL_LOW = 40'h80_0000_0000;
  localparam [39:0] ADDEND_HIGH = 40'hFF_FFFF_FFFF;

  // The small operand (gain mantissa or whole seconds) is the one added, the
  // 47-bit one (offset or a second) is shifted through, so the adder is short.
  localparam MUL_A_W = 20;
  localparam MUL_B_W = 47;
  localparam PROD_W = MUL_A_W + MUL_B_W;

  // A gain term beyond 2^42 saturates the integral and the addend whatever
  // their other terms, so terms are clamped to 43 bits before those sums.
  localparam TERM_W = 43;
  localparam SUM_W = 45;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_NEAR = 5'd1;
  localparam [4:0] ST_NEGATE = 5'd2;
  localparam [4:0] ST_ABS = 5'd3;
  localparam [4:0] ST_LIMITS = 5'd4;
  localparam [4:0] ST_DECIDE = 5'd5;
  localparam [4:0] ST_STEP_START = 5'd6;
  localparam [4:0] ST_STEP_NORM = 5'd7;
  localparam [4:0] ST_STEP_OUT = 5'd8;
  localparam [4:0] ST_MUL_I = 5'd9;
  localparam [4:0] ST_SHIFT_I = 5'd10;
  localparam [4:0] ST_CLAMP_I = 5'd11;
  localparam [4:0] ST_SUB_I = 5'd12;
  localparam [4:0] ST_SAT_I = 5'd13;
  localparam [4:0] ST_MUL_P = 5'd14;
  localparam [4:0] ST_SHIFT_P = 5'd15;
  localparam [4:0] ST_CLAMP_P = 5'd16;
  localparam [4:0] ST_SUB_P = 5'd17;
  localparam [4:0] ST_COMMIT = 5'd18;
  localparam [4:0] ST_SHOW = 5'd19;
  localparam [4:0] ST_SHOW_MUL = 5'd20;
  localparam [4:0] ST_SHOW_ADD = 5'd21;
  localparam [4:0] ST_SHOW_SAT = 5'd22;
  localparam [4:0] ST_PUBLISH = 5'd23;

  // report slots
  localparam [1:0] SHOW_A = 2'd0;
  localparam [1:0] SHOW_B = 2'd1;
  localparam [1:0] SHOW_USED = 2'd2;
  localparam [1:0] SHOW_DONE = 2'd3;

  // ===========================================================================
  // Round taken
  // ===========================================================================
  reg  [ 4:0] state_reg;
  reg         settle_reg;
  reg         has_offset_reg;
  reg  [49:0] relative_reg;
  reg  [32:0] whole_ref_reg;
  reg  [ 2:0] part_reg;
  reg  [ 2:0] flagged_reg;
  reg         no_majority_reg;
  reg         not_voted_reg;
  reg  [32:0] whole_a_reg;
  reg  [49:0] phase_a_reg;
  reg  [32:0] whole_b_reg;
  reg  [49:0] phase_b_reg;
  reg  [49:0] phase_pps_reg;
  reg         stepped_reg;

  // A round is taken while the servo is disabled too, and then dropped, so
  // that none waits in the vote until the servo is enabled again.
  wire        take = (state_reg == ST_IDLE) && s_valid;

  assign s_ready = take;

  always @(posedge clk) begin
    if (take) begin
      has_offset_reg  <= s_has_offset;
      relative_reg    <= s_relative;
      whole_ref_reg   <= s_whole_ref;
      part_reg        <= s_part;
      flagged_reg     <= s_flagged;
      no_majority_reg <= s_no_majority;
      not_voted_reg   <= s_not_voted;
      whole_a_reg     <= s_whole_a;
      phase_a_reg     <= s_phase_a;
      whole_b_reg     <= s_whole_b;
      phase_b_reg     <= s_phase_b;
      phase_pps_reg   <= s_phase_pps;
    end
  end

  // ===========================================================================
  // Offset and thresholds
  // ===========================================================================
  reg [OFFSET_W-1:0] offset_reg;
  reg [OFFSET_W-1:0] magnitude_reg;
  reg near_reg;
  reg lock_reg;
  reg unlock_reg;
  reg beyond_reg;
  wire [OFFSET_W-1:0] negated;

  wire ref_zero = (whole_ref_reg == 33'd0);
  wire ref_plus = (whole_ref_reg == 33'd1);
  wire ref_minus = (whole_ref_reg == {33{1'b1}});
  wire [34:0] relative_ns = {relative_reg[49], relative_reg[49:16]};
  wire [34:0] near_ns = relative_ns + (ref_plus ? SECOND_NS : (ref_minus ? -SECOND_NS : 35'd0));

  tm_servo_add #(
      .WIDTH(OFFSET_W)
  ) u_negate (
      .clk     (clk),
      .a       ({OFFSET_W{1'b0}}),
      .b       (offset_reg),
      .invert  (1'b1),
      .carry_in(1'b1),
      .sum     (negated)
  );

  // magnitude above, or at most, a threshold of whole nanoseconds
  function above_ns;
    input [OFFSET_W-1:0] value;
    input [29:0] limit;
    begin
      above_ns = (value[OFFSET_W-1:16] > {5'd0, limit}) ||
                 ((value[OFFSET_W-1:16] == {5'd0, limit}) && (value[15:0] != 16'd0));
    end
  endfunction

  always @(posedge clk) begin
    case (state_reg)
      ST_NEAR: begin
        offset_reg <= {near_ns, relative_reg[15:0]};
        near_reg   <= ref_zero || ref_plus || ref_minus;
      end
      ST_ABS:  magnitude_reg <= offset_reg[OFFSET_W-1] ? negated : offset_reg;
      ST_LIMITS: begin
        beyond_reg <= above_ns(magnitude_reg, cfg_step_threshold);
        lock_reg   <= !above_ns(magnitude_reg, cfg_lock_threshold);
        unlock_reg <= above_ns(magnitude_reg, cfg_unlock_threshold);
      end
      default: ;
    endcase
  end

  wire               step_due = !near_reg || beyond_reg;

  // ===========================================================================
  // Multiplier, shared by the gains and the report
  // ===========================================================================
  reg                mul_start;
  reg  [MUL_A_W-1:0] mul_a;
  reg  [MUL_B_W-1:0] mul_b;
  wire               mul_done;
  wire [ PROD_W-1:0] mul_product;
  reg                mul_wait_reg;

  tm_servo_mul #(
      .A_W   (MUL_A_W),
      .B_W   (MUL_B_W),
      .STEP_W(6)
  ) u_mul (
      .clk         (clk),
      .rst         (rst),
      .start       (mul_start),
      .multiplicand(mul_a),
      .multiplier  (mul_b),
      .done        (mul_done),
      .product     (mul_product)
  );

  // ===========================================================================
  // Step
  // ===========================================================================
  reg [35:0] step_ns_reg;
  reg [33:0] step_sec_reg;
  reg [1:0] step_iter_reg;
  reg step_valid_reg;
  reg [31:0] step_sec_out_reg;
  reg [31:0] step_ns_out_reg;

  wire step_ns_low = step_ns_reg[35];
  wire [35:0] step_ns_less = step_ns_reg - STEP_SECOND_NS;
  wire step_ns_high = !step_ns_less[35];
  wire step_ns_done = (!step_ns_low && !step_ns_high) || (step_iter_reg == 2'd3);

  // ===========================================================================
  // Integral and addend
  // ===========================================================================
  reg [39:0] integral_reg;
  reg [39:0] integral_base_reg;
  reg [39:0] integral_report_reg;
  reg [39:0] integral_new_reg;
  reg [39:0] addend_reg;
  reg [PROD_W-1:0] shifted_reg;
  reg [TERM_W-1:0] term_reg;
  wire [SUM_W-1:0] integral_diff;
  wire [SUM_W-1:0] base_sum;
  wire [SUM_W-1:0] addend_sum;

  wire [5:0] ki_shift = cfg_ki[21:16];
  wire [5:0] kp_shift = cfg_kp[21:16];
  wire [PROD_W-1:0] shifted = $signed(
      mul_product
  ) >>> ((state_reg == ST_SHIFT_I) ? ki_shift : kp_shift);
  wire [TERM_W-1:0] term_high = {1'b0, {(TERM_W - 1) {1'b1}}};
  wire [TERM_W-1:0] term_low = {1'b1, {(TERM_W - 1) {1'b0}}};
  wire        shifted_fits = (shifted_reg[PROD_W-1:TERM_W-1] == {(PROD_W - TERM_W + 1) {1'b0}}) ||
                             (shifted_reg[PROD_W-1:TERM_W-1] == {(PROD_W - TERM_W + 1) {1'b1}});
  wire [TERM_W-1:0] term_clamped = shifted_fits ? shifted_reg[TERM_W-1:0] :
                                   (shifted_reg[PROD_W-1] ? term_low : term_high);

  // a step keeps I and takes the addend N + I; an offset takes N + I_new - term
  wire        stepping = (state_reg == ST_STEP_START) || (state_reg == ST_STEP_NORM) ||
                         (state_reg == ST_STEP_OUT);
  wire [39:0] base_integral = stepping ? integral_base_reg : integral_new_reg;

  tm_servo_add #(
      .WIDTH(SUM_W)
  ) u_integral (
      .clk     (clk),
      .a       ({{(SUM_W - 40) {integral_base_reg[39]}}, integral_base_reg}),
      .b       ({{(SUM_W - TERM_W) {term_reg[TERM_W-1]}}, term_reg}),
      .invert  (1'b1),
      .carry_in(1'b1),
      .sum     (integral_diff)
  );

  tm_servo_add #(
      .WIDTH(SUM_W)
  ) u_base (
      .clk     (clk),
      .a       ({{(SUM_W - 40) {1'b0}}, cfg_nominal}),
      .b       ({{(SUM_W - 40) {base_integral[39]}}, base_integral}),
      .invert  (1'b0),
      .carry_in(1'b0),
      .sum     (base_sum)
  );

  tm_servo_add #(
      .WIDTH(SUM_W)
  ) u_addend (
      .clk     (clk),
      .a       (base_sum),
      .b       ({{(SUM_W - TERM_W) {term_reg[TERM_W-1]}}, term_reg}),
      .invert  (1'b1),
      .carry_in(1'b1),
      .sum     (addend_sum)
  );

  function [39:0] sat40;
    input [SUM_W-1:0] value;
    begin
      if (!value[SUM_W-1] && (value[SUM_W-2:39] != {(SUM_W - 40) {1'b0}})) sat40 = INTEGRAL_HIGH;
      else if (value[SUM_W-1] && (value[SUM_W-2:39] != {(SUM_W - 40) {1'b1}})) sat40 = INTEGRAL_LOW;
      else sat40 = value[39:0];
    end
  endfunction

  function [39:0] clamp40;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1]) clamp40 = 40'd0;
      else if (value[SUM_W-2:40] != {(SUM_W - 41) {1'b0}}) clamp40 = ADDEND_HIGH;
      else clamp40 = value[39:0];
    end
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================
  reg  [       1:0] show_reg;
  reg  [       1:0] show_next;
  reg  [      32:0] show_whole;
  reg  [      49:0] show_fine;
  reg  [      49:0] show_fine_reg;
  reg               show_far_reg;
  reg               show_far_low_reg;
  reg  [      63:0] offset_a_reg;
  reg  [      63:0] offset_b_reg;
  reg  [      63:0] offset_used_reg;
  wire [PROD_W-1:0] show_total;

  always @(*) begin
    case (show_reg)
      SHOW_A: begin
        show_whole = whole_a_reg;
        show_fine  = phase_a_reg;
      end
      SHOW_B: begin
        show_whole = whole_b_reg;
        show_fine  = phase_b_reg;
      end
      default: begin
        show_whole = whole_ref_reg;
        show_fine  = relative_reg;
      end
    endcase
  end

  // The phase is registered before the adder, because the slot select fans
  // out to every bit of it. It settles during the product's multiply.
  always @(posedge clk) show_fine_reg <= show_fine;

  tm_servo_add #(
      .WIDTH(PROD_W)
  ) u_show (
      .clk     (clk),
      .a       (mul_product),
      .b       ({{(PROD_W - 50) {show_fine_reg[49]}}, show_fine_reg}),
      .invert  (1'b0),
      .carry_in(1'b0),
      .sum     (show_total)
  );

  // first slot at or after the given one that this round reports
  function [1:0] next_show;
    input [1:0] from;
    input [1:0] part;
    input used;
    begin
      if (from == SHOW_A && part[0]) next_show = SHOW_A;
      else if (from <= SHOW_B && part[1]) next_show = SHOW_B;
      else if (from <= SHOW_USED && used) next_show = SHOW_USED;
      else next_show = SHOW_DONE;
    end
  endfunction

  wire        show_above = $signed(show_whole) > WHOLE_FAR;
  wire        show_below = $signed(show_whole) < -WHOLE_FAR;
  reg  [63:0] show_value;

  always @(*) begin
    if (show_far_reg) show_value = show_far_low_reg ? SAT_LOW : SAT_HIGH;
    else if (!show_total[PROD_W-1] && (show_total[PROD_W-2:63] != {(PROD_W - 64) {1'b0}}))
      show_value = SAT_HIGH;
    else if (show_total[PROD_W-1] && (show_total[PROD_W-2:63] != {(PROD_W - 64) {1'b1}}))
      show_value = SAT_LOW;
    else show_value = show_total[63:0];
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  reg offset_event_reg;
  reg step_event_reg;
  reg flush_reg;
  reg publish_reg;

  always @(*) begin
    mul_start = 1'b0;
    mul_a     = {MUL_A_W{1'b0}};
    mul_b     = {MUL_B_W{1'b0}};
    show_next = next_show(show_reg, part_reg[1:0], has_offset_reg);
    case (state_reg)
      ST_MUL_I: begin
        mul_start = !mul_wait_reg;
        mul_a     = {{(MUL_A_W - 16) {cfg_ki[15]}}, cfg_ki[15:0]};
        mul_b     = offset_reg[MUL_B_W-1:0];
      end
      ST_MUL_P: begin
        mul_start = !mul_wait_reg;
        mul_a     = {{(MUL_A_W - 16) {cfg_kp[15]}}, cfg_kp[15:0]};
        mul_b     = offset_reg[MUL_B_W-1:0];
      end
      ST_SHOW_MUL: begin
        mul_start = !mul_wait_reg;
        mul_a     = show_whole[MUL_A_W-1:0];
        mul_b     = SECOND;
      end
      default: ;
    endcase
  end  // A round that closed is always reported. If the servo is disabled while
  // the round is worked on, its step, integral and addend are dropped.
  reg dropped_reg;
  wire live = cfg_enable && !dropped_reg;

  // states that wait two cycles for a split adder
  wire two_cycle = (state_reg == ST_NEGATE) || (state_reg == ST_STEP_START) ||
                   (state_reg == ST_SUB_I) || (state_reg == ST_SUB_P) || (state_reg == ST_SHOW_ADD);
  wire advance = !two_cycle || settle_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      settle_reg       <= 1'b0;
      mul_wait_reg     <= 1'b0;
      step_valid_reg   <= 1'b0;
      offset_event_reg <= 1'b0;
      step_event_reg   <= 1'b0;
      flush_reg        <= 1'b0;
      publish_reg      <= 1'b0;
      integral_reg     <= 40'd0;
      addend_reg       <= 40'd0;
      stepped_reg      <= 1'b0;
      dropped_reg      <= 1'b0;
      show_reg         <= SHOW_A;
    end else begin
      step_valid_reg   <= 1'b0;
      offset_event_reg <= 1'b0;
      step_event_reg   <= 1'b0;
      flush_reg        <= 1'b0;
      publish_reg      <= 1'b0;
      settle_reg       <= two_cycle && !settle_reg;
      if (mul_start) mul_wait_reg <= 1'b1;
      if (mul_done) mul_wait_reg <= 1'b0;

      if (integral_clear) integral_reg <= 40'd0;
      if (!cfg_enable && (state_reg != ST_IDLE)) dropped_reg <= 1'b1;

      if (advance) begin
        case (state_reg)
          ST_IDLE:
          if (take) begin
            stepped_reg <= 1'b0;
            dropped_reg <= s_stale || !cfg_enable;
            show_reg    <= SHOW_A;
            state_reg   <= s_has_offset ? ST_NEAR : ST_SHOW;
          end
          ST_NEAR:       state_reg <= ST_NEGATE;
          ST_NEGATE:     state_reg <= ST_ABS;
          ST_ABS:        state_reg <= ST_LIMITS;
          ST_LIMITS:     state_reg <= ST_DECIDE;
          ST_DECIDE:     state_reg <= step_due ? ST_STEP_START : ST_MUL_I;
          ST_STEP_START: state_reg <= ST_STEP_NORM;
          ST_STEP_NORM:  if (step_ns_done) state_reg <= ST_STEP_OUT;
          ST_STEP_OUT: begin
            step_valid_reg   <= live;
            step_sec_out_reg <= step_sec_reg[31:0];
            step_ns_out_reg  <= step_ns_reg[31:0];
            step_event_reg   <= live;
            flush_reg        <= live;
            stepped_reg      <= 1'b1;
            if (live) addend_reg <= clamp40(base_sum);
            state_reg <= ST_SHOW;
          end
          ST_MUL_I:      if (mul_done) state_reg <= ST_SHIFT_I;
          ST_SHIFT_I:    state_reg <= ST_CLAMP_I;
          ST_CLAMP_I:    state_reg <= ST_SUB_I;
          ST_SUB_I:      state_reg <= ST_SAT_I;
          ST_SAT_I:      state_reg <= ST_MUL_P;
          ST_MUL_P:      if (mul_done) state_reg <= ST_SHIFT_P;
          ST_SHIFT_P:    state_reg <= ST_CLAMP_P;
          ST_CLAMP_P:    state_reg <= ST_SUB_P;
          ST_SUB_P:      state_reg <= ST_COMMIT;
          ST_COMMIT: begin
            if (live) begin
              integral_reg <= integral_new_reg;
              addend_reg   <= clamp40(addend_sum);
            end
            offset_event_reg <= live;
            state_reg        <= ST_SHOW;
          end
          ST_SHOW: begin
            show_reg  <= show_next;
            state_reg <= (show_next == SHOW_DONE) ? ST_PUBLISH : ST_SHOW_MUL;
          end
          ST_SHOW_MUL:   if (mul_done) state_reg <= ST_SHOW_ADD;
          ST_SHOW_ADD:   state_reg <= ST_SHOW_SAT;
          ST_SHOW_SAT: begin
            show_reg  <= show_reg + 2'd1;
            state_reg <= ST_SHOW;
          end
          ST_PUBLISH: begin
            publish_reg <= 1'b1;
            state_reg   <= ST_IDLE;
          end
          default:       state_reg <= ST_IDLE;
        endcase
      end
    end
  end  // datapath registers
  always @(posedge clk) begin
    if (take) begin
      integral_base_reg   <= integral_reg;
      integral_report_reg <= integral_reg;
    end
    if (state_reg == ST_COMMIT) integral_report_reg <= integral_new_reg;
    case (state_reg)
      ST_STEP_START: begin
        step_ns_reg   <= 36'd0 - {{2{relative_reg[49]}}, relative_reg[49:16]};
        step_sec_reg  <= 34'd0 - {whole_ref_reg[32], whole_ref_reg};
        step_iter_reg <= 2'd0;
      end
      ST_STEP_NORM:
      if (!step_ns_done) begin
        step_iter_reg <= step_iter_reg + 2'd1;
        if (step_ns_low) begin
          step_ns_reg  <= step_ns_reg + STEP_SECOND_NS;
          step_sec_reg <= step_sec_reg - 34'd1;
        end else begin
          step_ns_reg  <= step_ns_less;
          step_sec_reg <= step_sec_reg + 34'd1;
        end
      end
      ST_SHIFT_I, ST_SHIFT_P: shifted_reg <= shifted;
      ST_CLAMP_I, ST_CLAMP_P: term_reg <= term_clamped;
      ST_SAT_I: integral_new_reg <= sat40(integral_diff);
      ST_SHOW: begin
        show_far_reg     <= 1'b0;
        show_far_low_reg <= 1'b0;
      end
      ST_SHOW_MUL: begin
        show_far_reg     <= show_above || show_below;
        show_far_low_reg <= show_below;
      end
      ST_SHOW_SAT:
      case (show_reg)
        SHOW_A:  offset_a_reg <= show_value;
        SHOW_B:  offset_b_reg <= show_value;
        default: offset_used_reg <= show_value;
      endcase
      default: ;
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  wire [10:0] status_word = {
    stepped_reg, not_voted_reg, no_majority_reg, 1'b0, flagged_reg, 1'b0, part_reg
  };

  // A disable that takes effect in the cycle of the request drops the step,
  // so the request, its flush and its count are gated alike.
  assign step_valid         = step_valid_reg && cfg_enable;
  assign step_sec           = step_sec_out_reg;
  assign step_ns            = step_ns_out_reg;
  assign flush              = flush_reg && cfg_enable;
  assign ev_offset          = offset_event_reg;
  assign offset_lock        = lock_reg;
  assign offset_unlock      = unlock_reg;
  assign ev_step            = step_event_reg && cfg_enable;
  assign pi_addend          = addend_reg;
  assign integral           = integral_reg;
  assign report_integral    = integral_report_reg;
  assign publish            = publish_reg;
  assign report_status      = status_word;
  assign report_offset_a    = offset_a_reg;
  assign report_offset_b    = offset_b_reg;
  assign report_offset_pps  = {{14{phase_pps_reg[49]}}, phase_pps_reg};
  assign report_offset_used = offset_used_reg;

endmodule
