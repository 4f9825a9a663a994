// =============================================================================
// tm_egress.v : egress scheduler, prefetch and frame streaming
// =============================================================================
`include "tm_defs.vh"

module tm_egress #(
    parameter EG    = 0,
    parameter END_W = `TM_CELL_W + 12 + `TM_STAT_W + 7,
    parameter REC_W = 2 + `TM_CELL_W + 7 + END_W,
    parameter FD_W  = `TM_DESC_DEC_W + 7
) (
    input wire clk,
    input wire rst,

    input wire [              3:0] cfg_strict,
    input wire [`TM_NCLASS*16-1:0] cfg_quantum,
    input wire [    `TM_LEN_W-1:0] cfg_max_len,
    input wire                     cfg_tc_enable,
    input wire [             15:0] cfg_tc_age,
    input wire                     tc_flush,
    input wire                     flush,
    input wire [              2:0] slot,

    // class queues
    input  wire [           `TM_NCLASS-1:0] q_nonempty,
    input  wire [           `TM_NCLASS-1:0] q_head_valid,
    input  wire [`TM_NCLASS*`TM_CELL_W-1:0] q_head,
    input  wire                             q_empty,
    input  wire                             q_busy,
    output wire                             deq_valid,
    output wire [          `TM_CLASS_W-1:0] deq_class,

    // cell reads in this egress slot
    output reg                   r_en,
    output reg  [`TM_CELL_W-1:0] r_addr,
    input  wire [         511:0] r_data,
    input  wire [`TM_CELL_W-1:0] r_next,

    // frame store
    output wire                  dr_req,
    output wire [`TM_CELL_W-1:0] dr_head,
    input  wire                  dr_gnt,
    input  wire                  dr_ack,
    input  wire [      FD_W-1:0] dr_data,
    output wire                  er_req,
    output wire [`TM_CELL_W-1:0] er_head,
    input  wire                  er_gnt,
    input  wire                  er_ack,
    input  wire [     END_W-1:0] er_data,

    input wire [16*REC_W-1:0] rec_bus,

    // held interlink copies: state read one cycle after the address
    output wire [`TM_CELL_W-1:0] hold_head,
    input  wire                  hold_wait,
    input  wire                  hold_drop,

    // sequence numbers
    output wire                  sq_req,
    output wire [`TM_CELL_W-1:0] sq_head,
    output wire [          47:0] sq_src,
    input  wire                  sq_gnt,
    input  wire [          15:0] sq_num,

    // releases
    output wire                   rel_valid,
    output wire [ `TM_CELL_W-1:0] rel_head,
    output wire [ `TM_CELL_W-1:0] rel_tail,
    output wire [            6:0] rel_ncells,
    output wire [`TM_CLASS_W-1:0] rel_class,
    output wire [            6:0] rel_charge,
    input  wire                   rel_ready,

    // bypass from the other ring's head FIFO
    output reg                   byp_ready,
    input  wire                  byp_go,
    input  wire [`TM_DESC_W-1:0] byp_desc,
    input  wire [         159:0] byp_meta,
    input  wire                  b_valid,
    input  wire [`TM_DATA_W-1:0] b_data,
    input  wire [`TM_KEEP_W-1:0] b_keep,
    input  wire                  b_eof,
    input  wire [`TM_STAT_W-1:0] b_status,
    output wire                  b_pop,

    // local frames
    input  wire                  loc_valid,
    output wire                  loc_ready,
    input  wire [`TM_DATA_W-1:0] loc_data,
    input  wire [`TM_KEEP_W-1:0] loc_keep,
    input  wire                  loc_sof,
    input  wire                  loc_eof,
    input  wire [           7:0] loc_tag,
    input  wire                  loc_ts_req,
    input  wire                  loc_edit,

    // residence table
    input  wire                      tc_fill_valid,
    input  wire [  `TM_TC_IDX_W-1:0] tc_fill_idx,
    input  wire [`TM_TC_DELTA_W-1:0] tc_fill_delta,
    input  wire                      tc_rd_valid,
    input  wire [  `TM_TC_IDX_W-1:0] tc_rd_idx,
    output wire [`TM_TC_DELTA_W-1:0] tc_rd_delta,
    output wire                      ev_orphan,
    output wire                      ev_replace,
    output wire [    `TM_NCLASS-1:0] ev_flush_drop,

    // egress stream
    output reg                   m_valid,
    input  wire                  m_ready,
    output reg  [`TM_DATA_W-1:0] m_data,
    output reg  [`TM_KEEP_W-1:0] m_keep,
    output reg                   m_sof,
    output reg                   m_eof,
    output reg  [`TM_STAT_W-1:0] m_status,
    output reg  [`TM_DESC_W-1:0] m_desc,
    output reg  [`TM_TIME_W-1:0] m_ts,
    output reg  [ `TM_RAW_W-1:0] m_raw,
    output wire                  idle
);

  localparam CW = `TM_CELL_W;
  localparam NC = `TM_NCLASS;
  localparam RING = (EG < 2);
  localparam IL = (EG == 2);
  localparam HOST = (EG == 3);

  localparam SRC_IDLE = 3'd0;
  localparam SRC_BUF = 3'd1;
  localparam SRC_BYP = 3'd2;
  localparam SRC_LOC = 3'd3;
  localparam SRC_DROP_BUF = 3'd4;
  localparam SRC_DROP_BYP = 3'd5;

  // longest gap after a last beat that still lets the egress chain bypassed frames
  localparam GAP_MAX = 4'd8;

  localparam RD_NXT = 2'd0;
  localparam RD_PF0 = 2'd1;
  localparam RD_PF1 = 2'd2;

  // end information fields
  localparam E_TAIL = 0;
  localparam E_LEN = CW;
  localparam E_STAT = CW + 12;
  localparam E_NCELL = CW + 12 + `TM_STAT_W;

  // ---------------------------------------------------------------------------
  // Prefetch registers: 0 best strict head, 1 deficit round robin candidate
  // ---------------------------------------------------------------------------
  reg              pf_valid  [0:1];
  reg  [      2:0] pf_cls    [0:1];
  reg  [   CW-1:0] pf_head   [0:1];
  reg              pf_desc_ok[0:1];
  reg  [ FD_W-1:0] pf_desc   [0:1];
  reg              pf_end_ok [0:1];
  reg  [END_W-1:0] pf_end    [0:1];
  reg              pf_cell_ok[0:1];
  reg  [    511:0] pf_cell   [0:1];
  reg  [   CW-1:0] pf_next   [0:1];

  wire             pf_found  [0:1];
  wire             pf_done   [0:1];
  wire [      6:0] pf_written[0:1];
  wire [END_W-1:0] pf_info   [0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_pf_match
      tm_rec_match #(
          .END_W(END_W),
          .REC_W(REC_W)
      ) u_match (
          .rec_bus(rec_bus),
          .head   (pf_head[g]),
          .found  (pf_found[g]),
          .done   (pf_done[g]),
          .written(pf_written[g]),
          .info   (pf_info[g])
      );
    end
  endgenerate

  // end information as known this cycle
  wire             pf_end_now_ok[0:1];
  wire [END_W-1:0] pf_end_now   [0:1];
  assign pf_end_now_ok[0] = pf_end_ok[0] || (pf_found[0] && pf_done[0]);
  assign pf_end_now_ok[1] = pf_end_ok[1] || (pf_found[1] && pf_done[1]);
  assign pf_end_now[0]    = pf_end_ok[0] ? pf_end[0] : pf_info[0];
  assign pf_end_now[1]    = pf_end_ok[1] ? pf_end[1] : pf_info[1];

  // ---------------------------------------------------------------------------
  // Class sets and deficit round robin
  // ---------------------------------------------------------------------------
  reg        [     2:0] drr_cls_reg;
  reg signed [    17:0] deficit_reg [0:NC-1];
  wire       [NC*18-1:0] deficit_bus;
  wire       [  NC-1:0] strict_busy;
  wire       [  NC-1:0] drr_busy;
  wire       [     2:0] best_strict;
  wire       [     2:0] drr_step;
  wire                  drr_found;
  wire signed [   17:0] drr_refill;
  wire                  drr_refill_go;
  wire                  drr_cur_ok;

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_deficit
      assign deficit_bus[gc*18+:18] = deficit_reg[gc];
    end
  endgenerate

  tm_egress_class u_class (
      .clk          (clk),
      .cfg_strict   (cfg_strict),
      .cfg_quantum  (cfg_quantum),
      .q_nonempty   (q_nonempty),
      .q_head_valid (q_head_valid),
      .drr_cls      (drr_cls_reg),
      .deficit      (deficit_bus),
      .strict_busy  (strict_busy),
      .drr_busy     (drr_busy),
      .best_strict  (best_strict),
      .drr_step     (drr_step),
      .drr_found    (drr_found),
      .drr_refill   (drr_refill),
      .drr_refill_go(drr_refill_go),
      .drr_cur_ok   (drr_cur_ok)
  );

  // ---------------------------------------------------------------------------
  // Current frame
  // ---------------------------------------------------------------------------
  reg [2:0] src_reg;
  reg [CW-1:0] cur_head_reg;
  reg [2:0] cur_cls_reg;
  reg [6:0] cur_charge_reg;
  reg [511:0] cur_buf_reg;
  reg cur_valid_reg;
  reg [3:0] cur_w_reg;
  reg [6:0] cur_k_reg;
  reg [CW-1:0] cur_next_reg;
  reg nxt_ok_reg;
  reg [511:0] nxt_buf_reg;
  reg [CW-1:0] nxt_next_reg;
  reg [11:0] bytes_reg;
  reg end_known_reg;
  reg [END_W-1:0] end_reg;
  reg first_reg;
  reg [15:0] seq_reg;

  wire cur_found;
  wire cur_done;
  wire [6:0] cur_written;
  wire [END_W-1:0] cur_info;

  tm_rec_match #(
      .END_W(END_W),
      .REC_W(REC_W)
  ) u_cur_match (
      .rec_bus(rec_bus),
      .head   (cur_head_reg),
      .found  (cur_found),
      .done   (cur_done),
      .written(cur_written),
      .info   (cur_info)
  );

  // The end of the current frame is taken from its register only, which keeps
  // the record match off the frame end and the dequeue behind it. A frame
  // still arriving is done in its record well before its last cell is read.
  wire end_now_ok = end_known_reg;
  wire [END_W-1:0] end_now = end_reg;
  wire [11:0] len_now = end_now[E_LEN+:12];
  wire [6:0] ncells_now = end_now[E_NCELL+:7];
  wire [11:0] remain = len_now - bytes_reg;

  // ---------------------------------------------------------------------------
  // Beat sources
  // ---------------------------------------------------------------------------
  wire ld = !m_valid || m_ready;
  wire buf_avail = (src_reg == SRC_BUF) && cur_valid_reg && (!end_now_ok || remain != 0);
  wire buf_last = end_now_ok && (remain <= 12'd4);
  wire [31:0] buf_word = cur_buf_reg[cur_w_reg*32+:32];
  wire [ 3:0] buf_keep = !buf_last ? 4'hF : (remain == 1) ? 4'h1 : (remain == 2) ? 4'h3 :
                         (remain == 3) ? 4'h7 : 4'hF;

  // An orphan Follow_Up is dropped whole: from the bypass its beats are popped
  // unsent, and from the buffer its cells are released once its end is known.
  // Its last beat is popped in SRC_DROP_BYP only, which keeps the table's
  // answer off the frame end.
  wire byp_orphan;
  wire take_buf = ld && buf_avail;
  wire go_byp = RING && (src_reg == SRC_IDLE) && byp_go;

  // A frame of the same ingress bypassed behind the current one is taken on
  // at the current frame's last beat, and the MAC makes the gap.
  reg chain_reg;
  reg gap_open_reg;
  reg [3:0] gap_cnt_reg;
  reg gap_short_reg;
  reg [`TM_DESC_W-1:0] chain_desc_reg;
  reg [159:0] chain_meta_reg;
  wire chain_end;
  wire chain_go = RING && (src_reg == SRC_BYP) && byp_go && !chain_end;
  wire chain_now = chain_end && (chain_reg || byp_go);
  wire mac_ok = !gap_open_reg || (gap_short_reg && gap_cnt_reg < GAP_MAX);
  wire [`TM_DESC_W-1:0] byp_cur_desc = chain_reg ? chain_desc_reg : byp_desc;
  wire [159:0] byp_cur_meta = chain_reg ? chain_meta_reg : byp_meta;
  wire take_byp = ld && (src_reg == SRC_BYP || (go_byp && !byp_orphan)) && b_valid;
  wire drop_byp_end = (src_reg == SRC_DROP_BYP) && b_valid && b_eof;
  wire drop_byp = ((src_reg == SRC_DROP_BYP) || (go_byp && byp_orphan && !b_eof)) && b_valid;
  wire drop_buf_end = (src_reg == SRC_DROP_BUF) && end_known_reg;
  wire first_now = first_reg || go_byp;
  wire take_loc = ld && (src_reg == SRC_LOC) && loc_valid;
  // The local source may withdraw a first beat that is not yet taken, so the
  // egress returns to idle rather than wait for the next local frame.
  wire loc_gone = (src_reg == SRC_LOC) && first_reg && !loc_valid;
  wire frame_end = (take_buf && buf_last) || (take_byp && b_eof) || (take_loc && loc_eof) || drop_buf_end ||
                   drop_byp_end;

  // last beat on offer, and whether it leaves
  wire drop_end = drop_buf_end || drop_byp_end;
  wire end_offer = (buf_avail && buf_last) || ((src_reg == SRC_BYP) && b_valid && b_eof) ||
                   ((src_reg == SRC_LOC) && loc_valid && loc_eof);
  wire beat_end = ld && end_offer;
  wire commit_point = (src_reg == SRC_IDLE) || drop_end || beat_end;

  // The table's frame end leaves out the first beat of a bypassed frame,
  // which is never its last. A chained Follow_Up's lookup sees the mark at
  // the end of a bypassed Sync, and the bypass answer stays off its own pop.
  wire tc_end = beat_end || drop_end;

  assign b_pop     = take_byp || drop_byp;
  assign chain_end = RING && (src_reg == SRC_BYP) && take_byp && b_eof;
  assign loc_ready = RING && take_loc;

  // ---------------------------------------------------------------------------
  // Releases, four deep, queued at a frame end or a discard
  // ---------------------------------------------------------------------------
  wire [2:0] rq_count;

  // ---------------------------------------------------------------------------
  // Candidate choice
  // ---------------------------------------------------------------------------
  wire       top_strict = strict_busy[NC-1];
  wire       loc_due = RING && loc_valid && loc_sof;

  // A drawn sequence number belongs to the frame it was asked for, so the
  // buffered candidate stays fixed from the request to that frame's commit,
  // even against the top class. Otherwise a later class could commit first
  // with a higher number. A local frame takes no number and still goes first.
  reg        sq_lock_reg;
  reg        sq_lock_pf_reg;

  // 0 none, 1 prefetch 0, 2 local, 3 prefetch 1
  reg  [1:0] sel;
  always @(*) begin
    if (top_strict && !sq_lock_reg) sel = 2'd1;
    else if (loc_due) sel = 2'd2;
    else if (sq_lock_reg) sel = {sq_lock_pf_reg, 1'b1};
    else if (strict_busy != 0) sel = 2'd1;
    else if (drr_busy != 0) sel = 2'd3;
    else sel = 2'd0;
  end

  // Outside the strict choice the register is that of the deficit round
  // robin, which keeps the local frame's start off the prefetch select.
  wire                  sel_pf = sq_lock_reg ? sq_lock_pf_reg : (strict_busy == 0);
  wire                  sp_valid = pf_valid[sel_pf] && (sel_pf || sq_lock_reg || pf_cls[0] == best_strict);
  wire [      FD_W-1:0] sp_desc = pf_desc[sel_pf];
  wire [`TM_DESC_W-1:0] sp_d = {{(`TM_DESC_W - `TM_DESC_DEC_W) {1'b0}}, sp_desc[`TM_DESC_DEC_W-1:0]};
  wire                  sp_end_ok = pf_end_now_ok[sel_pf];
  wire [     END_W-1:0] sp_end = pf_end_now[sel_pf];

  // The hold state of the two prefetch heads is read in turn and kept with
  // each register. A read that returns after its register was reloaded is
  // dropped, and a settlement written while a read is in flight is seen by
  // the next read, so a stale state only delays the start.
  reg          hold_who_reg;
  reg          hold_rd_valid_reg;
  reg          hold_rd_who_reg;
  reg [CW-1:0] hold_rd_head_reg;
  reg          pf_hold_ok  [0:1];
  reg          pf_hold_wait[0:1];
  reg          pf_hold_drop[0:1];

  assign hold_head = pf_head[hold_who_reg];

  // PTP frames start as any other frame does. An orphan Follow_Up whose end
  // is still unknown is committed at its start and dropped in SRC_DROP_BUF.
  wire sp_orphan;
  wire [1:0] pf_orphan_end;
  wire [1:0] pf_orphan_run;
  wire [6:0] sp_tc;
  wire [6:0] byp_tc;
  wire [`TM_DESC_W-1:0] loc_desc;

  // sequence number for a new-tag frame
  reg sq_have_reg;
  reg sq_wait_reg;
  reg [CW-1:0] sq_head_reg;

  // ---------------------------------------------------------------------------
  // Start and discard terms of each prefetch register
  // ---------------------------------------------------------------------------
  // A class queue's arrival in this cycle reaches sel_pf and the class tests
  // late. Every term of the commit is therefore formed for both registers,
  // and sel_pf and the candidate test select between them at the end.
  wire [1:0] pf_seq;
  wire [1:0] pf_hold;
  wire [1:0] pf_bad;
  wire [1:0] pf_dup;
  wire [1:0] pf_cause;
  wire [1:0] pf_ended;
  wire [1:0] pf_ready;
  wire [1:0] pf_seq_ok;
  wire [1:0] pf_short;
  wire [3:0] pf_orphan_at;
  wire [3:0] pf_discard_at;
  wire [3:0] pf_start_at;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_pf_terms
      wire                 end_ok = pf_end_now_ok[g];
      wire                 stream = pf_desc[g][1];
      wire [`TM_NPORT-1:0] dest = pf_desc[g][`TM_DESC_DEST];
      wire                 dest_unused = &{1'b0, dest[`TM_DEST_HOST], dest[`TM_DEST_B:`TM_DEST_A]};
      wire                 live2 = pf_found[g] && (pf_written[g] >= 7'd2);
      wire                 settled = pf_hold_ok[g] && !pf_hold_wait[g];
      wire                 hold = pf_hold[g];

      reg start_ok;
      always @(*) begin
        if (RING) start_ok = stream ? end_ok : (end_ok || live2);
        else if (IL) start_ok = hold ? (end_ok && settled) : stream ? end_ok : 1'b1;
        else start_ok = hold ? (end_ok && settled) : end_ok;
        if (flush) start_ok = 1'b0;
      end

      // A mode change flushes every queued frame once its end is known. A held
      // copy still waits for its settlement, because the hold table writes the
      // verdict to the head cell and that cell must not be reused before then.
      wire flush_now = flush && (!hold || settled);

      // A held copy is the interlink copy, or the host copy of a frame with none.
      assign pf_hold[g]   = pf_desc[g][`TM_DESC_HOLD] && (IL || (HOST && !dest[`TM_DEST_IL]));
      assign pf_seq[g]    = RING && pf_desc[g][`TM_DESC_SEQ_NEW];
      assign pf_bad[g]    = pf_end_now[g][E_STAT+:`TM_STAT_W] != 0;
      assign pf_dup[g]    = hold && settled && pf_hold_drop[g];
      assign pf_cause[g]  = pf_bad[g] || pf_dup[g] || flush_now;
      assign pf_ended[g]  = pf_desc_ok[g] && end_ok;
      assign pf_ready[g]  = pf_desc_ok[g] && pf_cell_ok[g] && start_ok;
      assign pf_seq_ok[g] = !pf_seq[g] || (sq_have_reg && sq_head_reg == pf_head[g]);
      assign pf_short[g]  = end_ok && (pf_end_now[g][E_LEN+:12] <= 12'd4);

      // For a last beat that leaves (index 1) and one that stays (index 0).
      // The table's orphan answer follows that beat.
      wire [1:0] orphan = {pf_orphan_end[g], drop_end ? pf_orphan_end[g] : pf_orphan_run[g]};
      assign pf_orphan_at[g*2+:2]  = orphan;
      assign pf_discard_at[g*2+:2] = {2{pf_ended[g]}} & ({2{pf_cause[g]}} | orphan);
      assign pf_start_at[g*2+:2]   = {2{pf_ready[g] && pf_seq_ok[g]}} & ~pf_discard_at[g*2+:2];
    end
  endgenerate

  // the selected register
  wire sp_seq = pf_seq[sel_pf];
  wire sp_bad = pf_bad[sel_pf];
  wire sp_dup = pf_dup[sel_pf];
  wire sp_discard = sp_valid && pf_ended[sel_pf] && (pf_cause[sel_pf] || sp_orphan);
  wire sp_flush_drop = flush && !sp_bad && !sp_dup && !sp_orphan;
  wire sq_ok = pf_seq_ok[sel_pf];
  wire sp_ready = sp_valid && pf_ready[sel_pf];

  // source address: frame bytes 6 to 11, behind the 5-word prefix
  wire [511:0] sp_cell = pf_cell[sel_pf];
  wire [47:0] sp_sa = sp_cell[6*32+16+:48];
  assign sq_req = sq_wait_reg && !sq_gnt;
  assign sq_head = sq_head_reg;
  assign sq_src = {sp_sa[7:0], sp_sa[15:8], sp_sa[23:16], sp_sa[31:24], sp_sa[39:32], sp_sa[47:40]};

  wire room = (rq_count < 3'd2) && !q_busy;
  wire byp_due = byp_go || chain_reg;

  // The commits are formed for a cycle whose last beat leaves (index 1) and
  // for one whose last beat stays (index 0). The beat leaves on the MAC's
  // late ready, which then only selects between the two. The commit point
  // and the table's orphan answer both follow that beat.
  wire [1:0] commit_at = {1'b1, (src_reg == SRC_IDLE) || drop_end};
  wire [1:0] orphan_at = sel_pf ? pf_orphan_at[3:2] : pf_orphan_at[1:0];
  wire [1:0] discard_at = {2{sp_valid}} & (sel_pf ? pf_discard_at[3:2] : pf_discard_at[1:0]);
  wire [1:0] start_at = {2{sp_valid}} & (sel_pf ? pf_start_at[3:2] : pf_start_at[1:0]);

  // A stream egress discards a bad frame or a settled duplicate at the head
  // while the current frame streams. Waiting for the commit would cost a
  // second prefetch per delivered frame, and a held copy follows nearly every
  // frame of a line-rate ring pair.
  wire [1:0] discard_point = {2{!RING}} | commit_at;
  wire [1:0] go_discard_at = discard_point & {2{!byp_due && (sel == 2'd1 || sel == 2'd3) && room}} & discard_at;
  wire [1:0] go_start_at = commit_at & {2{!byp_due && (sel == 2'd1 || sel == 2'd3) && room}} & start_at;
  wire [1:0] go_loc_at = commit_at & {2{!go_byp && (sel == 2'd2) && !byp_ready && !byp_due}};
  wire [1:0] go_pf_at = go_start_at & ~orphan_at;
  wire [1:0] go_drop_at = go_start_at & orphan_at;
  wire [1:0] deq_at = go_start_at | go_discard_at;

  // commits of this cycle
  wire go_loc = go_loc_at[beat_end];
  wire go_discard = go_discard_at[beat_end];
  wire go_pf = go_pf_at[beat_end];
  wire go_drop = go_drop_at[beat_end];
  // from idle the first word leaves in the commit cycle, except a frame of one beat
  wire go_first = go_pf && (src_reg == SRC_IDLE) && ld && !pf_short[sel_pf];
  // an orphan counts once, when dropped with a good end
  wire go_orphan = (go_discard && sp_orphan && !sp_bad) ||
                   (drop_buf_end && end_now[E_STAT+:`TM_STAT_W] == {`TM_STAT_W{1'b0}}) ||
                   (drop_byp_end && b_status == {`TM_STAT_W{1'b0}});
  wire want_seq = commit_point && (sel == 2'd1 || sel == 2'd3) && sp_ready && !sp_discard && sp_seq && !sq_ok;

  // ---------------------------------------------------------------------------
  // Reads: current frame first, then the two prefetch registers
  // ---------------------------------------------------------------------------
  wire my_slot = (slot == 3'd4 + EG);
  reg rd_busy_reg;
  reg [1:0] rd_who_reg;
  reg [CW-1:0] rd_head_reg;

  // The next-cell test uses the record match of the previous cycle, which
  // keeps the 16-way match off the cell RAM address. A count one cycle old
  // only delays a read, and the ring writers' slots end before any read slot.
  reg cur_found_reg;
  reg [6:0] cur_written_reg;
  wire [6:0] next_k = cur_k_reg + 1'b1;
  wire nxt_exists = end_known_reg ? (next_k < end_reg[E_NCELL+:7]) :
                    (cur_found_reg && cur_written_reg > next_k);
  wire want_nxt = (src_reg == SRC_BUF) && !nxt_ok_reg && nxt_exists;
  wire pf_can_read[0:1];
  assign pf_can_read[0] = pf_valid[0] && !pf_cell_ok[0] && (pf_end_now_ok[0] || (pf_found[0] && pf_written[0] != 0));
  assign pf_can_read[1] = pf_valid[1] && !pf_cell_ok[1] && (pf_end_now_ok[1] || (pf_found[1] && pf_written[1] != 0));

  always @(*) begin
    r_en   = 1'b0;
    r_addr = cur_next_reg;
    if (my_slot) begin
      if (want_nxt) r_en = 1'b1;
      else if (pf_can_read[0]) begin
        r_en   = 1'b1;
        r_addr = pf_head[0];
      end else if (pf_can_read[1]) begin
        r_en   = 1'b1;
        r_addr = pf_head[1];
      end
    end
  end
  wire [   1:0] rd_who = want_nxt ? RD_NXT : pf_can_read[0] ? RD_PF0 : RD_PF1;

  // descriptor and end reads for the prefetch registers
  reg           dr_busy_reg;
  reg           dr_who_reg;
  reg  [CW-1:0] dr_for_reg;
  reg           er_busy_reg;
  reg           er_who_reg;
  reg  [CW-1:0] er_for_reg;

  wire          dr_want0 = pf_valid[0] && !pf_desc_ok[0];
  wire          dr_load0 = dr_ack && !dr_who_reg && pf_valid[0] && pf_head[0] == dr_for_reg;
  wire          dr_load1 = dr_ack && dr_who_reg && pf_valid[1] && pf_head[1] == dr_for_reg;
  wire          dr_want1 = pf_valid[1] && !pf_desc_ok[1];
  wire          er_want0 = pf_valid[0] && !pf_end_now_ok[0] && !pf_found[0];
  wire          er_want1 = pf_valid[1] && !pf_end_now_ok[1] && !pf_found[1];
  assign dr_req  = !dr_busy_reg && (dr_want0 || dr_want1);
  assign dr_head = dr_want0 ? pf_head[0] : pf_head[1];
  assign er_req  = !er_busy_reg && (er_want0 || er_want1);
  assign er_head = er_want0 ? pf_head[0] : pf_head[1];

  // ---------------------------------------------------------------------------
  // Outgoing descriptor
  // ---------------------------------------------------------------------------
  reg [`TM_DESC_W-1:0] out_desc;
  always @(*) begin
    out_desc = sp_d;
    if (sp_seq) out_desc[`TM_DESC_SEQ] = sq_have_reg ? seq_reg : sq_num;
    // a trailer frame of HSR-PRP RedBox mode keeps its path field {NetId, LanId}
    if (RING && !sp_d[`TM_DESC_RCT]) out_desc[`TM_DESC_PATH] = EG;
    if (RING) out_desc[`TM_DESC_W-1:`TM_DESC_DEC_W] = sp_tc;
  end
  reg [`TM_DESC_W-1:0] byp_out_desc;
  always @(*) begin
    byp_out_desc                                  = byp_cur_desc;
    byp_out_desc[`TM_DESC_PATH]                   = EG;
    byp_out_desc[`TM_DESC_W-1:`TM_DESC_DEC_W]     = byp_tc;
  end

  // ---------------------------------------------------------------------------
  // Transparent-clock commit rules
  // ---------------------------------------------------------------------------
  tm_egress_tc #(
      .EG(EG)
  ) u_tc (
      .clk        (clk),
      .rst        (rst),
      .cfg_enable (cfg_tc_enable),
      .cfg_age    (cfg_tc_age),
      .flush      (tc_flush),
      .pf_desc    ({pf_desc[1][`TM_DESC_DEC_W-1:0], pf_desc[0][`TM_DESC_DEC_W-1:0]}),
      .pf_load    ({dr_load1, dr_load0}),
      .load_desc  (dr_data[`TM_DESC_DEC_W-1:0]),
      .sel_pf     (sel_pf),
      .sp_orphan  (sp_orphan),
      .pf_orphan_end(pf_orphan_end),
      .pf_orphan_run(pf_orphan_run),
      .sp_fields  (sp_tc),
      .byp_desc   (byp_cur_desc[`TM_DESC_DEC_W-1:0]),
      .byp_orphan (byp_orphan),
      .byp_fields (byp_tc),
      .loc_tag    (loc_tag),
      .loc_ts_req (loc_ts_req),
      .loc_edit   (loc_edit),
      .loc_desc   (loc_desc),
      .go_pf      (go_pf),
      .go_byp     (go_byp || chain_now),
      .go_loc     (go_loc),
      .go_orphan  (go_orphan),
      .frame_end  (tc_end),
      .end_status ((src_reg == SRC_BUF) ? end_now[E_STAT+:`TM_STAT_W] : b_status),
      .fill_valid (tc_fill_valid),
      .fill_idx   (tc_fill_idx),
      .fill_delta (tc_fill_delta),
      .rd_valid   (tc_rd_valid),
      .rd_idx     (tc_rd_idx),
      .rd_delta   (tc_rd_delta),
      .ev_orphan  (ev_orphan),
      .ev_replace (ev_replace)
  );

  // ---------------------------------------------------------------------------
  // Sequential state
  // ---------------------------------------------------------------------------
  // The deficit round robin charge is formed from its own prefetch register,
  // with the end information as registered. An end found in the commit cycle
  // itself is not used, and the frame is charged its LEN or MAX_LEN.
  wire [`TM_LEN_W-1:0] drr_desc_len = pf_desc[1][`TM_DESC_LEN];
  wire [13:0] drr_len = pf_end_ok[1] ? {2'b00, pf_end[1][E_LEN+:12]} :
                        (drr_desc_len != 0) ? drr_desc_len : cfg_max_len;
  reg [`TM_DESC_W-1:0] next_desc_reg;
  reg [159:0] next_meta_reg;

  // release queue
  tm_egress_relq u_relq (
      .clk        (clk),
      .rst        (rst),
      .end_valid  (frame_end && (src_reg == SRC_BUF || src_reg == SRC_DROP_BUF)),
      .end_head   (cur_head_reg),
      .end_tail   (end_now[E_TAIL+:CW]),
      .end_ncells (ncells_now),
      .end_class  (cur_cls_reg),
      .end_charge (cur_charge_reg),
      .disc_valid (go_discard),
      .disc_head  (pf_head[sel_pf]),
      .disc_tail  (sp_end[E_TAIL+:CW]),
      .disc_ncells(sp_end[E_NCELL+:7]),
      .disc_class (pf_cls[sel_pf]),
      .disc_charge(sp_desc[FD_W-1-:7]),
      .count      (rq_count),
      .rel_valid  (rel_valid),
      .rel_head   (rel_head),
      .rel_tail   (rel_tail),
      .rel_ncells (rel_ncells),
      .rel_class  (rel_class),
      .rel_charge (rel_charge),
      .rel_ready  (rel_ready)
  );

  // The class is registered in every cycle and the event decoded behind it,
  // which keeps the discard off more than one further load.
  reg       flush_drop_reg;
  reg [2:0] flush_cls_reg;
  assign ev_flush_drop = flush_drop_reg ? ({{(NC - 1){1'b0}}, 1'b1} << flush_cls_reg) : {NC{1'b0}};

  integer j;
  always @(posedge clk) begin
    if (rst) begin
      src_reg       <= SRC_IDLE;
      m_valid       <= 1'b0;
      rd_busy_reg   <= 1'b0;
      dr_busy_reg   <= 1'b0;
      er_busy_reg   <= 1'b0;
      sq_have_reg   <= 1'b0;
      sq_wait_reg   <= 1'b0;
      sq_lock_reg   <= 1'b0;
      sq_head_reg   <= {CW{1'b0}};
      drr_cls_reg   <= 3'd0;
      byp_ready     <= 1'b0;
      chain_reg     <= 1'b0;
      gap_open_reg  <= 1'b0;
      gap_cnt_reg   <= 4'd0;
      gap_short_reg <= 1'b1;
      cur_valid_reg <= 1'b0;
      nxt_ok_reg    <= 1'b0;
      end_known_reg <= 1'b0;
      cur_found_reg <= 1'b0;
      hold_who_reg  <= 1'b0;
      hold_rd_valid_reg <= 1'b0;
      for (j = 0; j < 2; j = j + 1) pf_valid[j] <= 1'b0;
      for (j = 0; j < 2; j = j + 1) pf_hold_ok[j] <= 1'b0;
      for (j = 0; j < NC; j = j + 1) deficit_reg[j] <= 18'sd0;
      flush_drop_reg <= 1'b0;
    end else begin
      // tail drops of the mode-change flush
      flush_drop_reg <= go_discard && sp_flush_drop;
      flush_cls_reg  <= pf_cls[sel_pf];

      // hold state reads
      hold_who_reg      <= !hold_who_reg;
      hold_rd_valid_reg <= pf_valid[hold_who_reg];
      hold_rd_who_reg   <= hold_who_reg;
      hold_rd_head_reg  <= pf_head[hold_who_reg];
      if (hold_rd_valid_reg && pf_valid[hold_rd_who_reg] && pf_head[hold_rd_who_reg] == hold_rd_head_reg) begin
        pf_hold_ok[hold_rd_who_reg]   <= 1'b1;
        pf_hold_wait[hold_rd_who_reg] <= hold_wait;
        pf_hold_drop[hold_rd_who_reg] <= hold_drop;
      end

      // prefetch targets
      if (pf_valid[0] && (strict_busy == 0 || pf_cls[0] != best_strict) && !(sq_lock_reg && !sq_lock_pf_reg))
        pf_valid[0] <= 1'b0;
      else if (!pf_valid[0] && strict_busy != 0 && q_head_valid[best_strict]) begin
        pf_valid[0]   <= 1'b1;
        pf_cls[0]     <= best_strict;
        pf_head[0]    <= q_head[best_strict*CW+:CW];
        pf_desc_ok[0] <= 1'b0;
        pf_end_ok[0]  <= 1'b0;
        pf_cell_ok[0] <= 1'b0;
        pf_hold_ok[0] <= 1'b0;
      end

      if (pf_valid[1] && !drr_busy[pf_cls[1]] && !(sq_lock_reg && sq_lock_pf_reg)) pf_valid[1] <= 1'b0;
      else if (!pf_valid[1] && drr_busy != 0) begin
        if (drr_cur_ok) begin
          if (q_head_valid[drr_cls_reg]) begin
            pf_valid[1]   <= 1'b1;
            pf_cls[1]     <= drr_cls_reg;
            pf_head[1]    <= q_head[drr_cls_reg*CW+:CW];
            pf_desc_ok[1] <= 1'b0;
            pf_end_ok[1]  <= 1'b0;
            pf_cell_ok[1] <= 1'b0;
            pf_hold_ok[1] <= 1'b0;
          end
        end else if (drr_found) begin
          drr_cls_reg <= drr_step;
          deficit_reg[drr_step] <= drr_refill;
          if (drr_refill_go) begin
            pf_valid[1]   <= 1'b1;
            pf_cls[1]     <= drr_step;
            pf_head[1]    <= q_head[drr_step*CW+:CW];
            pf_desc_ok[1] <= 1'b0;
            pf_end_ok[1]  <= 1'b0;
            pf_cell_ok[1] <= 1'b0;
            pf_hold_ok[1] <= 1'b0;
          end
        end
      end
      for (j = 0; j < NC; j = j + 1) begin
        if (!drr_busy[j]) deficit_reg[j] <= 18'sd0;
      end

      // end information of live frames
      for (j = 0; j < 2; j = j + 1) begin
        if (pf_valid[j] && !pf_end_ok[j] && pf_found[j] && pf_done[j]) begin
          pf_end_ok[j] <= 1'b1;
          pf_end[j]    <= pf_info[j];
        end
      end

      // descriptor reads
      if (dr_req && dr_gnt) begin
        dr_busy_reg <= 1'b1;
        dr_who_reg  <= !dr_want0;
        dr_for_reg  <= dr_head;
      end
      if (dr_ack) dr_busy_reg <= 1'b0;
      if (dr_load0 || dr_load1) begin
        pf_desc_ok[dr_who_reg] <= 1'b1;
        pf_desc[dr_who_reg]    <= dr_data;
      end
      if (er_req && er_gnt) begin
        er_busy_reg <= 1'b1;
        er_who_reg  <= !er_want0;
        er_for_reg  <= er_head;
      end
      if (er_ack) begin
        er_busy_reg <= 1'b0;
        if (pf_valid[er_who_reg] && pf_head[er_who_reg] == er_for_reg) begin
          pf_end_ok[er_who_reg] <= 1'b1;
          pf_end[er_who_reg]    <= er_data;
        end
      end

      // cell reads
      rd_busy_reg <= r_en;
      rd_who_reg  <= rd_who;
      rd_head_reg <= r_addr;
      if (rd_busy_reg) begin
        if (rd_who_reg == RD_NXT) begin
          nxt_ok_reg   <= 1'b1;
          nxt_buf_reg  <= r_data;
          nxt_next_reg <= r_next;
        end else begin
          j = (rd_who_reg == RD_PF1) ? 1 : 0;
          if (pf_valid[j] && pf_head[j] == rd_head_reg) begin
            pf_cell_ok[j] <= 1'b1;
            pf_cell[j]    <= r_data;
            pf_next[j]    <= r_next;
          end
        end
      end

      // sequence number
      if (want_seq && !sq_wait_reg) begin
        sq_lock_reg    <= 1'b1;
        sq_lock_pf_reg <= sel_pf;
        sq_wait_reg <= 1'b1;
        sq_have_reg <= 1'b0;
        sq_head_reg <= pf_head[sel_pf];
      end
      // A grant that finds the lock gone belongs to a frame discarded while
      // its number was drawn, so the number is left unused.
      if (sq_gnt) begin
        sq_wait_reg <= 1'b0;
        sq_have_reg <= sq_lock_reg;
        seq_reg     <= sq_num;
      end

      // record match for the next cycle
      if (go_pf) begin
        cur_found_reg   <= pf_found[sel_pf];
        cur_written_reg <= pf_written[sel_pf];
      end else begin
        cur_found_reg   <= cur_found;
        cur_written_reg <= cur_written;
      end

      // End information of the current frame. That of the prefetched frame is
      // loaded whenever the egress could commit to it, which keeps the commit
      // off the load enable. Outside a buffer frame the register is not read.
      if ((src_reg == SRC_BUF || src_reg == SRC_DROP_BUF) && !end_known_reg && cur_found && cur_done) begin
        end_known_reg <= 1'b1;
        end_reg       <= cur_info;
      end
      if (src_reg == SRC_IDLE || frame_end) begin
        end_known_reg <= sp_end_ok;
        end_reg       <= sp_end;
      end

      // current buffer frame streaming
      if (take_buf) begin
        bytes_reg <= bytes_reg + (buf_last ? remain : 12'd4);
        cur_w_reg <= cur_w_reg + 1'b1;
        if (cur_w_reg == 4'd15 && !buf_last) begin
          cur_valid_reg <= nxt_ok_reg;
          if (nxt_ok_reg) begin
            cur_k_reg  <= next_k;
            nxt_ok_reg <= 1'b0;
          end
        end
      end else if (src_reg == SRC_BUF && !cur_valid_reg && nxt_ok_reg) begin
        cur_valid_reg <= 1'b1;
        cur_k_reg     <= next_k;
        cur_w_reg     <= 4'd0;
        nxt_ok_reg    <= 1'b0;
      end

      // The next cell is loaded without the end test of the current frame,
      // which keeps the record match off the 512-bit load enable. A load at
      // the last word of a frame is never used.
      if (src_reg == SRC_BUF && nxt_ok_reg && (!cur_valid_reg || (ld && cur_w_reg == 4'd15))) begin
        cur_buf_reg  <= nxt_buf_reg;
        cur_next_reg <= nxt_next_reg;
      end

      // The first cell of the prefetched frame is loaded whenever the egress
      // could commit to a buffered frame, which keeps the commit, and the
      // local frame's inputs behind it, off the 512-bit load enable.
      if (src_reg != SRC_BUF || (take_buf && buf_last)) cur_buf_reg <= sp_cell;

      // output register
      if (ld) begin
        m_valid <= take_buf || take_byp || take_loc || go_first;
        if (go_first) begin
          m_data   <= sp_cell[5*32+:32];
          m_keep   <= 4'hF;
          m_eof    <= 1'b0;
          m_status <= {`TM_STAT_W{1'b0}};
        end else if (take_buf) begin
          m_data   <= buf_word;
          m_keep   <= buf_keep;
          m_eof    <= buf_last;
          m_status <= buf_last ? end_now[E_STAT+:`TM_STAT_W] : {`TM_STAT_W{1'b0}};
        end else if (take_byp) begin
          m_data   <= b_data;
          m_keep   <= b_keep;
          m_eof    <= b_eof;
          m_status <= b_eof ? b_status : {`TM_STAT_W{1'b0}};
        end else begin
          m_data   <= loc_data;
          m_keep   <= loc_keep;
          m_eof    <= loc_eof;
          m_status <= {`TM_STAT_W{1'b0}};
        end
        m_sof <= first_now || go_first;
        if (go_first) begin
          m_desc <= out_desc;
          m_ts   <= sp_cell[`TM_TIME_W-1:0];
          m_raw  <= sp_cell[159:`TM_TIME_W];
        end
        if (take_buf || take_byp || take_loc) begin
          first_reg <= 1'b0;
          if (go_byp) begin
            m_desc <= byp_out_desc;
            m_ts   <= byp_meta[`TM_TIME_W-1:0];
            m_raw  <= byp_meta[159:`TM_TIME_W];
          end else if (first_reg) begin
            m_desc <= next_desc_reg;
            m_ts   <= next_meta_reg[`TM_TIME_W-1:0];
            m_raw  <= next_meta_reg[159:`TM_TIME_W];
          end
        end
      end

      if (frame_end || loc_gone) src_reg <= SRC_IDLE;

      // The timestamps of the prefetched frame are loaded at every commit
      // point, which keeps the commit decision off the 160-bit load enable.
      // A bypass or local commit overwrites them below.
      if (commit_point) next_meta_reg <= sp_cell[159:0];

      // commits
      if (go_byp) begin
        src_reg       <= byp_orphan ? SRC_DROP_BYP : (take_byp && b_eof) ? SRC_IDLE : SRC_BYP;
        first_reg     <= !take_byp;
        next_desc_reg <= byp_out_desc;
        next_meta_reg <= byp_meta;
      end else if (go_loc) begin
        src_reg       <= SRC_LOC;
        first_reg     <= 1'b1;
        next_desc_reg <= loc_desc;
        next_meta_reg <= 160'd0;
      end else if (go_pf || go_discard || go_drop) begin
        pf_valid[sel_pf] <= 1'b0;
        if (sel_pf && go_pf)
          deficit_reg[pf_cls[1]] <= deficit_reg[pf_cls[1]] - $signed({4'd0, drr_len});
        if (sp_seq) begin
          sq_have_reg <= 1'b0;
          sq_lock_reg <= 1'b0;
        end
      end
      if (go_drop) begin
        src_reg        <= SRC_DROP_BUF;
        cur_head_reg   <= pf_head[sel_pf];
        cur_cls_reg    <= pf_cls[sel_pf];
        cur_charge_reg <= sp_desc[FD_W-1-:7];
      end
      if (go_pf) begin
        src_reg        <= SRC_BUF;
        first_reg      <= 1'b1;
        next_desc_reg  <= out_desc;
        cur_head_reg   <= pf_head[sel_pf];
        cur_cls_reg    <= pf_cls[sel_pf];
        cur_charge_reg <= sp_desc[FD_W-1-:7];
        cur_valid_reg  <= 1'b1;
        cur_next_reg   <= pf_next[sel_pf];
        cur_w_reg      <= 4'd5;
        cur_k_reg      <= 7'd0;
        nxt_ok_reg     <= 1'b0;
        bytes_reg      <= 12'd0;
      end
      if (go_first) begin
        cur_w_reg <= 4'd6;
        bytes_reg <= 12'd4;
        first_reg <= 1'b0;
      end

      // bypass chain
      if (chain_go) begin
        chain_reg      <= 1'b1;
        chain_desc_reg <= byp_desc;
        chain_meta_reg <= byp_meta;
      end
      if (chain_now) begin
        chain_reg     <= 1'b0;
        src_reg       <= byp_orphan ? SRC_DROP_BYP : SRC_BYP;
        first_reg     <= 1'b1;
        next_desc_reg <= byp_out_desc;
        next_meta_reg <= byp_cur_meta;
      end

      // The chained frame is committed before the MAC shows its gap, so the
      // egress chains only while the MAC's last gap fitted in the head FIFO.
      if (m_valid && m_ready && m_eof) begin
        gap_open_reg <= 1'b1;
        gap_cnt_reg  <= 4'd0;
      end else if (gap_open_reg) begin
        if (m_ready) begin
          gap_open_reg  <= 1'b0;
          gap_short_reg <= (gap_cnt_reg <= GAP_MAX);
        end else if (gap_cnt_reg != 4'hF) gap_cnt_reg <= gap_cnt_reg + 1'b1;
      end

      // An idle egress whose MAC holds a longer gap takes no bypass either, and
      // no frame is bypassed during a flush, so that it is queued and flushed.
      byp_ready <= RING && !flush && !go_pf && !go_loc && !byp_due && q_empty && !pf_valid[0] && !pf_valid[1] &&
                   !loc_valid && (src_reg == SRC_BYP ? gap_short_reg : (src_reg == SRC_IDLE && mac_ok));
    end
  end

  assign deq_valid = deq_at[beat_end];
  assign idle      = (src_reg == SRC_IDLE) && !m_valid;
  assign deq_class = pf_cls[sel_pf];


endmodule
