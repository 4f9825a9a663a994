// =============================================================================
// tm_egress_relq.v : release queue of an egress, four deep
// =============================================================================
`include "tm_defs.vh"

module tm_egress_relq (
    input wire clk,
    input wire rst,

    // buffer frame that ended at the egress
    input wire                   end_valid,
    input wire [ `TM_CELL_W-1:0] end_head,
    input wire [ `TM_CELL_W-1:0] end_tail,
    input wire [            6:0] end_ncells,
    input wire [`TM_CLASS_W-1:0] end_class,
    input wire [            6:0] end_charge,

    // frame discarded at its commit, queued behind an end of the same cycle
    input wire                   disc_valid,
    input wire [ `TM_CELL_W-1:0] disc_head,
    input wire [ `TM_CELL_W-1:0] disc_tail,
    input wire [            6:0] disc_ncells,
    input wire [`TM_CLASS_W-1:0] disc_class,
    input wire [            6:0] disc_charge,

    output wire [2:0] count,

    output wire                   rel_valid,
    output wire [ `TM_CELL_W-1:0] rel_head,
    output wire [ `TM_CELL_W-1:0] rel_tail,
    output wire [            6:0] rel_ncells,
    output wire [`TM_CLASS_W-1:0] rel_class,
    output wire [            6:0] rel_charge,
    input  wire                   rel_ready
);

  localparam CW = `TM_CELL_W;

  reg  [CW-1:0] rq_head  [0:3];
  reg  [CW-1:0] rq_tail  [0:3];
  reg  [   6:0] rq_ncells[0:3];
  reg  [   2:0] rq_class [0:3];
  reg  [   6:0] rq_charge[0:3];
  reg  [   2:0] wp_reg;
  reg  [   2:0] rp_reg;

  wire [   1:0] disc_slot = wp_reg[1:0] + (end_valid ? 2'd1 : 2'd0);

  assign count      = wp_reg - rp_reg;
  assign rel_valid  = (count != 0);
  assign rel_head   = rq_head[rp_reg[1:0]];
  assign rel_tail   = rq_tail[rp_reg[1:0]];
  assign rel_ncells = rq_ncells[rp_reg[1:0]];
  assign rel_class  = rq_class[rp_reg[1:0]];
  assign rel_charge = rq_charge[rp_reg[1:0]];

  always @(posedge clk) begin
    if (rst) begin
      wp_reg <= 3'd0;
      rp_reg <= 3'd0;
    end else begin
      if (end_valid) begin
        rq_head[wp_reg[1:0]]   <= end_head;
        rq_tail[wp_reg[1:0]]   <= end_tail;
        rq_ncells[wp_reg[1:0]] <= end_ncells;
        rq_class[wp_reg[1:0]]  <= end_class;
        rq_charge[wp_reg[1:0]] <= end_charge;
      end
      if (disc_valid) begin
        rq_head[disc_slot]   <= disc_head;
        rq_tail[disc_slot]   <= disc_tail;
        rq_ncells[disc_slot] <= disc_ncells;
        rq_class[disc_slot]  <= disc_class;
        rq_charge[disc_slot] <= disc_charge;
      end
      wp_reg <= wp_reg + (end_valid ? 3'd1 : 3'd0) + (disc_valid ? 3'd1 : 3'd0);
      if (rel_valid && rel_ready) rp_reg <= rp_reg + 1'b1;
    end
  end

endmodule
