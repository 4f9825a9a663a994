// =============================================================================
// tm_fwd_settle.v : settlement broadcast delayed behind decisions
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_settle (
    input wire clk,
    input wire rst,

    // a deferred decision is still to be issued
    input wire hold,

    // from the duplicate table
    input wire                  dt_settle_valid,
    input wire [`TM_PORT_W-1:0] dt_settle_port,
    input wire [ `TM_GEN_W-1:0] dt_settle_gen,
    input wire                  dt_settle_ok,

    // to the switch
    output reg                  settle_valid,
    output reg [`TM_PORT_W-1:0] settle_port,
    output reg [ `TM_GEN_W-1:0] settle_gen,
    output reg                  settle_ok
);

  localparam DEPTH = 8;
  localparam PTR_W = 4;
  localparam ENTRY_W = `TM_PORT_W + `TM_GEN_W + 1;

  reg  [ENTRY_W-1:0] queue_reg                             [0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] tail_reg;

  // Every settlement waits at least one cycle here and none passes a held
  // decision, so the switch sees a held copy's decision before its outcome.
  wire               pop = head_reg != tail_reg && !hold;
  wire [ENTRY_W-1:0] head = queue_reg[head_reg[PTR_W-2:0]];

  always @(posedge clk) begin
    if (rst) begin
      head_reg     <= {PTR_W{1'b0}};
      tail_reg     <= {PTR_W{1'b0}};
      settle_valid <= 1'b0;
    end else begin
      if (dt_settle_valid) tail_reg <= tail_reg + 4'd1;
      if (pop) head_reg <= head_reg + 4'd1;
      settle_valid <= pop;
    end
  end

  always @(posedge clk) begin
    if (dt_settle_valid)
      queue_reg[tail_reg[PTR_W-2:0]] <= {dt_settle_port, dt_settle_gen, dt_settle_ok};
    if (pop) {settle_port, settle_gen, settle_ok} <= head;
  end

endmodule
