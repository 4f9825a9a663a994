// =============================================================================
// tm_fwd_chk.sv : assertions for tm_fwd
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_chk (
    input wire                   clk,
    input wire                   rst,
    input wire [   `TM_NREQ-1:0] lk_valid,
    input wire [   `TM_NREQ-1:0] lk_ready,
    input wire [`TM_NREQ*48-1:0] lk_src,
    input wire [`TM_NREQ*16-1:0] lk_seq,
    input wire                   mk_valid,
    input wire                   mk_ready,
    input wire [           47:0] mk_src,
    input wire [           15:0] mk_seq,
    input wire                   seq_take,
    input wire [           15:0] seq_next,
    input wire [   `TM_NREQ-1:0] fate_valid
);

  // ---------------------------------------------------------------------------
  // Lookup handshake
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < `TM_NREQ; p = p + 1) begin : g_port
      a_lk_hold :
      assert property (@(posedge clk) disable iff (rst) lk_valid[p] && !lk_ready[p] |=> lk_valid[p] && $stable(
          lk_src[48*p+:48]
      ) && $stable(
          lk_seq[16*p+:16]
      ))
      else $error("tm_fwd_chk: lookup request dropped or changed before it was taken");
    end
  endgenerate

  a_il_no_fate :
  assert property (@(posedge clk) disable iff (rst) !fate_valid[`TM_PORT_IL])
  else $error("tm_fwd_chk: fate on the interlink requester, whose LOOKUP is final at issue");

  // ---------------------------------------------------------------------------
  // MARK queue and sequence counter
  // ---------------------------------------------------------------------------
  a_mk_hold :
  assert property (@(posedge clk) disable iff (rst) mk_valid && !mk_ready |=> mk_valid && $stable(
      mk_src
  ) && $stable(
      mk_seq
  ))
  else $error("tm_fwd_chk: MARK request dropped or changed before it was taken");

  a_seq_step :
  assert property (@(posedge clk) disable iff (rst) seq_take |=> seq_next == $past(
      seq_next
  ) + 16'd1)
  else $error("tm_fwd_chk: sequence counter did not advance on a take");

  a_seq_steady :
  assert property (@(posedge clk) disable iff (rst) !seq_take |=> $stable(seq_next))
  else $error("tm_fwd_chk: sequence counter moved without a take");

endmodule

// -----------------------------------------------------------------------------
// Per-port decision unit
// -----------------------------------------------------------------------------
module tm_fwd_ring_chk (
    input wire       clk,
    input wire       rst,
    input wire       hdr_valid,
    input wire       slots_full,
    input wire       adm_valid,
    input wire [3:0] adm_head_reg,
    input wire [3:0] adm_tail_reg,
    input wire       vd_valid,
    input wire       act_busy_reg,
    input wire       act_verdict_reg,
    input wire       lk_valid,
    input wire       wait_push,
    input wire [2:0] wait_count_reg,
    input wire       charge_valid,
    input wire [3:0] chg_head_reg,
    input wire [3:0] chg_tail_reg,
    input wire       dec_valid
);

  a_slot_room :
  assert property (@(posedge clk) disable iff (rst) hdr_valid |-> !slots_full)
  else $error("tm_fwd_chk: header arrived with every frame slot in use");

  a_adm_owed :
  assert property (@(posedge clk) disable iff (rst) adm_valid |-> adm_head_reg != adm_tail_reg)
  else $error("tm_fwd_chk: admission result without a decision that needs one");

  a_adm_room :
  assert property (@(posedge clk) disable iff (rst) (adm_tail_reg - adm_head_reg) <= 4'd8)
  else $error("tm_fwd_chk: admission tracking overflow");

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (rst) vd_valid |-> act_busy_reg && !act_verdict_reg && !lk_valid)
  else $error("tm_fwd_chk: verdict without an outstanding lookup");

  a_wait_room :
  assert property (@(posedge clk) disable iff (rst) wait_push |-> wait_count_reg < 3'd4)
  else $error("tm_fwd_chk: deferred-verdict list overflow");

  a_charge_owed :
  assert property (@(posedge clk) disable iff (rst) charge_valid |-> chg_head_reg != chg_tail_reg)
  else $error("tm_fwd_chk: charge report without a decision");

  a_charge_room :
  assert property (@(posedge clk) disable iff (rst) (chg_tail_reg - chg_head_reg) <= 4'd8)
  else $error("tm_fwd_chk: charge report tracking overflow");

  a_decision_gap :
  assert property (@(posedge clk) disable iff (rst) dec_valid |=> !dec_valid [* 3])
  else $error("tm_fwd_chk: ring decisions less than 4 cycles apart");

endmodule

// -----------------------------------------------------------------------------
// Interlink decisions
// -----------------------------------------------------------------------------
module tm_fwd_il_chk (
    input wire       clk,
    input wire       rst,
    input wire       end_valid,
    input wire       direct,
    input wire [2:0] head_ptr_reg,
    input wire [2:0] tail_ptr_reg,
    input wire [2:0] state_reg,
    input wire       vd_valid,
    input wire       lk_valid,
    input wire       dec_valid
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) end_valid && !direct |-> (tail_ptr_reg - head_ptr_reg) < 3'd4)
  else $error("tm_fwd_chk: interlink frame queue overflow");

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (rst) vd_valid |-> state_reg == 3'd2 && !lk_valid)
  else $error("tm_fwd_chk: interlink verdict without an outstanding lookup");

  a_decision_gap :
  assert property (@(posedge clk) disable iff (rst) dec_valid |=> !dec_valid [* 7])
  else $error("tm_fwd_chk: interlink decisions less than 8 cycles apart");

endmodule

module tm_fwd_seq_chk (
    input wire       clk,
    input wire       rst,
    input wire       seq_take,
    input wire [2:0] head_reg,
    input wire [2:0] tail_reg
);

  a_mark_room :
  assert property (@(posedge clk) disable iff (rst) seq_take |-> (tail_reg - head_reg) < 3'd4)
  else $error("tm_fwd_chk: MARK queue overflow");

endmodule

module tm_fwd_settle_chk (
    input wire       clk,
    input wire       rst,
    input wire       dt_settle_valid,
    input wire [3:0] head_reg,
    input wire [3:0] tail_reg
);

  a_settle_room :
  assert property (@(posedge clk) disable iff (rst) dt_settle_valid |-> (tail_reg - head_reg) < 4'd8)
  else $error("tm_fwd_chk: settlement queue overflow");

endmodule

bind tm_fwd tm_fwd_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .lk_valid  (lk_valid),
    .lk_ready  (lk_ready),
    .lk_src    (lk_src),
    .lk_seq    (lk_seq),
    .mk_valid  (mk_valid),
    .mk_ready  (mk_ready),
    .mk_src    (mk_src),
    .mk_seq    (mk_seq),
    .seq_take  (seq_take),
    .seq_next  (seq_next),
    .fate_valid(fate_valid)
);

bind tm_fwd_ring tm_fwd_ring_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .hdr_valid      (hdr_valid),
    .slots_full     (slots_full),
    .adm_valid      (adm_valid),
    .adm_head_reg   (adm_head_reg),
    .adm_tail_reg   (adm_tail_reg),
    .vd_valid       (vd_valid),
    .act_busy_reg   (act_busy_reg),
    .act_verdict_reg(act_verdict_reg),
    .lk_valid       (lk_valid),
    .wait_push      (wait_push),
    .wait_count_reg (wait_count_reg),
    .charge_valid   (charge_valid),
    .chg_head_reg   (chg_head_reg),
    .chg_tail_reg   (chg_tail_reg),
    .dec_valid      (dec_valid)
);

bind tm_fwd_il tm_fwd_il_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .end_valid   (end_valid),
    .direct      (direct),
    .head_ptr_reg(head_ptr_reg),
    .tail_ptr_reg(tail_ptr_reg),
    .state_reg   (state_reg),
    .vd_valid    (vd_valid),
    .lk_valid    (lk_valid),
    .dec_valid   (dec_valid)
);

bind tm_fwd_seq tm_fwd_seq_chk u_chk (
    .clk     (clk),
    .rst     (rst),
    .seq_take(seq_take),
    .head_reg(head_reg),
    .tail_reg(tail_reg)
);

bind tm_fwd_settle tm_fwd_settle_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .dt_settle_valid(dt_settle_valid),
    .head_reg       (head_reg),
    .tail_reg       (tail_reg)
);
