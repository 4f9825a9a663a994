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
    input wire [1:0] bp_state_reg,
    input wire       pend_reg,
    input wire       pend_go_reg,
    input wire [5:0] pend_ptr_reg,
    input wire       b_eof,
    input wire       in_sof,
    input wire       w_sof,
    input wire [5:0] wp_reg,
    input wire [5:0] rp_reg,
    input wire [5:0] bp_ptr_reg,
    input wire [2:0] meta_wp_reg,
    input wire [2:0] meta_rp_reg
);

  localparam [5:0] DEPTH = BYPASS ? 6'd32 : 6'd8;

  wire [5:0] used_w = wp_reg - rp_reg;
  wire [5:0] used_b = wp_reg - bp_ptr_reg;
  wire [2:0] meta_used = meta_wp_reg - meta_rp_reg;
  wire       push = in_valid && !in_full;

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
  assert property (@(posedge clk) disable iff (rst) bp_go |->
      bp_state_reg == 2'd1 || (bp_state_reg == 2'd2 && pend_reg && !pend_go_reg))
  else $error("tm_head_fifo_chk: bypass decision for a frame not held");

  // the second hold is always the frame directly behind the bypassed one,
  // so the bypass reads on into it across the boundary
  a_second_hold_adjacent :
  assert property (@(posedge clk) disable iff (rst)
      bp_state_reg == 2'd2 && pend_reg && b_pop && b_valid && b_eof |-> pend_ptr_reg == bp_ptr_reg + 6'd1)
  else $error("tm_head_fifo_chk: second hold not directly behind the bypassed frame");

  // ---------------------------------------------------------------------------
  // Word and timestamp FIFOs never overflow or underflow
  // ---------------------------------------------------------------------------
  a_words_bounded :
  assert property (@(posedge clk) disable iff (rst) used_w <= DEPTH)
  else $error("tm_head_fifo_chk: %0d words between the pointers", used_w);

  a_bypass_inside :
  assert property (@(posedge clk) disable iff (rst) bp_state_reg != 2'd0 |-> used_b <= DEPTH)
  else $error("tm_head_fifo_chk: bypass pointer outside the written words");

  a_write_free_word :
  assert property (@(posedge clk) disable iff (rst)
      push |-> used_w < DEPTH && (bp_state_reg == 2'd0 || used_b < DEPTH))
  else $error("tm_head_fifo_chk: word written over one still to be read");

  a_meta_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      push && in_sof && !(w_pop && w_valid && w_sof) |-> meta_used < 3'd4)
  else $error("tm_head_fifo_chk: frame start with %0d timestamps already held", meta_used);

  a_meta_no_underflow :
  assert property (@(posedge clk) disable iff (rst) w_pop && w_valid && w_sof |-> meta_used != 3'd0)
  else $error("tm_head_fifo_chk: frame start read with no timestamp held");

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
    .bp_state_reg(bp_state_reg),
    .pend_reg    (pend_reg),
    .pend_go_reg (pend_go_reg),
    .pend_ptr_reg(pend_ptr_reg),
    .b_eof       (b_eof),
    .in_sof      (in_sof),
    .w_sof       (w_sof),
    .wp_reg      (wp_reg),
    .rp_reg      (rp_reg),
    .bp_ptr_reg  (bp_ptr_reg),
    .meta_wp_reg (meta_wp_reg),
    .meta_rp_reg (meta_rp_reg)
);
