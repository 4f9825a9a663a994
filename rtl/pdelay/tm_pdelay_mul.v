// =============================================================================
// tm_pdelay_mul.v : serial signed multiplier, high product word
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_mul (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire        cancel,
    input  wire [63:0] multiplicand,
    input  wire [31:0] multiplier,
    output wire        done,
    output wire [63:0] product_high
);

  // The caller keeps abs(multiplicand) at or below 2^62, so the partial sum
  // never leaves 64 bits. The last multiplier bit has negative weight and is
  // subtracted.

  reg busy_reg;
  reg done_reg;
  reg half_reg;
  reg carry_reg;
  reg [31:0] low_reg;
  reg [4:0] step_reg;
  reg [63:0] high_reg;
  reg [31:0] bits_reg;
  reg [63:0] operand_reg;

  wire use_bit = bits_reg[0];
  wire negate = use_bit && (step_reg == 5'd31);
  wire [63:0] addend = use_bit ? operand_reg : 64'd0;

  wire [31:0] a_word = half_reg ? high_reg[63:32] : high_reg[31:0];
  wire [31:0] b_word = half_reg ? addend[63:32] : addend[31:0];
  wire [32:0] word_sum = {1'b0, a_word} + {1'b0, negate ? ~b_word : b_word} +
                         {32'd0, half_reg ? carry_reg : negate};
  wire [63:0] sum = {word_sum[31:0], low_reg};

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      half_reg  <= 1'b0;
      carry_reg <= 1'b0;
      step_reg  <= 5'd0;
    end else begin
      done_reg  <= 1'b0;
      carry_reg <= word_sum[32];
      if (cancel) begin
        busy_reg <= 1'b0;
      end else if (start && !busy_reg) begin
        busy_reg <= 1'b1;
        half_reg <= 1'b0;
        step_reg <= 5'd0;
      end else if (busy_reg) begin
        half_reg <= !half_reg;
        if (half_reg) begin
          step_reg <= step_reg + 5'd1;
          if (step_reg == 5'd31) begin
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
      high_reg    <= 64'd0;
      bits_reg    <= multiplier;
      operand_reg <= multiplicand;
    end else if (busy_reg && half_reg) begin
      high_reg <= {sum[63], sum[63:1]};
      bits_reg <= {sum[0], bits_reg[31:1]};
    end
  end

  assign done         = done_reg;
  assign product_high = high_reg;

endmodule
