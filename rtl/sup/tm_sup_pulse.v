// =============================================================================
// tm_sup_pulse.v : several events a cycle to one pulse a cycle
// =============================================================================

module tm_sup_pulse #(
    parameter ADD_W     = 2,
    parameter PENDING_W = 3
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [ADD_W-1:0] add,
    output wire             pulse
);

  reg  [PENDING_W-1:0] pending_reg;
  reg                  pulse_reg;

  wire [PENDING_W-1:0] total = pending_reg + {{(PENDING_W - ADD_W) {1'b0}}, add};
  wire                 any = (total != {PENDING_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {PENDING_W{1'b0}};
      pulse_reg   <= 1'b0;
    end else begin
      pending_reg <= total - {{(PENDING_W - 1) {1'b0}}, any};
      pulse_reg   <= any;
    end
  end

  assign pulse = pulse_reg;

endmodule
