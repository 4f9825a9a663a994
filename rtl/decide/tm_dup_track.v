// =============================================================================
// tm_dup_track.v : in-flight frames, commit queue, settlements, suppression
// =============================================================================
`include "tm_defs.vh"

module tm_dup_track (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_suppress_age,

    // table sweep restarted: nothing looked up so far is committed
    input wire flush,

    // LOOKUP issue
    input  wire                          lk_issue,
    input  wire [        `TM_PORT_W-1:0] lk_port,
    input  wire                          lk_final,
    input  wire [       `TM_NREQ*48-1:0] lk_src,
    input  wire [       `TM_NREQ*16-1:0] lk_seq,
    output wire [`TM_NREQ*`TM_GEN_W-1:0] gen,
    output wire                          il_busy,

    // fates
    input wire [`TM_NREQ-1:0] fate_valid,
    input wire [`TM_NREQ-1:0] fate_ok,

    // a ring LOOKUP judged stale in stage 3
    input wire                  stale_mark,
    input wire [`TM_PORT_W-1:0] stale_port,
    input wire [ `TM_GEN_W-1:0] stale_gen,

    // COMMIT queue head
    output wire                  commit_req,
    output wire [`TM_PORT_W-1:0] commit_port,
    output wire [          47:0] commit_src,
    output wire [          15:0] commit_seq,
    output wire                  commit_void,
    input  wire                  commit_issue,

    // deferred interlink frames: load from stage 3, record writes
    input  wire                  il_defer,
    input  wire [          47:0] il_src,
    input  wire [          15:0] il_seq,
    input  wire [ `TM_GEN_W-1:0] il_gen,
    input  wire [           1:0] il_mask,
    input  wire                  il_taken,
    output wire                  record_req,
    output wire [          47:0] record_src,
    output wire [          15:0] record_seq,
    input  wire                  record_issue,

    // compare of a LOOKUP in stage 2 against the interlink frames held
    input  wire [          47:0] held_src,
    input  wire [          15:0] held_seq,
    output wire                  held_hit,

    // compare of a LOOKUP against the other requesters
    input  wire [`TM_PORT_W-1:0] cmp_port,
    input  wire [          47:0] cmp_src,
    input  wire [          15:0] cmp_seq,
    output wire [           1:0] cmp_wmask,
    output reg  [`TM_PORT_W-1:0] cmp_wport,
    output reg  [ `TM_GEN_W-1:0] cmp_wgen,
    output wire                  cmp_good,
    output wire                  cmp_supp,

    // settlement broadcast
    output reg                  settle_valid,
    output reg [`TM_PORT_W-1:0] settle_port,
    output reg [ `TM_GEN_W-1:0] settle_gen,
    output reg                  settle_ok
);

  localparam NREQ = `TM_NREQ;
  localparam GEN_W = `TM_GEN_W;
  localparam QUEUE = 4;
  localparam SUPP = 8;
  localparam TIME_W = 27;
  localparam DEFER = `TM_IL_DEFER;
  localparam SLOT_W = $clog2(DEFER);

  integer             p;
  integer             i;

  // ---------------------------------------------------------------------------
  // In-flight and committing registers
  // ---------------------------------------------------------------------------
  // A LOOKUP that is final when it asks (the interlink's, and DANP's) never
  // holds an in-flight register. A frame judged stale (or looked up before a
  // sweep) stays in flight for its settlement, but is never waited on or
  // committed.
  reg     [ NREQ-1:0] pend_valid_reg;
  reg     [ NREQ-1:0] pend_stale_reg;
  reg     [     47:0] pend_src_reg                       [0:NREQ-1];
  reg     [     15:0] pend_seq_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] pend_gen_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] gen_reg                            [0:NREQ-1];
  reg     [ NREQ-1:0] good_valid_reg;
  reg     [ NREQ-1:0] good_void_reg;
  reg     [     47:0] good_src_reg                       [0:NREQ-1];
  reg     [     15:0] good_seq_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] good_gen_reg                       [0:NREQ-1];

  reg     [GEN_W-1:0] il_gen_next;
  wire    [ NREQ-1:0] fate = fate_valid & pend_valid_reg;
  wire    [ NREQ-1:0] pend_stale;
  wire    [ NREQ-1:0] good_void;
  wire    [ NREQ-1:0] keep = fate & fate_ok & ~pend_stale;

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_stale
      assign pend_stale[g] = pend_stale_reg[g] ||
          (stale_mark && stale_port == g && pend_gen_reg[g] == stale_gen);
      assign good_void[g] = good_void_reg[g] ||
          (stale_mark && stale_port == g && good_gen_reg[g] == stale_gen);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= {NREQ{1'b0}};
      pend_stale_reg <= {NREQ{1'b0}};
      good_valid_reg <= {NREQ{1'b0}};
      good_void_reg  <= {NREQ{1'b0}};
      for (p = 0; p < NREQ; p = p + 1) gen_reg[p] <= {GEN_W{1'b0}};
    end else begin
      pend_stale_reg <= pend_stale | {NREQ{flush}};
      good_void_reg  <= good_void;
      for (p = 0; p < NREQ; p = p + 1) begin
        if (fate[p]) begin
          pend_valid_reg[p] <= 1'b0;
          if (keep[p]) begin
            good_valid_reg[p] <= 1'b1;
            good_void_reg[p]  <= 1'b0;
          end
        end
        if (lk_issue && lk_port == p[1:0]) begin
          pend_valid_reg[p] <= !lk_final;
          pend_stale_reg[p] <= 1'b0;
          gen_reg[p]        <= (p[1:0] == `TM_PORT_IL) ? il_gen_next : gen_reg[p] + 1'b1;
        end
      end
      for (p = 0; p < NREQ; p = p + 1) begin
        if (commit_issue && commit_port == p[1:0]) good_valid_reg[p] <= 1'b0;
      end
      if (flush) good_valid_reg <= {NREQ{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NREQ; p = p + 1) begin
      if (keep[p]) begin
        good_src_reg[p] <= pend_src_reg[p];
        good_seq_reg[p] <= pend_seq_reg[p];
        good_gen_reg[p] <= pend_gen_reg[p];
      end
      if (lk_issue && lk_port == p[1:0]) begin
        pend_src_reg[p] <= lk_src[48*p+:48];
        pend_seq_reg[p] <= lk_seq[16*p+:16];
        pend_gen_reg[p] <= gen_reg[p];
      end
    end
  end

  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_gen
      assign gen[g*GEN_W+:GEN_W] = gen_reg[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // COMMIT queue in fate order
  // ---------------------------------------------------------------------------
  reg [2*QUEUE-1:0] queue_reg;
  reg [        2:0] count_reg;
  reg [2*QUEUE-1:0] queue_next;
  reg [        2:0] count_next;

  always @(*) begin
    queue_next = queue_reg;
    count_next = count_reg;
    if (commit_issue) begin
      queue_next = {2'b00, queue_reg[2*QUEUE-1:2]};
      count_next = count_reg - 3'd1;
    end
    for (p = 0; p < NREQ; p = p + 1) begin
      if (keep[p]) begin
        queue_next[2*count_next[1:0]+:2] = p[1:0];
        count_next = count_next + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      queue_reg <= {2 * QUEUE{1'b0}};
      count_reg <= 3'd0;
    end else begin
      queue_reg <= queue_next;
      count_reg <= count_next;
    end
  end

  assign commit_req  = count_reg != 3'd0;
  assign commit_port = queue_reg[1:0];
  reg [47:0] head_src;
  reg [15:0] head_seq;

  always @(*) begin
    head_src = good_src_reg[0];
    head_seq = good_seq_reg[0];
    for (p = 1; p < NREQ; p = p + 1) begin
      if (commit_port == p[1:0]) begin
        head_src = good_src_reg[p];
        head_seq = good_seq_reg[p];
      end
    end
  end

  assign commit_src  = head_src;
  assign commit_seq  = head_seq;
  assign commit_void = good_void[commit_port];

  // ---------------------------------------------------------------------------
  // Interlink LOOKUPs in stages 1 to 3
  // ---------------------------------------------------------------------------
  // A LOOKUP issued before a sweep may still defer after it, so it carries the
  // sweep to its deferral.
  reg [2:0] fly_reg;
  reg [2:0] fly_swept_reg;
  reg [GEN_W-1:0] fly_gen_reg[0:2];

  always @(posedge clk) begin
    if (rst) fly_reg <= 3'b000;
    else fly_reg <= {fly_reg[1:0], lk_issue && lk_port == `TM_PORT_IL};
  end

  always @(posedge clk) begin
    fly_swept_reg  <= {fly_swept_reg[1:0], 1'b0} | {3{flush}};
    fly_gen_reg[0] <= gen_reg[`TM_PORT_IL];
    fly_gen_reg[1] <= fly_gen_reg[0];
    fly_gen_reg[2] <= fly_gen_reg[1];
  end

  // ---------------------------------------------------------------------------
  // Deferred interlink frames
  // ---------------------------------------------------------------------------
  // Each frame waits for every ring copy that was in flight at its compare.
  // The first good one takes the number and the frame is dropped. When all
  // have failed, it is sent, and once its settlement is out it is recorded on
  // both paths through the interlink side's place. A slot holds the frame from
  // its DEFER until it is dropped or recorded.
  reg  [DEFER-1:0] slot_valid_reg;
  reg  [DEFER-1:0] slot_wait_reg;
  reg  [DEFER-1:0] slot_due_reg;
  reg  [DEFER-1:0] slot_norec_reg;
  reg  [DEFER-1:0] slot_taken_reg;
  reg  [DEFER-1:0] slot_dropped_reg;
  reg  [      1:0] slot_mask_reg [0:DEFER-1];
  reg  [     47:0] slot_src_reg  [0:DEFER-1];
  reg  [     15:0] slot_seq_reg  [0:DEFER-1];
  reg  [GEN_W-1:0] slot_gen_reg  [0:DEFER-1];

  wire [      1:0] ring_fate = fate[1:0];
  wire [      1:0] ring_good = fate[1:0] & fate_ok[1:0];
  reg  [DEFER-1:0] done;
  reg  [DEFER-1:0] free;
  reg  [SLOT_W-1:0] load_slot;

  always @(*) begin
    load_slot = {SLOT_W{1'b0}};
    for (i = DEFER - 1; i >= 0; i = i - 1) begin
      done[i] = slot_wait_reg[i] && (slot_taken_reg[i] || slot_mask_reg[i] == 2'b00);
      free[i] = !slot_valid_reg[i];
      if (free[i]) load_slot = i[SLOT_W-1:0];
    end
  end

  // settlement broadcast picks: ring ports first, then the lowest due slot
  reg  [NREQ-2:0] ring_send;
  reg  [DEFER-1:0] slot_send;
  reg  [NREQ-2:0] due_reg;

  always @(*) begin
    ring_send = {(NREQ - 1) {1'b0}};
    slot_send = {DEFER{1'b0}};
    for (p = NREQ - 2; p >= 0; p = p - 1) begin
      if (due_reg[p]) begin
        ring_send    = {(NREQ - 1) {1'b0}};
        ring_send[p] = 1'b1;
      end
    end
    for (i = DEFER - 1; i >= 0; i = i - 1) begin
      if (slot_due_reg[i] && ring_send == {(NREQ - 1) {1'b0}}) begin
        slot_send    = {DEFER{1'b0}};
        slot_send[i] = 1'b1;
      end
    end
  end

  // record writes in settlement order
  reg  [SLOT_W-1:0] rec_fifo_reg[0:DEFER-1];
  reg  [SLOT_W:0] rec_head_reg;
  reg  [SLOT_W:0] rec_tail_reg;
  wire [SLOT_W-1:0] rec_slot = rec_fifo_reg[rec_head_reg[SLOT_W-1:0]];
  reg  [SLOT_W-1:0] sent_slot;
  reg               sent_record;

  always @(*) begin
    sent_slot = {SLOT_W{1'b0}};
    for (i = 0; i < DEFER; i = i + 1) if (slot_send[i]) sent_slot = i[SLOT_W-1:0];
    sent_record = |slot_send && !slot_taken_reg[sent_slot] && !slot_norec_reg[sent_slot];
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {DEFER{1'b0}};
      slot_wait_reg  <= {DEFER{1'b0}};
      slot_due_reg   <= {DEFER{1'b0}};
      rec_head_reg   <= {(SLOT_W + 1) {1'b0}};
      rec_tail_reg   <= {(SLOT_W + 1) {1'b0}};
    end else begin
      for (i = 0; i < DEFER; i = i + 1) begin
        if (done[i]) begin
          slot_wait_reg[i] <= 1'b0;
          slot_due_reg[i]  <= 1'b1;
        end
        if (slot_send[i]) begin
          slot_due_reg[i] <= 1'b0;
          if (!sent_record) slot_valid_reg[i] <= 1'b0;
        end
      end
      if (record_issue) begin
        slot_valid_reg[rec_slot] <= 1'b0;
        rec_head_reg             <= rec_head_reg + 1'b1;
      end
      if (sent_record) rec_tail_reg <= rec_tail_reg + 1'b1;
      // a sweep drops the record writes owed, and the table they were for
      if (flush) begin
        for (i = 0; i < DEFER; i = i + 1) begin
          if (slot_valid_reg[i] && !slot_wait_reg[i] && !slot_due_reg[i]) slot_valid_reg[i] <= 1'b0;
        end
        if (sent_record) slot_valid_reg[sent_slot] <= 1'b0;
        rec_head_reg <= {(SLOT_W + 1) {1'b0}};
        rec_tail_reg <= {(SLOT_W + 1) {1'b0}};
      end
      if (il_defer) begin
        slot_valid_reg[load_slot] <= 1'b1;
        slot_wait_reg[load_slot]  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEFER; i = i + 1) begin
      slot_mask_reg[i]    <= slot_mask_reg[i] & ~ring_fate;
      slot_taken_reg[i]   <= slot_taken_reg[i] || |(slot_mask_reg[i] & ring_good);
      slot_dropped_reg[i] <= slot_taken_reg[i];
      if (flush) slot_norec_reg[i] <= 1'b1;
    end
    if (il_defer) begin
      slot_mask_reg[load_slot]    <= il_mask & ~ring_fate;
      slot_taken_reg[load_slot]   <= il_taken || |(il_mask & ring_good);
      slot_dropped_reg[load_slot] <= il_taken;
      slot_norec_reg[load_slot]   <= flush || fly_swept_reg[2];
      slot_src_reg[load_slot]     <= il_src;
      slot_seq_reg[load_slot]     <= il_seq;
      slot_gen_reg[load_slot]     <= il_gen;
    end
    if (sent_record) rec_fifo_reg[rec_tail_reg[SLOT_W-1:0]] <= sent_slot;
  end

  assign record_req = rec_head_reg != rec_tail_reg;
  assign record_src = slot_src_reg[rec_slot];
  assign record_seq = slot_seq_reg[rec_slot];

  // A ring or interlink LOOKUP of a number that a held frame may still take,
  // or is being sent with, is a duplicate. A good fate ends the hold at once,
  // so the slot is skipped from the LOOKUP issued in the fate's cycle on,
  // although it stays valid until the settlement. The compare is in stage 2,
  // where the taken flag already holds the fates of the cycle after the issue,
  // so it uses that flag one cycle late. Frames from before a sweep belong to
  // the old table.
  reg [DEFER-1:0] held_match;

  always @(*) begin
    for (i = 0; i < DEFER; i = i + 1) begin
      held_match[i] = slot_valid_reg[i] && !slot_norec_reg[i] && !slot_dropped_reg[i] &&
          slot_src_reg[i] == held_src && slot_seq_reg[i] == held_seq;
    end
  end

  assign held_hit = |held_match;

  // ---------------------------------------------------------------------------
  // Interlink limit and generations
  // ---------------------------------------------------------------------------
  // At most DEFER frames are held at once, counting the LOOKUPs that may still
  // defer. A frame's generation names it in its settlement, so a new LOOKUP
  // skips the generations of the frames not yet settled and of the LOOKUPs in
  // flight. Four candidates always hold a free one, because at an issue at
  // most DEFER - 1 of those are taken.
  reg [2:0] held_count;
  reg [GEN_W-1:0] candidate;
  reg             found;
  reg             taken;
  integer         c;

  always @(*) begin
    held_count = {1'b0, fly_reg[0]} + {1'b0, fly_reg[1]} + {1'b0, fly_reg[2]};
    for (i = 0; i < DEFER; i = i + 1) held_count = held_count + {2'b00, slot_valid_reg[i]};
  end

  assign il_busy = held_count >= DEFER;

  always @(*) begin
    il_gen_next = gen_reg[`TM_PORT_IL] + 1'b1;
    found = 1'b0;
    for (c = 1; c <= DEFER; c = c + 1) begin
      candidate = gen_reg[`TM_PORT_IL] + c[GEN_W-1:0];
      taken = 1'b0;
      for (i = 0; i < DEFER; i = i + 1) begin
        if ((slot_wait_reg[i] || slot_due_reg[i]) && slot_gen_reg[i] == candidate) taken = 1'b1;
      end
      for (i = 0; i < 3; i = i + 1) if (fly_reg[i] && fly_gen_reg[i] == candidate) taken = 1'b1;
      if (!found && !taken) begin
        found = 1'b1;
        il_gen_next = candidate;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settlements
  // ---------------------------------------------------------------------------
  reg [GEN_W-1:0] due_gen_reg[0:NREQ-2];
  reg [ NREQ-2:0] due_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      due_reg      <= {(NREQ - 1) {1'b0}};
      settle_valid <= 1'b0;
    end else begin
      due_reg      <= (due_reg & ~ring_send) | fate[NREQ-2:0];
      settle_valid <= |ring_send || |slot_send;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NREQ - 1; p = p + 1) begin
      if (fate[p]) begin
        due_gen_reg[p] <= pend_gen_reg[p];
        due_ok_reg[p]  <= fate_ok[p];
      end
      if (ring_send[p]) begin
        settle_port <= p[`TM_PORT_W-1:0];
        settle_gen  <= due_gen_reg[p];
        settle_ok   <= due_ok_reg[p];
      end
    end
    if (|slot_send) begin
      settle_port <= `TM_PORT_IL;
      settle_gen  <= slot_gen_reg[sent_slot];
      settle_ok   <= slot_taken_reg[sent_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Suppression list
  // ---------------------------------------------------------------------------
  // Entries are written in turn, so the slot under the pointer always holds
  // the oldest write and a full list loses exactly that one.
  reg  [      SUPP-1:0] supp_valid_reg;
  reg  [`TM_PORT_W-1:0] supp_port_reg                                [0:SUPP-1];
  reg  [          47:0] supp_src_reg                                 [0:SUPP-1];
  reg  [          15:0] supp_seq_reg                                 [0:SUPP-1];
  reg  [    TIME_W-1:0] supp_time_reg                                [0:SUPP-1];
  reg  [           2:0] supp_ptr_reg;
  reg  [    TIME_W-1:0] cycle_reg;

  // The configuration is taken through a register to keep it off the write path.
  reg  [    TIME_W-1:0] lifetime_reg;
  reg                   supp_on_reg;
  wire [      NREQ-1:0] fail = fate & ~fate_ok & {NREQ{supp_on_reg}};

  // Failed fates are staged for one cycle so that the fate inputs do not
  // reach the slot pointer. The entry keeps the fate's own cycle.
  reg  [      NREQ-1:0] fail_reg;
  reg  [          47:0] fail_src_reg                                 [0:NREQ-1];
  reg  [          15:0] fail_seq_reg                                 [0:NREQ-1];
  reg  [    TIME_W-1:0] fail_time_reg;

  always @(posedge clk) begin
    if (rst) fail_reg <= {NREQ{1'b0}};
    else fail_reg <= fail;
  end

  always @(posedge clk) begin
    fail_time_reg <= cycle_reg;
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fail[p]) begin
        fail_src_reg[p] <= pend_src_reg[p];
        fail_seq_reg[p] <= pend_seq_reg[p];
      end
    end
  end

  always @(posedge clk) begin
    lifetime_reg <= {1'b0, cfg_suppress_age, 10'd0};
    supp_on_reg  <= cfg_suppress_age != 16'd0;
  end

  always @(posedge clk) begin : supp_state
    reg [2:0] slot;
    if (rst) begin
      supp_valid_reg <= {SUPP{1'b0}};
      supp_ptr_reg   <= 3'd0;
      cycle_reg      <= {TIME_W{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      for (i = 0; i < SUPP; i = i + 1) begin
        if (flush || cycle_reg - supp_time_reg[i] >= lifetime_reg) supp_valid_reg[i] <= 1'b0;
      end
      slot = supp_ptr_reg;
      for (p = 0; p < NREQ; p = p + 1) begin
        if (fail_reg[p]) begin
          supp_valid_reg[slot] <= 1'b1;
          slot = slot + 3'd1;
        end
      end
      supp_ptr_reg <= slot;
    end
  end

  always @(posedge clk) begin : supp_write
    reg [2:0] at;
    at = supp_ptr_reg;
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fail_reg[p]) begin
        supp_port_reg[at] <= p[`TM_PORT_W-1:0];
        supp_src_reg[at]  <= fail_src_reg[p];
        supp_seq_reg[at]  <= fail_seq_reg[p];
        supp_time_reg[at] <= fail_time_reg;
        at = at + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  wire [NREQ-1:0] pend_match;
  wire [NREQ-1:0] good_match;
  wire [SUPP-1:0] supp_match;
  wire [NREQ-1:0] staged_match;
  wire [NREQ-1:0] own_good_match;

  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_cmp
      wire other = cmp_port != g;
      assign pend_match[g] = other && pend_valid_reg[g] && !pend_stale[g] &&
          pend_src_reg[g] == cmp_src && pend_seq_reg[g] == cmp_seq;
      assign good_match[g] = other && good_valid_reg[g] && !good_void[g] &&
          good_src_reg[g] == cmp_src && good_seq_reg[g] == cmp_seq;
    end
    // A fate that failed in the cycle before stage 1 is still staged, and the
    // requester's next LOOKUP may already be here, so the staged entry is
    // compared too.
    for (g = 0; g < NREQ; g = g + 1) begin : g_staged
      assign staged_match[g] = fail_reg[g] && cmp_port == g && fail_src_reg[g] == cmp_src &&
          fail_seq_reg[g] == cmp_seq;
    end
    // A repeat on the port of a good frame whose COMMIT has not issued yet is a
    // duplicate on that port, so it is neither delivered nor forwarded again.
    for (g = 0; g < NREQ; g = g + 1) begin : g_own
      assign own_good_match[g] = cmp_port == g && good_valid_reg[g] && !good_void[g] &&
          good_src_reg[g] == cmp_src && good_seq_reg[g] == cmp_seq;
    end
    for (g = 0; g < SUPP; g = g + 1) begin : g_supp
      assign supp_match[g] = supp_valid_reg[g] && supp_port_reg[g] == cmp_port &&
          supp_src_reg[g] == cmp_src && supp_seq_reg[g] == cmp_seq;
    end
  endgenerate

  assign cmp_wmask = pend_match[1:0];
  assign cmp_good = |good_match || |own_good_match;
  assign cmp_supp = |supp_match || |staged_match || |own_good_match;

  always @(*) begin
    cmp_wport = {`TM_PORT_W{1'b0}};
    cmp_wgen  = {GEN_W{1'b0}};
    for (p = NREQ - 1; p >= 0; p = p - 1) begin
      if (pend_match[p]) begin
        cmp_wport = p[`TM_PORT_W-1:0];
        cmp_wgen  = pend_gen_reg[p];
      end
    end
  end

endmodule
