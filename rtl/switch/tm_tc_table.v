// =============================================================================
// tm_tc_table.v : residence table of one ring egress
// =============================================================================
`include "tm_defs.vh"

module tm_tc_table (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [15:0] cfg_age,

    // keys of the two prefetch registers, and a descriptor loading into one
    input wire [2*`TM_TC_KEY_W-1:0] pre_key,
    input wire [               1:0] pre_load,
    input wire [  `TM_TC_KEY_W-1:0] load_key,

    // key of the bypass frame
    input wire [`TM_TC_KEY_W-1:0] byp_key,

    // frame committed this cycle: bypass, or prefetch register pre_sel
    input wire byp_sel,
    input wire pre_sel,

    // two-step Sync commit
    input  wire                    alloc_valid,
    input  wire [`TM_TC_KEY_W-1:0] alloc_key,
    output reg  [`TM_TC_IDX_W-1:0] alloc_idx,

    // last egress beat of a two-step Sync
    input wire                    mark_valid,
    input wire [`TM_TC_IDX_W-1:0] mark_idx,
    input wire                    mark_good,

    // Follow_Up commit, answered for the bypass frame and the prefetch frame
    input  wire                    look_valid,
    output wire                    byp_hit,
    output wire                    pre_hit,
    output reg  [`TM_TC_IDX_W-1:0] look_idx,

    // answers of both prefetch registers without a mark this cycle, and
    // the entry a mark adds
    output wire [               1:0] pre_hit_plain,
    output wire [               1:0] pre_hit_mark,

    // residence of a two-step Sync, and its read by the Follow_Up
    input  wire                      fill_valid,
    input  wire [  `TM_TC_IDX_W-1:0] fill_idx,
    input  wire [`TM_TC_DELTA_W-1:0] fill_delta,
    input  wire                      rd_valid,
    input  wire [  `TM_TC_IDX_W-1:0] rd_idx,
    output reg  [`TM_TC_DELTA_W-1:0] rd_delta,

    output reg ev_replace
);

  localparam N = `TM_TC_ENTRIES;
  localparam KW = `TM_TC_KEY_W;

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_ALLOC = 3'd1;
  localparam [2:0] ST_GOOD = 3'd2;
  localparam [2:0] ST_BAD = 3'd3;
  localparam [2:0] ST_TAKEN = 3'd4;

  reg     [               2:0] state_reg    [0:N-1];
  reg     [            KW-1:0] key_reg      [0:N-1];
  reg     [`TM_TC_DELTA_W-1:0] delta_reg    [0:N-1];
  reg     [              15:0] age_reg      [0:N-1];
  reg     [             N-1:0] older_reg    [0:N-1];
  reg     [             N-1:0] pre_eq_reg   [  0:1];
  reg     [              15:0] tick_reg;

  // allocation written into the entry one cycle late
  reg                          pend_reg;
  reg                          pend_on_reg;
  reg     [  `TM_TC_IDX_W-1:0] pend_idx_reg;
  reg     [            KW-1:0] pend_key_reg;

  integer                      i;
  integer                      k;

  // ---------------------------------------------------------------------------
  // Entries as they stand
  // ---------------------------------------------------------------------------
  // An allocation is held for one cycle in the pending registers and written
  // into its entry in the next, which keeps the late commit off the enables
  // of the key, age and order registers. Every read below sees the entry with
  // the pending allocation applied, so the table behaves as if it were
  // written at the commit.
  reg     [             N-1:0] pend_vec;
  reg     [               2:0] state_now    [0:N-1];
  reg     [            KW-1:0] key_now      [0:N-1];
  reg     [              15:0] age_now      [0:N-1];
  reg     [             N-1:0] older_now    [0:N-1];
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      pend_vec[i]  = pend_reg && (pend_idx_reg == i[`TM_TC_IDX_W-1:0]);
      state_now[i] = (pend_vec[i] && pend_on_reg) ? ST_ALLOC : state_reg[i];
      key_now[i]   = pend_vec[i] ? pend_key_reg : key_reg[i];
      age_now[i]   = pend_vec[i] ? 16'd0 : age_reg[i];
      older_now[i] = pend_vec[i] ? {N{1'b0}} : older_reg[i];
      if (pend_reg && !pend_vec[i]) older_now[i][pend_idx_reg] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry classes
  // ---------------------------------------------------------------------------
  // The compare of a prefetch key is registered as its descriptor loads, so
  // it is ready in the first cycle the frame can commit. A key is rewritten
  // only by the commit of a two-step Sync, and the next commit falls at that
  // Sync's last beat, so a compare one cycle old is never used. The bypass
  // key is compared with the stored key and with the pending one, and the
  // pending entry picks its result, so the key mux stays off the compare.
  wire         pend_byp_eq = (pend_key_reg == byp_key);
  reg  [N-1:0] byp_eq;
  reg  [N-1:0] key_eq;
  reg  [N-1:0] free_vec;
  reg  [N-1:0] live_vec;
  reg  [N-1:0] same_vec;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      byp_eq[i]   = pend_vec[i] ? pend_byp_eq : (key_reg[i] == byp_key);
      key_eq[i]   = byp_sel ? byp_eq[i] : pre_eq_reg[pre_sel][i];
      free_vec[i] = (state_now[i] == ST_FREE);
      live_vec[i] = (state_now[i] != ST_FREE) && (state_now[i] != ST_TAKEN);
      same_vec[i] = live_vec[i] && key_eq[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // The oldest entry is the one allocated before every other candidate. A
  // taken entry is replaced only when all eight are taken, which an egress
  // cannot reach because each taken entry is freed as its Follow_Up leaves.
  reg [N-1:0] cand_vec;
  reg [N-1:0] oldest_vec;
  reg [`TM_TC_IDX_W-1:0] free_idx;
  reg [`TM_TC_IDX_W-1:0] same_idx;
  reg [`TM_TC_IDX_W-1:0] oldest_idx;
  always @(*) begin
    cand_vec = (live_vec != {N{1'b0}}) ? live_vec : ~free_vec;
    for (i = 0; i < N; i = i + 1) begin
      oldest_vec[i] = cand_vec[i];
      for (k = 0; k < N; k = k + 1)
      if (k != i && cand_vec[k] && !older_now[i][k]) oldest_vec[i] = 1'b0;
    end

    free_idx   = {`TM_TC_IDX_W{1'b0}};
    same_idx   = {`TM_TC_IDX_W{1'b0}};
    oldest_idx = {`TM_TC_IDX_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (free_vec[i]) free_idx = i[`TM_TC_IDX_W-1:0];
      if (same_vec[i]) same_idx = i[`TM_TC_IDX_W-1:0];
      if (oldest_vec[i]) oldest_idx = i[`TM_TC_IDX_W-1:0];
    end

    if (same_vec != {N{1'b0}}) alloc_idx = same_idx;
    else if (free_vec != {N{1'b0}}) alloc_idx = free_idx;
    else alloc_idx = oldest_idx;
  end

  wire replace = alloc_valid && (same_vec == {N{1'b0}}) && (free_vec == {N{1'b0}});

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // A Follow_Up chained on the bypass is committed at its Sync's last beat,
  // so both answers take the entry marked good in the same cycle. The mark
  // and the choice of prefetch register both arrive late at the egress, so
  // each register's answer is also given without the mark and with the
  // marked entry alone, for the egress to combine.
  reg [N-1:0] mark_vec;
  reg [N-1:0] good_vec;
  reg [N-1:0] byp_hit_vec;
  reg [N-1:0] pre_hit_vec;
  reg [N-1:0] hit_vec;
  reg [N-1:0] good_now_vec;
  reg [N-1:0] mark_only_vec;
  always @(*) begin
    look_idx = {`TM_TC_IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      mark_vec[i]      = mark_valid && mark_good && (mark_idx == i[`TM_TC_IDX_W-1:0]);
      good_vec[i]      = (state_now[i] == ST_GOOD) || (state_now[i] == ST_ALLOC && mark_vec[i]);
      byp_hit_vec[i]   = byp_eq[i] && good_vec[i];
      pre_hit_vec[i]   = pre_eq_reg[pre_sel][i] && good_vec[i];
      good_now_vec[i]  = (state_now[i] == ST_GOOD);
      mark_only_vec[i] = (state_now[i] == ST_ALLOC) && mark_good && (mark_idx == i[`TM_TC_IDX_W-1:0]);
    end
    hit_vec = byp_sel ? byp_hit_vec : pre_hit_vec;
    for (i = N - 1; i >= 0; i = i - 1) if (hit_vec[i]) look_idx = i[`TM_TC_IDX_W-1:0];
  end

  assign byp_hit          = (byp_hit_vec != {N{1'b0}});
  assign pre_hit          = (pre_hit_vec != {N{1'b0}});
  assign pre_hit_plain[0] = ((pre_eq_reg[0] & good_now_vec) != {N{1'b0}});
  assign pre_hit_plain[1] = ((pre_eq_reg[1] & good_now_vec) != {N{1'b0}});
  assign pre_hit_mark[0]  = ((pre_eq_reg[0] & mark_only_vec) != {N{1'b0}});
  assign pre_hit_mark[1]  = ((pre_eq_reg[1] & mark_only_vec) != {N{1'b0}});

  // ---------------------------------------------------------------------------
  // Aging
  // ---------------------------------------------------------------------------
  // An entry counts the 2^16-cycle ticks since its allocation and is freed at
  // the tick after the count reaches cfg_age, so it lives more than cfg_age
  // and at most cfg_age + 1 units. A taken entry waits for its read instead.
  wire tick = (tick_reg == 16'hFFFF);
  reg [N-1:0] expire;
  always @(*) begin
    for (i = 0; i < N; i = i + 1)
    expire[i] = tick && (cfg_age != 16'd0) && live_vec[i] && (age_now[i] >= cfg_age);
  end

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------
  reg [2:0] state_next[0:N-1];
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      // mark, aging, take, read: later steps win, the allocation is pending
      state_next[i] = state_now[i];
      if (mark_valid && mark_idx == i[`TM_TC_IDX_W-1:0] && state_now[i] == ST_ALLOC)
        state_next[i] = mark_good ? ST_GOOD : ST_BAD;
      if (expire[i]) state_next[i] = ST_FREE;
      if (look_valid && hit_vec[i]) state_next[i] = ST_TAKEN;
      if (rd_valid && rd_idx == i[`TM_TC_IDX_W-1:0] && state_now[i] == ST_TAKEN)
        state_next[i] = ST_FREE;
      if (!cfg_enable) state_next[i] = ST_FREE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tick_reg <= 16'd0;
      ev_replace <= 1'b0;
      pend_reg <= 1'b0;
      pend_on_reg <= 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        state_reg[i] <= ST_FREE;
        older_reg[i] <= {N{1'b0}};
      end
      pre_eq_reg[0] <= {N{1'b0}};
      pre_eq_reg[1] <= {N{1'b0}};
    end else begin
      tick_reg   <= tick_reg + 16'd1;
      ev_replace <= replace;

      for (k = 0; k < 2; k = k + 1)
      for (i = 0; i < N; i = i + 1)
      pre_eq_reg[k][i] <= ((pre_load[k] ? load_key : pre_key[k*KW+:KW]) == key_now[i]);

      // the allocation of this cycle waits; an entry left with the enable
      // low stays free
      pend_reg     <= alloc_valid;
      pend_on_reg  <= cfg_enable;
      pend_idx_reg <= alloc_idx;
      pend_key_reg <= alloc_key;

      for (i = 0; i < N; i = i + 1) begin
        state_reg[i] <= state_next[i];
        key_reg[i]   <= key_now[i];
        older_reg[i] <= older_now[i];
        age_reg[i]   <= age_now[i];
        if (tick && age_now[i] != 16'hFFFF) age_reg[i] <= age_now[i] + 16'd1;
      end

      if (fill_valid) delta_reg[fill_idx] <= fill_delta;
    end
  end

  always @(posedge clk) rd_delta <= delta_reg[rd_idx];

endmodule
