// =============================================================================
// tm_pdelay_math.v : serial peer-delay arithmetic and filters
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_math (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 3:0] cfg_avg_depth,
    input  wire [31:0] cfg_max_delay,
    input  wire [31:0] cfg_min_delay,
    input  wire        start,
    input  wire        enter,
    input  wire        discard,
    input  wire        restart,
    input  wire        in_two_step,
    input  wire [63:0] in_t1,
    input  wire [63:0] in_t4,
    input  wire [63:0] in_resp_corr,
    input  wire [63:0] in_follow_corr,
    input  wire [47:0] in_t2_sec,
    input  wire [31:0] in_t2_ns,
    input  wire [47:0] in_t3_sec,
    input  wire [31:0] in_t3_ns,
    output wire        busy,
    output wire [31:0] link_delay,
    output wire [31:0] nrr,
    output wire        delay_valid,
    output wire        nrr_valid,
    output wire        ev_bound
);

  localparam [63:0] NS_PER_SEC = 64'd1_000_000_000;
  localparam [31:0] RATIO_LIMIT = 32'd858_993;

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_TSEC = 5'd1;  // turnaround: seconds difference
  localparam [4:0] S_TMUL = 5'd2;  // times 10^9
  localparam [4:0] S_TNSA = 5'd3;  // plus t3 nanoseconds
  localparam [4:0] S_TNSB = 5'd4;  // minus t2 nanoseconds
  localparam [4:0] S_TCA = 5'd5;  // plus response correction
  localparam [4:0] S_TCB = 5'd6;  // plus follow-up correction
  localparam [4:0] S_RSEC = 5'd7;  // t3 - t3prev: seconds difference
  localparam [4:0] S_RMUL = 5'd8;
  localparam [4:0] S_RNSA = 5'd9;
  localparam [4:0] S_RNSB = 5'd10;
  localparam [4:0] S_RCA = 5'd11;
  localparam [4:0] S_RCB = 5'd12;
  localparam [4:0] S_RDEN = 5'd13;  // t4 - t4prev
  localparam [4:0] S_RDIV = 5'd14;
  localparam [4:0] S_DX = 5'd15;  // t4 - t1
  localparam [4:0] S_DMUL = 5'd16;
  localparam [4:0] S_DM = 5'd17;  // plus rate correction
  localparam [4:0] S_DT = 5'd18;  // minus turnaround
  localparam [4:0] S_DCHK = 5'd19;  // delay bounds
  localparam [4:0] S_DONE = 5'd20;
  localparam [4:0] S_RGO = 5'd21;  // ratio judged, divider started
  localparam [4:0] S_DGO = 5'd22;  // round trip judged, multiplier started
  localparam [4:0] S_RFA = 5'd23;  // ratio filter difference
  localparam [4:0] S_RFS = 5'd24;  // ratio filter shift by k
  localparam [4:0] S_RFB = 5'd25;  // ratio filter step
  localparam [4:0] S_DFA = 5'd26;  // delay filter difference
  localparam [4:0] S_DFS = 5'd27;  // delay filter shift by k
  localparam [4:0] S_DFB = 5'd28;  // delay filter step
  localparam STATES = 29;

  reg  [       4:0] state_reg;
  reg               half_reg;
  reg               carry_reg;
  reg  [      31:0] low_reg;
  reg  [       2:0] digit_reg;
  reg  [       7:0] seconds_reg;
  reg               turn_ok_reg;
  reg               ratio_ok_reg;
  reg               overflow_reg;
  reg               bound_reg;

  reg  [      63:0] t1_reg;
  reg  [      63:0] t4_reg;
  reg  [      63:0] resp_corr_reg;
  reg  [      63:0] follow_corr_reg;
  reg  [      47:0] t2_sec_reg;
  reg  [      31:0] t2_ns_reg;
  reg  [      47:0] t3_sec_reg;
  reg  [      31:0] t3_ns_reg;

  reg  [      63:0] acc_reg;
  reg  [      63:0] turn_reg;
  reg  [      63:0] num_reg;
  reg  [      63:0] den_reg;
  reg  [      63:0] x_reg;
  reg  [      31:0] ratio_sample_reg;
  reg  [      39:0] delay_sample_reg;
  reg               ratio_pending_reg;
  reg               delay_pending_reg;
  reg               delay_next_reg;

  reg               prev_valid_reg;
  reg  [      47:0] prev_sec_reg;
  reg  [      31:0] prev_ns_reg;
  reg  [      63:0] prev_corr_reg;
  reg  [      63:0] prev_t4_reg;

  reg  [      47:0] ratio_state_reg;
  reg  [      55:0] delay_state_reg;
  reg               nrr_valid_reg;
  reg               delay_valid_reg;

  // ---------------------------------------------------------------------------
  // Serial units
  // ---------------------------------------------------------------------------
  wire              op_last = half_reg;
  wire [      32:0] quotient;
  wire              quotient_over;
  wire [      63:0] rate_product;
  wire              div_start;
  wire              div_done;
  wire              mul_start;
  wire              mul_done;


  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  wire [      63:0] acc_shift16 = {acc_reg[47:0], 16'd0};
  wire [      63:0] ratio_state_wide = {{16{ratio_state_reg[47]}}, ratio_state_reg};
  wire [      63:0] delay_state_wide = {{8{delay_state_reg[55]}}, delay_state_reg};
  wire [      63:0] ratio_sample_wide = {{16{ratio_sample_reg[31]}}, ratio_sample_reg, 16'd0};
  wire [      63:0] delay_sample_wide = {{8{delay_sample_reg[39]}}, delay_sample_reg, 16'd0};

  wire              digit = seconds_reg[digit_reg];

  // The operands are selected by one-hot copies of the state, registered from
  // the next state, so that no state decode lies in front of the adder. Row
  // 0 is set in the low half of an operation and row 1 in the high half, so
  // each flag selects one word of one source and no select fans out to the
  // whole adder.
  reg  [STATES-1:0] in_reg;
  reg  [STATES-1:0] word_reg                                                                  [0:1];
  wire [      63:0] op_a_row                                                                  [0:1];
  wire [      63:0] op_b_row                                                                  [0:1];

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_row
      wire [STATES-1:0] w = word_reg[h];
      wire a_tsec = w[S_TSEC] || w[S_RSEC];
      wire a_mul = w[S_TMUL] || w[S_RMUL];
      wire a_shift16 = w[S_TCA] || w[S_RCA];
      wire a_t4 = w[S_RDEN] || w[S_DX];
      wire a_acc = (w != {STATES{1'b0}}) &&
                   !(a_tsec || a_mul || a_shift16 || a_t4 || w[S_RFA] || w[S_DFA] || w[S_RFB] ||
                     w[S_DM] || w[S_DFB]);

      assign op_a_row[h] = ({64{a_tsec}} & {16'd0, t3_sec_reg}) |
                           ({64{a_mul && digit_reg != 3'd7}} & {acc_reg[62:0], 1'b0}) |
                           ({64{a_shift16}} & acc_shift16) |
                           ({64{a_t4}} & t4_reg) |
                           ({64{w[S_RFA]}} & ratio_sample_wide) |
                           ({64{w[S_DFA]}} & delay_sample_wide) |
                           ({64{w[S_RFB]}} & ratio_state_wide) |
                           ({64{w[S_DM]}} & x_reg) |
                           ({64{w[S_DFB]}} & delay_state_wide) |
                           ({64{a_acc}} & acc_reg);

      // Horner over the signed seconds difference, sign bit first
      assign op_b_row[h] = ({64{w[S_TSEC]}} & {16'd0, t2_sec_reg}) |
                           ({64{w[S_RSEC]}} & {16'd0, prev_sec_reg}) |
                           ({64{a_mul && digit}} & NS_PER_SEC) |
                           ({64{w[S_TNSA] || w[S_RNSA]}} & {32'd0, t3_ns_reg}) |
                           ({64{w[S_TNSB]}} & {32'd0, t2_ns_reg}) |
                           ({64{w[S_RNSB]}} & {32'd0, prev_ns_reg}) |
                           ({64{w[S_TCA]}} & resp_corr_reg) |
                           ({64{w[S_TCB] || w[S_RCA]}} & follow_corr_reg) |
                           ({64{w[S_RCB]}} & prev_corr_reg) |
                           ({64{w[S_RDEN]}} & prev_t4_reg) |
                           ({64{w[S_RFA]}} & ratio_state_wide) |
                           ({64{w[S_RFB] || w[S_DFB]}} & acc_reg) |
                           ({64{w[S_DX]}} & t1_reg) |
                           ({64{w[S_DM]}} & rate_product) |
                           ({64{w[S_DT]}} & turn_reg) |
                           ({64{w[S_DFA]}} & delay_state_wide);
    end
  endgenerate

  wire a_mul = in_reg[S_TMUL] || in_reg[S_RMUL];
  wire op_sub = in_reg[S_TSEC] || in_reg[S_RSEC] || (a_mul && digit && digit_reg == 3'd7) ||
                in_reg[S_TNSB] || in_reg[S_RNSB] || in_reg[S_RCB] || in_reg[S_RDEN] ||
                in_reg[S_RFA] || in_reg[S_DX] || in_reg[S_DT] || in_reg[S_DFA];

  // ---------------------------------------------------------------------------
  // Split 64-bit adder
  // ---------------------------------------------------------------------------
  wire [31:0] a_word = op_a_row[0][31:0] | op_a_row[1][63:32];
  wire [31:0] b_word = op_b_row[0][31:0] | op_b_row[1][63:32];
  wire [31:0] b_eff = op_sub ? ~b_word : b_word;
  wire carry_in = half_reg ? carry_reg : op_sub;

  // The word adder is written as carry select, because synthesis builds a
  // plain 32-bit sum as one ripple chain that misses the clock in the top.
  // The upper half is summed for both carries. The carry of one enters
  // through an extra low bit of each operand, so the two sums are not shared.
  wire [16:0] sum_low = {1'b0, a_word[15:0]} + {1'b0, b_eff[15:0]} + {16'd0, carry_in};
  wire [17:0] sum_high0 = {1'b0, a_word[31:16], 1'b0} + {1'b0, b_eff[31:16], 1'b0};
  wire [17:0] sum_high1 = {1'b0, a_word[31:16], 1'b1} + {1'b0, b_eff[31:16], 1'b1};
  wire [16:0] sum_high = sum_low[16] ? sum_high1[17:1] : sum_high0[17:1];
  wire [32:0] word_sum = {sum_high, sum_low[15:0]};
  wire [63:0] result = {word_sum[31:0], low_reg};
  wire result_over = (a_word[31] == b_eff[31]) && (word_sum[31] != a_word[31]);


  // a seconds difference of -127 to 127, judged from acc_reg in the cycle
  // after its sum
  wire        seconds_in_range = (acc_reg[63:7] == 57'd0) ||
                                 ((acc_reg[63:7] == {57{1'b1}}) && (acc_reg[6:0] != 7'd0));

  // The serial units start from registered operands one cycle after the last
  // sum, so that no adder output reaches their control in the same cycle.
  wire        ratio_try = prev_valid_reg && ratio_ok_reg && !overflow_reg && !num_reg[63] &&
                          (num_reg != 64'd0) && !den_reg[63] && (den_reg != 64'd0);
  wire x_limit = (x_reg == 64'h4000_0000_0000_0000);
  wire delay_try = turn_ok_reg && ((x_reg[63] == x_reg[62]) || x_limit);

  assign div_start = (state_reg == S_RGO) && ratio_try;
  assign mul_start = (state_reg == S_DGO) && delay_try;

  // The filter difference is divided by 2^k in a cycle of its own, from
  // acc_reg, because the shift behind the 32-bit sum does not fit the clock.
  wire [63:0] filter_step = $signed(acc_reg) >>> cfg_avg_depth;

  // ---------------------------------------------------------------------------
  // Judgements on registered results
  // ---------------------------------------------------------------------------
  wire        ratio_in_range = quotient[32] ? (quotient[31:0] <= RATIO_LIMIT) :
                                              (quotient[31:0] >= (32'd0 - RATIO_LIMIT));
  // The bounds are in 2^-8 ns and d in 2^-16 ns. d is compared through
  // floor(d / 2^8), with its low byte deciding at the upper bound itself.
  wire delay_fits = (acc_reg[63:40] == 24'd0) || (acc_reg[63:40] == {24{1'b1}});
  wire [39:0] delay_sample = acc_reg[40:1];
  wire [31:0] delay_coarse = acc_reg[40:9];
  wire delay_fine = (acc_reg[8:1] != 8'd0);
  wire max_ok = ($signed(
      delay_coarse
  ) < $signed(
      cfg_max_delay
  )) || ((delay_coarse == cfg_max_delay) && !delay_fine);
  wire min_ok = ($signed(delay_coarse) >= $signed(cfg_min_delay));
  wire delay_in_range = delay_fits && max_ok && min_ok;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  wire idle = (state_reg == S_IDLE);
  wire filtering = (state_reg == S_RFA) || (state_reg == S_RFS) || (state_reg == S_RFB) ||
                   (state_reg == S_DFA) || (state_reg == S_DFS) || (state_reg == S_DFB);
  wire op_state = (state_reg != S_IDLE) && (state_reg != S_RDIV) && (state_reg != S_DMUL) &&
                  (state_reg != S_DCHK) && (state_reg != S_DONE) && (state_reg != S_RGO) &&
                  (state_reg != S_DGO) && (state_reg != S_RFS) && (state_reg != S_DFS);

  // Samples enter when the next request leaves. A first sample loads its
  // filter at once, a later one goes through the two filter sums.
  wire take = idle && enter && !restart && !discard;
  wire ratio_load = take && ratio_pending_reg && !nrr_valid_reg;
  wire delay_load = take && delay_pending_reg && !delay_valid_reg;
  wire ratio_step = take && ratio_pending_reg && nrr_valid_reg;
  wire delay_step = take && delay_pending_reg && delay_valid_reg;

  // A restart or disable stops the sums of an exchange, but a filter step
  // already begun finishes, because its sample has entered.
  wire abort = (restart || discard) && !idle && !filtering;

  reg [4:0] state_next;
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) state_next = in_two_step ? S_TSEC : S_DX;
        else if (take) state_next = ratio_step ? S_RFA : delay_step ? S_DFA : S_IDLE;
      end
      S_TSEC:  if (op_last) state_next = S_TMUL;
      S_TMUL:  if (op_last && digit_reg == 3'd0) state_next = S_TNSA;
      S_TNSA, S_TNSB, S_TCA, S_RSEC, S_RNSA, S_RNSB, S_RCA, S_RCB: begin
        if (op_last) state_next = state_reg + 5'd1;
      end
      S_TCB:   if (op_last) state_next = S_RSEC;
      S_RMUL:  if (op_last && digit_reg == 3'd0) state_next = S_RNSA;
      S_RDEN:  if (op_last) state_next = S_RGO;
      S_RGO:   state_next = ratio_try ? S_RDIV : S_DX;
      S_RDIV:  if (div_done) state_next = S_DX;
      S_DX:    if (op_last) state_next = S_DGO;
      S_DGO:   state_next = delay_try ? S_DMUL : S_DONE;
      S_DMUL:  if (mul_done) state_next = S_DM;
      S_DM:    if (op_last) state_next = S_DT;
      S_DT:    if (op_last) state_next = S_DCHK;
      S_DCHK:  state_next = S_DONE;
      S_RFA:   if (op_last) state_next = S_RFS;
      S_RFS:   state_next = S_RFB;
      S_RFB:   if (op_last) state_next = delay_next_reg ? S_DFA : S_DONE;
      S_DFA:   if (op_last) state_next = S_DFS;
      S_DFS:   state_next = S_DFB;
      S_DFB:   if (op_last) state_next = S_DONE;
      default: state_next = S_IDLE;
    endcase

    // restart and disable
    if (abort) state_next = S_IDLE;
  end

  wire half_next = op_state && !half_reg && !abort;
  wire [STATES-1:0] state_onehot = {{(STATES - 1) {1'b0}}, 1'b1} << state_next;

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= S_IDLE;
      in_reg            <= {{(STATES - 1) {1'b0}}, 1'b1} << S_IDLE;
      word_reg[0]       <= {{(STATES - 1) {1'b0}}, 1'b1} << S_IDLE;
      word_reg[1]       <= {STATES{1'b0}};
      half_reg          <= 1'b0;
      carry_reg         <= 1'b0;
      bound_reg         <= 1'b0;
      prev_valid_reg    <= 1'b0;
      nrr_valid_reg     <= 1'b0;
      delay_valid_reg   <= 1'b0;
      ratio_pending_reg <= 1'b0;
      delay_pending_reg <= 1'b0;
      delay_next_reg    <= 1'b0;
      ratio_state_reg   <= 48'd0;
      delay_state_reg   <= 56'd0;
    end else begin
      state_reg   <= state_next;
      in_reg      <= state_onehot;
      word_reg[0] <= half_next ? {STATES{1'b0}} : state_onehot;
      word_reg[1] <= half_next ? state_onehot : {STATES{1'b0}};
      carry_reg   <= word_sum[32];
      half_reg    <= half_next;
      bound_reg   <= 1'b0;

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            ratio_pending_reg <= 1'b0;
            delay_pending_reg <= 1'b0;
          end else if (take) begin
            delay_next_reg    <= delay_step;
            ratio_pending_reg <= 1'b0;
            delay_pending_reg <= 1'b0;
          end
        end
        S_RGO: begin
          prev_valid_reg <= 1'b1;
          if (!ratio_try) bound_reg <= prev_valid_reg;
        end
        S_RDIV: begin
          if (div_done) begin
            if (!quotient_over && ratio_in_range) ratio_pending_reg <= 1'b1;
            else bound_reg <= 1'b1;
          end
        end
        S_DGO:   if (!delay_try) bound_reg <= 1'b1;
        S_DCHK: begin
          if (!overflow_reg && delay_in_range) delay_pending_reg <= 1'b1;
          else bound_reg <= 1'b1;
        end
        S_RFB:   if (op_last) ratio_state_reg <= result[47:0];
        S_DFB:   if (op_last) delay_state_reg <= result[55:0];
        default: ;
      endcase

      // direct loads
      if (ratio_load) begin
        ratio_state_reg <= {ratio_sample_reg, 16'd0};
        nrr_valid_reg   <= 1'b1;
      end
      if (delay_load) begin
        delay_state_reg <= {delay_sample_reg, 16'd0};
        delay_valid_reg <= 1'b1;
      end

      // restart and disable
      if (restart || discard) begin
        ratio_pending_reg <= 1'b0;
        delay_pending_reg <= 1'b0;
      end
      if (restart) begin
        prev_valid_reg  <= 1'b0;
        nrr_valid_reg   <= 1'b0;
        delay_valid_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!half_reg) low_reg <= word_sum[31:0];

    if (idle && start) begin
      t1_reg          <= in_t1;
      t4_reg          <= in_t4;
      resp_corr_reg   <= in_resp_corr;
      follow_corr_reg <= in_follow_corr;
      t2_sec_reg      <= in_t2_sec;
      t2_ns_reg       <= in_t2_ns;
      t3_sec_reg      <= in_t3_sec;
      t3_ns_reg       <= in_t3_ns;
      turn_reg        <= in_resp_corr;
      turn_ok_reg     <= 1'b1;
      overflow_reg    <= 1'b0;
    end

    if (op_last) begin
      case (state_reg)
        S_TSEC, S_RSEC: begin
          acc_reg      <= result;
          seconds_reg  <= result[7:0];
          digit_reg    <= 3'd7;
          overflow_reg <= 1'b0;
        end
        S_TMUL, S_RMUL: begin
          acc_reg   <= result;
          digit_reg <= digit_reg - 3'd1;
        end
        S_TNSA, S_TNSB, S_RNSA, S_RNSB, S_DM: acc_reg <= result;
        S_RFA, S_DFA:                         acc_reg <= result;
        S_TCA, S_RCA: begin
          acc_reg      <= result;
          overflow_reg <= overflow_reg || result_over;
        end
        S_TCB: begin
          turn_reg    <= result;
          turn_ok_reg <= turn_ok_reg && !overflow_reg && !result_over;
        end
        S_RCB: begin
          num_reg      <= result;
          overflow_reg <= overflow_reg || result_over;
        end
        S_RDEN: begin
          prev_sec_reg  <= t3_sec_reg;
          prev_ns_reg   <= t3_ns_reg;
          prev_corr_reg <= follow_corr_reg;
          prev_t4_reg   <= t4_reg;
          den_reg       <= result;
        end
        S_DX: begin
          x_reg        <= result;
          overflow_reg <= 1'b0;
        end
        S_DT: begin
          acc_reg      <= result;
          overflow_reg <= result_over;
        end
        default:                              ;
      endcase
    end

    if (state_reg == S_RFS || state_reg == S_DFS) acc_reg <= filter_step;

    // The first multiply step adds nothing to acc_reg, which holds the
    // seconds difference until that step ends.
    if (state_reg == S_TMUL && digit_reg == 3'd7) turn_ok_reg <= seconds_in_range;
    if (state_reg == S_RMUL && digit_reg == 3'd7) ratio_ok_reg <= seconds_in_range;
    if (state_reg == S_RDIV && div_done) ratio_sample_reg <= quotient[31:0];
    if (state_reg == S_DCHK) delay_sample_reg <= delay_sample;
  end

  tm_pdelay_div u_div (
      .clk        (clk),
      .rst        (rst),
      .start      (div_start),
      .cancel     (abort),
      .numerator  (num_reg),
      .denominator(den_reg),
      .done       (div_done),
      .quotient   (quotient),
      .overflow   (quotient_over)
  );

  tm_pdelay_mul u_mul (
      .clk         (clk),
      .rst         (rst),
      .start       (mul_start),
      .cancel      (abort),
      .multiplicand(x_reg),
      .multiplier  (nrr_valid_reg ? ratio_state_reg[47:16] : 32'd0),
      .done        (mul_done),
      .product_high(rate_product)
  );

  assign busy        = !idle;
  assign link_delay  = delay_state_reg[55:24];
  assign nrr         = ratio_state_reg[47:16];
  assign delay_valid = delay_valid_reg;
  assign nrr_valid   = nrr_valid_reg;
  assign ev_bound    = bound_reg;

endmodule
