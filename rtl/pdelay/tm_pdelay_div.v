// =============================================================================
// tm_pdelay_div.v : non-restoring divider, 33-bit quotient
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_div (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire        cancel,
    input  wire [63:0] numerator,
    input  wire [63:0] denominator,
    output wire        done,
    output wire [32:0] quotient,
    output wire        overflow
);

  // Operands must lie in 1 to 2^63 - 1. Step 0 only tests numerator >= 2 x
  // denominator, because that quotient would need a 34th bit.

  // The division is non-restoring, so the sum always becomes the new
  // remainder and its sign only chooses the next add or subtract. This keeps
  // the high-word carry off a select across all 64 remainder bits.

  reg        busy_reg;
  reg        done_reg;
  reg        half_reg;
  reg        carry_reg;
  reg [31:0] low_reg;
  reg [ 5:0] step_reg;
  reg [63:0] remainder_reg;
  reg [63:0] divisor_reg;
  reg [32:0] quotient_reg;
  reg        overflow_reg;
  reg        negative_reg;

  // step 0 and steps up to 1, registered beside the step count so that no
  // compare lies in front of the operand selects
  reg        step0_reg;
  reg        step01_reg;

  // Each operand word is picked by its own registered flag, one for each
  // half and step case, so no single select fans out to the whole adder.
  localparam P_LO_FIRST = 0;
  localparam P_LO_LATER = 1;
  localparam P_HI_FIRST = 2;
  localparam P_HI_LATER = 3;

  reg [3:0] pick_reg;
  wire [31:0] a_word = ({32{pick_reg[P_LO_FIRST]}} & remainder_reg[31:0]) |
                       ({32{pick_reg[P_LO_LATER]}} & {remainder_reg[30:0], 1'b0}) |
                       ({32{pick_reg[P_HI_FIRST]}} & remainder_reg[63:32]) |
                       ({32{pick_reg[P_HI_LATER]}} & remainder_reg[62:31]);
  wire [31:0] d_word = ({32{pick_reg[P_LO_FIRST] && step0_reg}} & {divisor_reg[30:0], 1'b0}) |
                       ({32{pick_reg[P_LO_FIRST] && !step0_reg}} & divisor_reg[31:0]) |
                       ({32{pick_reg[P_LO_LATER]}} & divisor_reg[31:0]) |
                       ({32{pick_reg[P_HI_FIRST] && step0_reg}} & divisor_reg[62:31]) |
                       ({32{pick_reg[P_HI_FIRST] && !step0_reg}} & divisor_reg[63:32]) |
                       ({32{pick_reg[P_HI_LATER]}} & divisor_reg[63:32]);

  // add the divisor back after a negative remainder, else subtract it
  wire [31:0] b_word = negative_reg ? d_word : ~d_word;
  wire carry_in = half_reg ? carry_reg : !negative_reg;

  // half and step case of the next cycle, as the sequence below moves
  wire load = !cancel && start && !busy_reg;
  wire step = !cancel && !load && busy_reg && half_reg;
  wire half_next = load ? 1'b0 : (!cancel && busy_reg) ? !half_reg : half_reg;
  wire step01_next = load ? 1'b1 : step ? (step_reg == 6'd0) : step01_reg;
  wire [3:0] pick_next = {
    half_next && !step01_next,
    half_next && step01_next,
    !half_next && !step01_next,
    !half_next && step01_next
  };
  wire [32:0] word_sum = {1'b0, a_word} + {1'b0, b_word} + {32'd0, carry_in};

  // Step 0 compares unsigned against twice the divisor, so it needs the
  // carry. Later remainders lie in -divisor to divisor - 1 and fit signed.
  wire too_large = word_sum[32];
  wire sum_negative = word_sum[31];

  always @(posedge clk) begin
    if (rst) begin
      busy_reg     <= 1'b0;
      done_reg     <= 1'b0;
      half_reg     <= 1'b0;
      carry_reg    <= 1'b0;
      step_reg     <= 6'd0;
      step0_reg    <= 1'b1;
      step01_reg   <= 1'b1;
      pick_reg     <= 4'b0001;
      overflow_reg <= 1'b0;
      negative_reg <= 1'b0;
    end else begin
      done_reg  <= 1'b0;
      carry_reg <= word_sum[32];
      pick_reg  <= pick_next;
      if (cancel) begin
        busy_reg <= 1'b0;
      end else if (start && !busy_reg) begin
        busy_reg     <= 1'b1;
        half_reg     <= 1'b0;
        step_reg     <= 6'd0;
        step0_reg    <= 1'b1;
        step01_reg   <= 1'b1;
        overflow_reg <= 1'b0;
        negative_reg <= 1'b0;
      end else if (busy_reg) begin
        half_reg <= !half_reg;
        if (half_reg) begin
          step_reg   <= step_reg + 6'd1;
          step0_reg  <= 1'b0;
          step01_reg <= (step_reg == 6'd0);
          if (step_reg != 6'd0) negative_reg <= sum_negative;
          if (step_reg == 6'd0 && too_large) begin
            overflow_reg <= 1'b1;
            busy_reg     <= 1'b0;
            done_reg     <= 1'b1;
          end
          if (step_reg == 6'd33) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!half_reg) low_reg <= word_sum[31:0];
    if (start && !busy_reg) begin
      remainder_reg <= numerator;
      divisor_reg   <= denominator;
      quotient_reg  <= 33'd0;
    end else if (busy_reg && half_reg && step_reg != 6'd0) begin
      quotient_reg  <= {quotient_reg[31:0], !sum_negative};
      remainder_reg <= {word_sum[31:0], low_reg};
    end
  end

  assign done     = done_reg;
  assign quotient = quotient_reg;
  assign overflow = overflow_reg;

endmodule
