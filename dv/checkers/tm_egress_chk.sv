// =============================================================================
// tm_egress_chk.sv : assertions for tm_egress
// =============================================================================
`include "tm_defs.vh"

module tm_egress_chk #(
    parameter EG = 0
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  m_valid,
    input wire                  m_ready,
    input wire [`TM_DATA_W-1:0] m_data,
    input wire                  m_sof,
    input wire                  m_eof,
    input wire [           2:0] rq_count,
    input wire                  rel_valid,
    input wire                  rel_ready,
    input wire                  deq_valid,
    input wire                  q_busy,
    input wire                  b_pop,
    input wire                  b_valid,
    input wire                  loc_valid,
    input wire                  loc_ready,
    input wire                  loc_eof,
    input wire [ `TM_LEN_W-1:0] cfg_max_len,
    input wire [           2:0] deq_class,
    input wire                  top_ready,
    input wire                  top_queued,
    input wire                  seq_lock,
    input wire                  seq_have,
    input wire                  loc_sof,
    input wire                  other_beat,
    input wire                  byp_go,
    input wire                  byp_start,
    input wire                  loc_first_wait,
    input wire                  gap_short
);

  localparam RING = (EG < 2);

  reg open_reg;
  reg loc_open_reg;
  always @(posedge clk) begin
    if (rst) begin
      open_reg     <= 1'b0;
      loc_open_reg <= 1'b0;
    end else begin
      if (m_valid && m_ready) open_reg <= !m_eof;
      if (loc_valid && loc_ready) loc_open_reg <= !loc_eof;
    end
  end

  // ---------------------------------------------------------------------------
  // Egress stream
  // ---------------------------------------------------------------------------
  // an open frame on a ring egress must have its next beat whenever the MAC is ready
  a_no_underrun :
  assert property (@(posedge clk) disable iff (rst) RING && open_reg && m_ready |-> m_valid)
  else $error("tm_egress_chk: ring egress %0d underran inside a frame", EG);

  a_hold_beat :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("tm_egress_chk: egress %0d beat changed under backpressure", EG);

  a_sof_at_start :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> (m_sof == !open_reg))
  else $error("tm_egress_chk: egress %0d start flag out of place", EG);

  // ---------------------------------------------------------------------------
  // Internal handshakes
  // ---------------------------------------------------------------------------
  a_release_room :
  assert property (@(posedge clk) disable iff (rst) rq_count <= 3'd4)
  else $error("tm_egress_chk: release FIFO overflow at egress %0d", EG);

  a_release_hold :
  assert property (@(posedge clk) disable iff (rst) rel_valid && !rel_ready |=> rel_valid)
  else $error("tm_egress_chk: release withdrawn at egress %0d", EG);

  a_deq_not_busy :
  assert property (@(posedge clk) disable iff (rst) deq_valid |-> !q_busy)
  else $error("tm_egress_chk: dequeue while the queue fetches at egress %0d", EG);

  a_bypass_pop :
  assert property (@(posedge clk) disable iff (rst) b_pop |-> b_valid)
  else $error("tm_egress_chk: bypass pop without data at egress %0d", EG);

  // ---------------------------------------------------------------------------
  // A complete top-class frame at the head of a strict class 7 is committed
  // within one maximum frame and 24 cycles in which the consumer takes beats
  // ---------------------------------------------------------------------------
  // MAX_LEN can be lowered under traffic while a frame stored under a larger
  // value is still queued, so the bound takes the largest value since reset.
  reg  [`TM_LEN_W-1:0] max_len_seen;
  always @(posedge clk) begin
    if (rst || cfg_max_len > max_len_seen) max_len_seen <= cfg_max_len;
  end

  reg  [`TM_LEN_W-1:0] top_wait_reg;
  wire [`TM_LEN_W-1:0] top_bound = (max_len_seen >> 2) + 14'd25;
  always @(posedge clk) begin
    if (rst || !top_ready || (deq_valid && deq_class == 3'd7)) top_wait_reg <= {`TM_LEN_W{1'b0}};
    else if (m_ready || !m_valid) top_wait_reg <= top_wait_reg + 1'b1;
  end

  a_top_class_starts :
  assert property (@(posedge clk) disable iff (rst) !RING || top_wait_reg <= top_bound)
  else $error("tm_egress_chk: top-class frame waited %0d cycles at egress %0d", top_wait_reg, EG);

  // No lower frame is committed or discarded while the top class waits, so a
  // top-class frame queued before a commit is never passed. A frame whose
  // sequence number was asked for counts as committed at the request, which
  // a lower class only makes while no top-class frame is queued.
  // a drawn number is held only for the locked candidate, never for a frame
  // discarded while the number was drawn
  a_seq_number_locked :
  assert property (@(posedge clk) disable iff (rst) seq_have |-> seq_lock)
  else $error("tm_egress_chk: sequence number held without a locked candidate at egress %0d", EG);

  a_top_class_holds_commit :
  assert property (@(posedge clk) disable iff (rst) RING && top_queued && deq_valid && !seq_lock |->
                   deq_class == 3'd7)
  else
    $error(
        "tm_egress_chk: class %0d committed past a queued top-class frame at egress %0d",
        deq_class,
        EG
    );

  // ---------------------------------------------------------------------------
  // A local frame start waits at most 2 cycles besides the beats of other
  // frames while no top-class frame is queued. Besides the frame in progress,
  // only one bypassed frame may pass it, granted in the first two cycles of
  // the wait. A chaining egress starts that frame at the last beat of the
  // one it sends, which can fall in any later cycle of the wait.
  // ---------------------------------------------------------------------------
  wire loc_due = RING && loc_valid && loc_sof && !loc_ready;
  reg [`TM_LEN_W-1:0] loc_wait_reg;
  reg [1:0] loc_age_reg;
  reg loc_passed_reg;
  always @(posedge clk) begin
    if (rst || !loc_due || top_queued) loc_wait_reg <= {`TM_LEN_W{1'b0}};
    else if (!other_beat && (m_ready || !m_valid)) loc_wait_reg <= loc_wait_reg + 1'b1;
    if (rst || !loc_due) loc_age_reg <= 2'd0;
    else if (loc_age_reg != 2'd3) loc_age_reg <= loc_age_reg + 2'd1;
    if (rst || !loc_due) loc_passed_reg <= 1'b0;
    else if (byp_start) loc_passed_reg <= 1'b1;
  end

  a_local_starts :
  assert property (@(posedge clk) disable iff (rst) loc_wait_reg <= 2)
  else $error("tm_egress_chk: local frame waited %0d cycles at egress %0d", loc_wait_reg, EG);

  a_local_not_passed :
  assert property (@(posedge clk) disable iff (rst) loc_due && !top_queued |-> !deq_valid)
  else $error("tm_egress_chk: class %0d committed past a local frame at egress %0d", deq_class, EG);

  a_local_bypass_window :
  assert property (@(posedge clk) disable iff (rst) loc_due && byp_go |-> loc_age_reg <= 2'd1)
  else $error("tm_egress_chk: bypass granted past a waiting local frame at egress %0d", EG);

  a_local_one_bypass :
  assert property (@(posedge clk) disable iff (rst) loc_due && byp_start |-> !loc_passed_reg)
  else $error("tm_egress_chk: second bypassed frame started past a local frame at egress %0d", EG);

  // local frames must keep a beat ready once started, or the ring would underrun
  a_local_steady :
  assert property (@(posedge clk) disable iff (rst) RING && loc_open_reg |-> loc_valid)
  else $error("tm_egress_chk: local frame paused at egress %0d", EG);

  // a local frame committed to waits for its first beat only while the MAC
  // holds the egress, or for the one cycle in which a withdrawal is seen
  reg [2:0] first_wait_reg;
  always @(posedge clk) begin
    if (rst || !loc_first_wait) first_wait_reg <= 3'd0;
    else if ((m_ready || !m_valid) && first_wait_reg != 3'd7)
      first_wait_reg <= first_wait_reg + 1'b1;
  end

  a_local_first_beat_bound :
  assert property (@(posedge clk) disable iff (rst) first_wait_reg <= 3'd2)
  else
    $error(
        "tm_egress_chk: egress %0d waited %0d cycles for a local first beat", EG, first_wait_reg
    );

  // A ring egress refuses a chain only after its MAC has shown a gap of more
  // than 9 cycles, never for want of a gap seen since reset.
  reg [3:0] gap_seen_reg;
  reg       gap_open_reg;
  reg       long_gap_reg;
  always @(posedge clk) begin
    if (rst) begin
      gap_open_reg <= 1'b0;
      gap_seen_reg <= 4'd0;
      long_gap_reg <= 1'b0;
    end else if (m_valid && m_ready && m_eof) begin
      gap_open_reg <= 1'b1;
      gap_seen_reg <= 4'd0;
    end else if (gap_open_reg) begin
      if (m_ready) begin
        gap_open_reg <= 1'b0;
        long_gap_reg <= (gap_seen_reg > 4'd8);
      end else if (gap_seen_reg != 4'hF) gap_seen_reg <= gap_seen_reg + 1'b1;
    end
  end

  a_chain_gap_evidence :
  assert property (@(posedge clk) disable iff (rst) RING |-> gap_short == !long_gap_reg)
  else $error("tm_egress_chk: egress %0d chain flag against the MAC gap seen", EG);

endmodule

bind tm_egress tm_egress_chk #(
    .EG(EG)
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_sof         (m_sof),
    .m_eof         (m_eof),
    .rq_count      (rq_count),
    .rel_valid     (rel_valid),
    .rel_ready     (rel_ready),
    .deq_valid     (deq_valid),
    .q_busy        (q_busy),
    .b_pop         (b_pop),
    .b_valid       (b_valid),
    .loc_valid     (loc_valid),
    .loc_ready     (loc_ready),
    .loc_eof       (loc_eof),
    .cfg_max_len   (cfg_max_len),
    .deq_class     (deq_class),
    .top_ready     (u_class.strict_set[7] && pf_valid[0] && pf_cls[0] == 3'd7 && pf_end_now_ok[0]),
    .top_queued    (strict_busy[7]),
    .seq_lock      (sq_lock_reg),
    .seq_have      (sq_have_reg),
    .loc_sof       (loc_sof),
    .other_beat    (take_buf || take_byp || go_first),
    .byp_go        (byp_go),
    .byp_start     (go_byp || chain_now),
    .loc_first_wait(src_reg == SRC_LOC && first_reg),
    .gap_short     (gap_short_reg)
);
