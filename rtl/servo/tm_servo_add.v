// =============================================================================
// tm_servo_add.v : two-stage split adder for wide operands
// =============================================================================
`include "tm_defs.vh"

module tm_servo_add #(
    parameter WIDTH = 64,
    parameter LOW_W = WIDTH / 2
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             invert,
    input  wire             carry_in,
    output wire [WIDTH-1:0] sum
);

  // The low half is added in the first cycle and the high half with its carry
  // in the second, so the sum of operands presented in cycle t is valid in
  // cycle t + 2. No carry crosses more than half the width in one cycle.
  localparam HIGH_W = WIDTH - LOW_W;

  // a - b is a + ~b + 1, with invert and carry_in both set
  wire [WIDTH-1:0] b_in = invert ? ~b : b;
  wire [  LOW_W:0] low_sum = {1'b0, a[LOW_W-1:0]} + {1'b0, b_in[LOW_W-1:0]} + {{LOW_W{1'b0}}, carry_in};

  reg [LOW_W-1:0] low_reg;
  reg carry_reg;
  reg [HIGH_W-1:0] a_high_reg;
  reg [HIGH_W-1:0] b_high_reg;
  reg [WIDTH-1:0] sum_reg;

  always @(posedge clk) begin
    low_reg    <= low_sum[LOW_W-1:0];
    carry_reg  <= low_sum[LOW_W];
    a_high_reg <= a[WIDTH-1:LOW_W];
    b_high_reg <= b_in[WIDTH-1:LOW_W];
    sum_reg    <= {a_high_reg + b_high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg}, low_reg};
  end

  assign sum = sum_reg;

endmodule
