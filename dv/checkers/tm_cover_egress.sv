// =============================================================================
// tm_cover_egress.sv : egress scheduler cover points
// =============================================================================
`include "tm_defs.vh"

module tm_cover_egress (
    input wire                    clk,
    input wire                    rst,
    input wire [             7:0] drr_busy,
    input wire                    drr_cur_ok,
    input wire                    drr_found,
    input wire [             2:0] drr_step,
    input wire                    drr_pf_valid,
    input wire signed [     17:0] drr_refill,
    input wire [`TM_NCLASS*16-1:0] cfg_quantum
);

  wire        refill_now = !drr_pf_valid && drr_busy != 8'd0 && !drr_cur_ok && drr_found;
  wire [15:0] quantum = cfg_quantum[drr_step*16+:16];

  // a class takes its turn with the deficit left from its last turn
  c_drr_deficit_carried :
  cover property (@(posedge clk) disable iff (rst) refill_now && drr_refill != $signed({2'b00, quantum}));

endmodule

bind tm_egress tm_cover_egress u_cover (
    .clk         (clk),
    .rst         (rst),
    .drr_busy    (drr_busy),
    .drr_cur_ok  (drr_cur_ok),
    .drr_found   (drr_found),
    .drr_step    (drr_step),
    .drr_pf_valid(pf_valid[1]),
    .drr_refill  (drr_refill),
    .cfg_quantum (cfg_quantum)
);
