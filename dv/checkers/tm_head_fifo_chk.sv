// =============================================================================
// tm_head_fifo_chk.sv : assertions for tm_head_fifo
// =============================================================================
`include "tm_defs.vh"

module tm_head_fifo_chk #(
    parameter BYPASS = 1
) (
    input wire       clk,
    input wire       rst,
    input wire       in_valid,
    input wire       in_full,
    input wire       w_pop,
    input wire       w_valid,
    input wire       b_pop,
    input wire       b_valid,
    input wire       bp_go,
    input wire       bp_drop,
    input wire [1:0] bp_state_reg
);

  // ring ingress has no ready, so its FIFO must never fill
  a_ring_no_overflow :
  assert property (@(posedge clk) disable iff (rst) BYPASS && in_valid |-> !in_full)
  else $error("tm_head_fifo_chk: ring beat lost to a full head FIFO");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) w_pop |-> w_valid)
  else $error("tm_head_fifo_chk: writer pop of an empty FIFO");

  a_bypass_pop_valid :
  assert property (@(posedge clk) disable iff (rst) b_pop |-> b_valid)
  else $error("tm_head_fifo_chk: bypass pop without data");

  a_go_while_holding :
  assert property (@(posedge clk) disable iff (rst) bp_go |-> bp_state_reg == 2'd1)
  else $error("tm_head_fifo_chk: bypass decision for a frame not held");

endmodule

bind tm_head_fifo tm_head_fifo_chk #(
    .BYPASS(BYPASS)
) u_chk (
    .clk         (clk),
    .rst         (rst),
    .in_valid    (in_valid),
    .in_full     (in_full),
    .w_pop       (w_pop),
    .w_valid     (w_valid),
    .b_pop       (b_pop),
    .b_valid     (b_valid),
    .bp_go       (bp_go),
    .bp_drop     (bp_drop),
    .bp_state_reg(bp_state_reg)
);
