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
    input wire [   `TM_NREQ-1:0] lk_final,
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
      ) && $stable(
          lk_final[p]
      ))
      else $error("tm_fwd_chk: lookup request dropped or changed before it was taken");
    end
  endgenerate

  a_il_final :
  assert property (@(posedge clk) disable iff (rst) lk_valid[`TM_PORT_IL] |-> lk_final[`TM_PORT_IL])
  else $error("tm_fwd_chk: interlink LOOKUP not marked final");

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
    input wire       vd_final,
    input wire [1:0] vd_code,
    input wire [2:0] asked_head_reg,
    input wire [2:0] asked_tail_reg,
    input wire [2:0] write_ptr_reg,
    input wire [2:0] retire_ptr_reg,
    input wire [2:0] final_ptr_reg,
    input wire       fate_valid,
    input wire       act_busy_reg,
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
  assert property (@(posedge clk) disable iff (rst) vd_valid |-> asked_head_reg != asked_tail_reg)
  else $error("tm_fwd_chk: verdict without an outstanding lookup");

  a_asked_room :
  assert property (@(posedge clk) disable iff (rst) (asked_tail_reg - asked_head_reg) <= 3'd4)
  else $error("tm_fwd_chk: more lookups outstanding than frame slots");

  a_final_not_deferred :
  assert property (@(posedge clk) disable iff (rst) vd_valid && vd_final |-> vd_code != `TM_VD_DEFER)
  else $error("tm_fwd_chk: LOOKUP final at issue answered DEFER");

  a_final_in_slots :
  assert property (@(posedge clk) disable iff (rst) (final_ptr_reg - retire_ptr_reg) <= (write_ptr_reg - retire_ptr_reg))
  else $error("tm_fwd_chk: end lookup pointer outside the frames held");

  a_fate_of_header_lookup :
  assert property (@(posedge clk) disable iff (rst) fate_valid |-> $past(
      act_busy_reg
  ))
  else $error("tm_fwd_chk: fate without a header lookup that owes one");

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
    input wire                   clk,
    input wire                   rst,
    input wire                   end_valid,
    input wire                   direct,
    input wire [            2:0] head_ptr_reg,
    input wire [            2:0] ask_ptr_reg,
    input wire [            2:0] tail_ptr_reg,
    input wire [            2:0] asked_head_reg,
    input wire [            2:0] asked_tail_reg,
    input wire                   vd_valid,
    input wire                   pop,
    input wire                   dec_valid,
    input wire [            1:0] head,
    input wire [            3:0] queue_lookup,
    input wire [            3:0] entry_defer_reg,
    input wire [            3:0] settle_hit,
    input wire                   settle_early,
    input wire                   dt_settle_valid,
    input wire [`TM_PORT_W-1:0]  dt_settle_port
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) end_valid && !direct |-> (tail_ptr_reg - head_ptr_reg) < 3'd4)
  else $error("tm_fwd_chk: interlink frame queue overflow");

  a_ask_in_queue :
  assert property (@(posedge clk) disable iff (rst) (ask_ptr_reg - head_ptr_reg) <= (tail_ptr_reg - head_ptr_reg))
  else $error("tm_fwd_chk: interlink lookup pointer outside the queue");

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (rst) vd_valid |-> asked_head_reg != asked_tail_reg)
  else $error("tm_fwd_chk: interlink verdict without an outstanding lookup");

  a_defer_limit :
  assert property (@(posedge clk) disable iff (rst) $countones(entry_defer_reg) <= `TM_IL_DEFER)
  else $error("tm_fwd_chk: more interlink deferrals open than the table allows");

  // A settlement of the interlink matches exactly one open deferral, so each
  // deferral is settled once, and a deferred frame is never decided before it.
  a_settle_once :
  assert property (@(posedge clk) disable iff (rst) dt_settle_valid && dt_settle_port == `TM_PORT_IL |->
      $onehot(settle_hit) || (settle_hit == 4'd0 && settle_early))
  else $error("tm_fwd_chk: interlink settlement for no open deferral, or for several");

  a_decided_after_settlement :
  assert property (@(posedge clk) disable iff (rst) pop |-> !(queue_lookup[head] && entry_defer_reg[head]))
  else $error("tm_fwd_chk: deferred interlink frame decided before its settlement");

  // one decision for every frame that ended, none twice
  reg [3:0] owed_reg;
  always @(posedge clk) begin
    if (rst) owed_reg <= 4'd0;
    else owed_reg <= owed_reg + {3'd0, end_valid} - {3'd0, dec_valid};
  end

  a_decision_owed :
  assert property (@(posedge clk) disable iff (rst) dec_valid |-> owed_reg != 4'd0 || end_valid)
  else $error("tm_fwd_chk: interlink decision without an undecided frame");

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
    .lk_final  (lk_final),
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
    .vd_final       (vd_final),
    .vd_code        (vd_code),
    .asked_head_reg (asked_head_reg),
    .asked_tail_reg (asked_tail_reg),
    .write_ptr_reg  (write_ptr_reg),
    .retire_ptr_reg (retire_ptr_reg),
    .final_ptr_reg  (final_ptr_reg),
    .fate_valid     (fate_valid),
    .act_busy_reg   (act_busy_reg),
    .wait_push      (wait_push),
    .wait_count_reg (wait_count_reg),
    .charge_valid   (charge_valid),
    .chg_head_reg   (chg_head_reg),
    .chg_tail_reg   (chg_tail_reg),
    .dec_valid      (dec_valid)
);

bind tm_fwd_il tm_fwd_il_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .end_valid      (end_valid),
    .direct         (direct),
    .head_ptr_reg   (head_ptr_reg),
    .ask_ptr_reg    (ask_ptr_reg),
    .tail_ptr_reg   (tail_ptr_reg),
    .asked_head_reg (asked_head_reg),
    .asked_tail_reg (asked_tail_reg),
    .vd_valid       (vd_valid),
    .pop            (pop),
    .dec_valid      (dec_valid),
    .head           (head),
    .queue_lookup   (queue_lookup),
    .entry_defer_reg(entry_defer_reg),
    .settle_hit     (settle_hit),
    .settle_early   (settle_early),
    .dt_settle_valid(dt_settle_valid),
    .dt_settle_port (dt_settle_port)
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
