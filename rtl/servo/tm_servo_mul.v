// =============================================================================
// tm_servo_mul.v : serial signed shift-add multiplier
// =============================================================================
`include "tm_defs.vh"

module tm_servo_mul #(
    parameter A_W    = 20,
    parameter B_W    = 47,
    parameter STEP_W = 6
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               start,
    input  wire [    A_W-1:0] multiplicand,
    input  wire [    B_W-1:0] multiplier,
    output wire               done,
    output wire [A_W+B_W-1:0] product
);

  // One multiplier bit a cycle, lowest first. The partial sum keeps A_W + 1
  // bits and shifts its low bit into the multiplier register as that drains.
  // The top multiplier bit has negative weight and is subtracted.
  localparam [STEP_W-1:0] LAST_STEP = B_W - 1;

  reg               busy_reg;
  reg               done_reg;
  reg  [STEP_W-1:0] step_reg;
  reg  [     A_W:0] high_reg;
  reg  [   B_W-1:0] bits_reg;
  reg  [   A_W-1:0] operand_reg;

  wire              use_bit = bits_reg[0];
  wire              negate = use_bit && (step_reg == LAST_STEP);
  wire [     A_W:0] addend = use_bit ? {operand_reg[A_W-1], operand_reg} : {(A_W + 1) {1'b0}};
  wire [     A_W:0] sum = negate ? high_reg - addend : high_reg + addend;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start && !busy_reg) begin
        busy_reg <= 1'b1;
        step_reg <= {STEP_W{1'b0}};
      end else if (busy_reg) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start && !busy_reg) begin
      high_reg    <= {(A_W + 1) {1'b0}};
      bits_reg    <= multiplier;
      operand_reg <= multiplicand;
    end else if (busy_reg) begin
      high_reg <= {sum[A_W], sum[A_W:1]};
      bits_reg <= {sum[0], bits_reg[B_W-1:1]};
    end
  end

  assign done    = done_reg;
  assign product = {high_reg[A_W-1:0], bits_reg};

endmodule
