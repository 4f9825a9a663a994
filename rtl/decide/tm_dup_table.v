// =============================================================================
// tm_dup_table.v : duplicate-discard table and lookup pipeline
// =============================================================================
`include "tm_defs.vh"

module tm_dup_table #(
    parameter SETS  = 256,
    parameter WAYS  = 4,
    parameter STASH = 16,
    parameter WIN   = 64
) (
    input wire clk,
    input wire rst,

    // status and configuration
    output wire        init_done,
    input  wire        sweep_start,
    input  wire [15:0] cfg_aging,
    input  wire [15:0] cfg_suppress_age,
    input  wire [15:0] cfg_skew_time,

    // LOOKUP requests: 0 ring A, 1 ring B, 2 interlink
    input  wire [   `TM_NREQ-1:0] lk_valid,
    output wire [   `TM_NREQ-1:0] lk_ready,
    input  wire [`TM_NREQ*48-1:0] lk_src,
    input  wire [`TM_NREQ*16-1:0] lk_seq,
    input  wire [   `TM_NREQ-1:0] lk_final,

    // verdicts, one per accepted LOOKUP, in request order per requester
    output wire [           `TM_NREQ-1:0] vd_valid,
    output wire [  `TM_NREQ*`TM_VD_W-1:0] vd_code,
    output wire [           `TM_NREQ-1:0] vd_forward,
    output wire [ `TM_NREQ*`TM_GEN_W-1:0] vd_gen,
    output wire [`TM_NREQ*`TM_PORT_W-1:0] vd_wait_port,
    output wire [ `TM_NREQ*`TM_GEN_W-1:0] vd_wait_gen,

    // fate of each requester's latest looked-up frame
    input wire [`TM_NREQ-1:0] fate_valid,
    input wire [`TM_NREQ-1:0] fate_ok,

    // settlement broadcast for deferred copies
    output wire                  settle_valid,
    output wire [`TM_PORT_W-1:0] settle_port,
    output wire [ `TM_GEN_W-1:0] settle_gen,
    output wire                  settle_ok,

    // MARK for frames the node sends into the ring
    input  wire        mk_valid,
    output wire        mk_ready,
    input  wire [47:0] mk_src,
    input  wire [15:0] mk_seq,

    // events
    output wire                ev_evict,
    output wire [`TM_NREQ-1:0] ev_window_restart
);

  // ---------------------------------------------------------------------------
  // Geometry and entry fields
  // ---------------------------------------------------------------------------
  localparam NREQ = `TM_NREQ;
  localparam PORT_W = `TM_PORT_W;
  localparam GEN_W = `TM_GEN_W;
  localparam SEEN_W = 17;
  localparam BACK_W = $clog2(WIN);
  localparam ENT_W = 65 + 2 * WIN + SEEN_W;
  localparam SLOT_W = $clog2(STASH);
  localparam ROW_W = WAYS * ENT_W;
  localparam IDX_W = $clog2(SETS);
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam HASH_W = 8;

  localparam E_VALID = 0;
  localparam E_SRC = 1;
  localparam E_TOP = 49;
  localparam E_RXA = 65;
  localparam E_RXB = 65 + WIN;
  localparam E_SEEN = 65 + 2 * WIN;

  localparam [1:0] K_LOOKUP = 2'd0;
  localparam [1:0] K_COMMIT = 2'd1;
  localparam [1:0] K_MARK = 2'd2;
  localparam [1:0] K_SCRUB = 2'd3;

  integer w;
  integer p;
  genvar g;
  genvar r;

  // the interlink's frame is final when it asks, so only ring fates are seen
  wire [      1:0] ring_fate = fate_valid[1:0];
  wire [      1:0] ring_good = fate_valid[1:0] & fate_ok[1:0];

  // ---------------------------------------------------------------------------
  // Init sweep and issue phase
  // ---------------------------------------------------------------------------
  reg  [IDX_W-1:0] sweep_reg;
  reg              init_reg;
  reg              phase_reg;

  // A sweep after a mode change lets the operations already issued finish.
  // Their row writes lose against the sweep's, and their COMMITs are dropped.
  always @(posedge clk) begin
    if (rst) begin
      sweep_reg <= {IDX_W{1'b0}};
      init_reg  <= 1'b0;
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
      if (sweep_start) begin
        sweep_reg <= {IDX_W{1'b0}};
        init_reg  <= 1'b0;
      end else if (!init_reg) begin
        sweep_reg <= sweep_reg + 1'b1;
        if (&sweep_reg) init_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_reg;

  // Rows are read only in the issue phase and written three cycles later, so
  // the single RAM port never sees a read and a write in one cycle.
  // no operation is taken in the cycle a sweep starts, so none can write a
  // row behind the sweep or commit into the swept table
  wire              slot = init_reg && phase_reg && !sweep_start;

  // ---------------------------------------------------------------------------
  // Coarse time and SCRUB walk
  // ---------------------------------------------------------------------------
  reg  [      15:0] tick_reg;
  reg  [SEEN_W-1:0] now_reg;
  reg               walk_reg;
  reg  [HASH_W-1:0] walk_idx_reg;
  wire              grant_scrub;
  wire              aging_on = cfg_aging != 16'd0;

  always @(posedge clk) begin
    if (rst) begin
      tick_reg     <= 16'd0;
      now_reg      <= {SEEN_W{1'b0}};
      walk_reg     <= 1'b0;
      walk_idx_reg <= {HASH_W{1'b0}};
    end else begin
      tick_reg <= tick_reg + 1'b1;
      if (&tick_reg) now_reg <= now_reg + 1'b1;
      if (&tick_reg && aging_on) begin
        walk_reg     <= 1'b1;
        walk_idx_reg <= {HASH_W{1'b0}};
      end else if (grant_scrub) begin
        walk_idx_reg <= walk_idx_reg + 1'b1;
        if (&walk_idx_reg) walk_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------
  wire            issue;
  wire            grant_commit;
  wire            grant_mark;
  wire            grant_record;
  wire [NREQ-1:0] grant_lookup;
  wire            commit_req;
  wire            record_req;
  wire            il_busy;

  tm_dup_arb u_arb (
      .clk         (clk),
      .rst         (rst),
      .slot        (slot),
      .lk_valid    (lk_valid & ~{il_busy, 2'b00}),
      .ring_src    (lk_src[95:0]),
      .ring_seq    (lk_seq[31:0]),
      .lk_ready    (lk_ready),
      .mk_valid    (mk_valid),
      .mk_ready    (mk_ready),
      .record_req  (record_req),
      .commit_req  (commit_req),
      .scrub_req   (walk_reg),
      .issue       (issue),
      .grant_commit(grant_commit),
      .grant_scrub (grant_scrub),
      .grant_mark  (grant_mark),
      .grant_record(grant_record),
      .grant_lookup(grant_lookup)
  );

  // ---------------------------------------------------------------------------
  // Issued operation
  // ---------------------------------------------------------------------------
  wire [    PORT_W-1:0] commit_port;
  wire [          47:0] commit_src;
  wire [          15:0] commit_seq;
  wire                  commit_void;
  wire [          47:0] record_src;
  wire [          15:0] record_seq;
  wire [NREQ*GEN_W-1:0] gen;

  reg  [    PORT_W-1:0] lk_port;
  always @(*) begin
    lk_port = {PORT_W{1'b0}};
    for (p = 0; p < NREQ; p = p + 1) if (grant_lookup[p]) lk_port = p[PORT_W-1:0];
  end

  // padded to four requesters so that every port number selects a field
  wire [4*48-1:0] lk_src_pad = {{(4 - NREQ) * 48{1'b0}}, lk_src};
  wire [4*16-1:0] lk_seq_pad = {{(4 - NREQ) * 16{1'b0}}, lk_seq};
  wire [47:0] lk_src_sel = lk_src_pad[48*lk_port+:48];
  wire [15:0] lk_seq_sel = lk_seq_pad[16*lk_port+:16];
  wire [   3:0] lk_final_pad = {{(4 - NREQ) {1'b0}}, lk_final};
  wire        lk_final_sel = lk_final_pad[lk_port] || lk_port == `TM_PORT_IL;

  reg [1:0] op_kind;
  reg [PORT_W-1:0] op_port;
  reg [47:0] op_src;
  reg [15:0] op_seq;

  always @(*) begin
    if (grant_commit) begin
      op_kind = K_COMMIT;
      op_port = commit_port;
      op_src  = commit_src;
      op_seq  = commit_seq;
    end else if (grant_mark) begin
      op_kind = K_MARK;
      op_port = `TM_PORT_HOST;
      op_src  = mk_src;
      op_seq  = mk_seq;
    end else if (grant_record) begin
      op_kind = K_MARK;
      op_port = `TM_PORT_IL;
      op_src  = record_src;
      op_seq  = record_seq;
    end else if (grant_scrub) begin
      op_kind = K_SCRUB;
      op_port = {PORT_W{1'b0}};
      op_src  = 48'd0;
      op_seq  = 16'd0;
    end else begin
      op_kind = K_LOOKUP;
      op_port = lk_port;
      op_src  = lk_src_sel;
      op_seq  = lk_seq_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Set index hashes
  // ---------------------------------------------------------------------------
`include "tm_dup_hash.vh"

  // Every LOOKUP source and the source of a table write are hashed before the
  // grant, which then only selects an index, because the ring sequence compare
  // in the arbiter leaves no time for the XOR trees behind the grant.
  // A waiting COMMIT keeps the interlink side out, and a record write goes
  // ahead of a MARK, so the two requests pick the source as the grant does.
  wire [           47:0] write_src = commit_req ? commit_src : record_req ? record_src : mk_src;
  wire [     HASH_W-1:0] write_hash0;
  wire [     HASH_W-1:0] write_hash1;
  wire [NREQ*HASH_W-1:0] lk_hash0;
  wire [NREQ*HASH_W-1:0] lk_hash1;

  generate
    for (g = 0; g < HASH_W; g = g + 1) begin : g_hash
      assign write_hash0[g] = ^(write_src & HASH0_MASKS[48*g+:48]);
      assign write_hash1[g] = ^(write_src & HASH1_MASKS[48*g+:48]);
      for (r = 0; r < NREQ; r = r + 1) begin : g_req
        assign lk_hash0[HASH_W*r+g] = ^(lk_src[48*r+:48] & HASH0_MASKS[48*g+:48]);
        assign lk_hash1[HASH_W*r+g] = ^(lk_src[48*r+:48] & HASH1_MASKS[48*g+:48]);
      end
    end
  endgenerate

  // index select
  wire [  4*HASH_W-1:0] lk_hash0_pad = {{(4 - NREQ) * HASH_W{1'b0}}, lk_hash0};
  wire [  4*HASH_W-1:0] lk_hash1_pad = {{(4 - NREQ) * HASH_W{1'b0}}, lk_hash1};
  wire                  write_op = grant_commit || grant_mark || grant_record;
  wire [    HASH_W-1:0] op_idx0 = grant_scrub ? walk_idx_reg : write_op ? write_hash0 :
      lk_hash0_pad[HASH_W*lk_port+:HASH_W];
  wire [    HASH_W-1:0] op_idx1 = grant_scrub ? walk_idx_reg : write_op ? write_hash1 :
      lk_hash1_pad[HASH_W*lk_port+:HASH_W];

  wire [4*GEN_W-1:0] gen_pad = {{(4 - NREQ) * GEN_W{1'b0}}, gen};
  wire [GEN_W-1:0] op_gen = gen_pad[GEN_W*lk_port+:GEN_W];

  // ---------------------------------------------------------------------------
  // Requester registers, settlements and suppression
  // ---------------------------------------------------------------------------
  reg  [PORT_W-1:0] s1_port_reg;
  reg  [      47:0] s1_src_reg;
  reg  [      15:0] s1_seq_reg;
  wire [       1:0] cmp_wmask;
  wire [PORT_W-1:0] cmp_wport;
  wire [ GEN_W-1:0] cmp_wgen;
  wire              cmp_good;
  wire              cmp_supp;
  wire              held_hit;
  reg  [      47:0] s2_src_reg;
  reg  [      15:0] s2_seq_reg;

  // from stage 3
  wire              stale_mark;
  wire [PORT_W-1:0] stale_port;
  wire [ GEN_W-1:0] stale_gen;
  wire              il_defer;
  wire [      47:0] il_src;
  wire [      15:0] il_seq;
  wire [ GEN_W-1:0] il_gen;
  wire [       1:0] il_mask;
  wire              il_taken;

  tm_dup_track u_track (
      .clk             (clk),
      .rst             (rst),
      .cfg_suppress_age(cfg_suppress_age),
      .flush           (sweep_start),
      .lk_issue        (|grant_lookup),
      .lk_port         (lk_port),
      .lk_final        (lk_final_sel),
      .lk_src          (lk_src),
      .lk_seq          (lk_seq),
      .gen             (gen),
      .il_busy         (il_busy),
      .fate_valid      (fate_valid),
      .fate_ok         (fate_ok),
      .stale_mark      (stale_mark),
      .stale_port      (stale_port),
      .stale_gen       (stale_gen),
      .commit_req      (commit_req),
      .commit_port     (commit_port),
      .commit_src      (commit_src),
      .commit_seq      (commit_seq),
      .commit_void     (commit_void),
      .commit_issue    (grant_commit),
      .il_defer        (il_defer),
      .il_src          (il_src),
      .il_seq          (il_seq),
      .il_gen          (il_gen),
      .il_mask         (il_mask),
      .il_taken        (il_taken),
      .record_req      (record_req),
      .record_src      (record_src),
      .record_seq      (record_seq),
      .record_issue    (grant_record),
      .held_src        (s2_src_reg),
      .held_seq        (s2_seq_reg),
      .held_hit        (held_hit),
      .cmp_port        (s1_port_reg),
      .cmp_src         (s1_src_reg),
      .cmp_seq         (s1_seq_reg),
      .cmp_wmask       (cmp_wmask),
      .cmp_wport       (cmp_wport),
      .cmp_wgen        (cmp_wgen),
      .cmp_good        (cmp_good),
      .cmp_supp        (cmp_supp),
      .settle_valid    (settle_valid),
      .settle_port     (settle_port),
      .settle_gen      (settle_gen),
      .settle_ok       (settle_ok)
  );

  // ---------------------------------------------------------------------------
  // RAM banks
  // ---------------------------------------------------------------------------
  wire [ROW_W-1:0] rd_row0;
  wire [ROW_W-1:0] rd_row1;
  wire             wr_bank0;
  wire             wr_bank1;
  wire [ROW_W-1:0] wr_row0;
  wire [ROW_W-1:0] wr_row1;
  reg  [HASH_W-1:0] s3_idx0_reg;
  reg  [HASH_W-1:0] s3_idx1_reg;

  wire             sweep = !init_reg;
  // the sets are the low bits of the 8-bit hashes
  wire [IDX_W-1:0] addr0 = sweep ? sweep_reg : wr_bank0 ? s3_idx0_reg[IDX_W-1:0] : op_idx0[IDX_W-1:0];
  wire [IDX_W-1:0] addr1 = sweep ? sweep_reg : wr_bank1 ? s3_idx1_reg[IDX_W-1:0] : op_idx1[IDX_W-1:0];

  tm_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (sweep || wr_bank0 || issue),
      .we   (sweep || wr_bank0),
      .addr (addr0),
      .wdata(sweep ? {ROW_W{1'b0}} : wr_row0),
      .rdata(rd_row0)
  );

  tm_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (sweep || wr_bank1 || issue),
      .we   (sweep || wr_bank1),
      .addr (addr1),
      .wdata(sweep ? {ROW_W{1'b0}} : wr_row1),
      .rdata(rd_row1)
  );

  // ---------------------------------------------------------------------------
  // Stash
  // ---------------------------------------------------------------------------
  wire [ STASH-1:0] st_hit;
  reg  [SLOT_W-1:0] st_rd_slot;
  wire [ENT_W-1:0] st_rd_ent;
  wire             st_free_any;
  wire [SLOT_W-1:0] st_free_slot;
  wire [SLOT_W-1:0] st_old_slot;
  wire             st_wr;
  wire [SLOT_W-1:0] st_wr_slot;
  wire [ENT_W-1:0] st_wr_ent;

  tm_dup_stash #(
      .SLOTS (STASH),
      .WIN   (WIN),
      .SEEN_W(SEEN_W),
      .ENT_W (ENT_W)
  ) u_stash (
      .clk      (clk),
      .rst      (rst),
      .clear    (sweep),
      .key      (s1_src_reg),
      .hit      (st_hit),
      .rd_slot  (st_rd_slot),
      .rd_ent   (st_rd_ent),
      .free_any (st_free_any),
      .free_slot(st_free_slot),
      .old_slot (st_old_slot),
      .wr_en    (st_wr),
      .wr_slot  (st_wr_slot),
      .wr_ent   (st_wr_ent)
  );

  // ===========================================================================
  // Stage 1: way, stash and in-flight compare
  // ===========================================================================
  reg             s1_valid_reg;
  reg [      1:0] s1_kind_reg;
  reg [HASH_W-1:0] s1_idx0_reg;
  reg [HASH_W-1:0] s1_idx1_reg;
  reg [GEN_W-1:0] s1_gen_reg;
  reg             s1_void_reg;
  reg             s1_final_reg;

  always @(posedge clk) begin
    if (rst) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= issue;
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_kind_reg <= op_kind;
      s1_port_reg <= op_port;
      s1_src_reg  <= op_src;
      s1_seq_reg  <= op_seq;
      s1_idx0_reg <= op_idx0;
      s1_idx1_reg <= op_idx1;
      s1_gen_reg  <= op_gen;
      s1_void_reg <= grant_commit && commit_void;
      s1_final_reg <= |grant_lookup && lk_final_sel;
    end
  end

  wire            s1_keyed = s1_kind_reg != K_SCRUB;
  wire            s1_lookup = s1_kind_reg == K_LOOKUP;
  wire [WAYS-1:0] s1_hit0;
  wire [WAYS-1:0] s1_hit1;

  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way_cmp
      assign s1_hit0[g] = s1_keyed && rd_row0[g*ENT_W+E_VALID] &&
          rd_row0[g*ENT_W+E_SRC+:48] == s1_src_reg;
      assign s1_hit1[g] = s1_keyed && rd_row1[g*ENT_W+E_VALID] &&
          rd_row1[g*ENT_W+E_SRC+:48] == s1_src_reg;
    end
  endgenerate

  // the operation in stage 3 writes after this one read its rows
  wire              s3_writes;
  reg               s3_valid_reg;
  reg  [       1:0] s3_kind_reg;
  reg  [      47:0] s3_src_reg;
  wire              s1_same = s1_keyed && s3_writes && s3_src_reg == s1_src_reg;

  // ring copies in flight that this LOOKUP waits for, less the fates seen
  wire [       1:0] s1_wmask = s1_lookup ? cmp_wmask : 2'b00;

  // ===========================================================================
  // Stage 2: bypass of the previous write, entry select, window arithmetic
  // ===========================================================================
  reg               s2_valid_reg;
  reg  [       1:0] s2_kind_reg;
  reg  [PORT_W-1:0] s2_port_reg;
  reg  [HASH_W-1:0] s2_idx0_reg;
  reg  [HASH_W-1:0] s2_idx1_reg;
  reg  [ GEN_W-1:0] s2_gen_reg;
  reg  [ ROW_W-1:0] s2_row0_reg;
  reg  [ ROW_W-1:0] s2_row1_reg;
  reg  [  WAYS-1:0] s2_hit0_reg;
  reg  [  WAYS-1:0] s2_hit1_reg;
  reg  [ STASH-1:0] s2_st_hit_reg;
  reg               s2_same_reg;
  reg  [       1:0] s2_wmask_reg;
  reg               s2_taken_reg;
  reg  [PORT_W-1:0] s2_wport_reg;
  reg  [ GEN_W-1:0] s2_wgen_reg;
  reg               s2_good_reg;
  reg               s2_supp_reg;
  reg               s2_void_reg;
  reg               s2_final_reg;

  always @(posedge clk) begin
    if (rst) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_kind_reg   <= s1_kind_reg;
      s2_port_reg   <= s1_port_reg;
      s2_src_reg    <= s1_src_reg;
      s2_seq_reg    <= s1_seq_reg;
      s2_idx0_reg   <= s1_idx0_reg;
      s2_idx1_reg   <= s1_idx1_reg;
      s2_gen_reg    <= s1_gen_reg;
      s2_row0_reg   <= rd_row0;
      s2_row1_reg   <= rd_row1;
      s2_hit0_reg   <= s1_hit0;
      s2_hit1_reg   <= s1_hit1;
      s2_st_hit_reg <= s1_keyed ? st_hit : {STASH{1'b0}};
      s2_same_reg   <= s1_same;
      s2_wmask_reg  <= s1_wmask & ~ring_fate;
      s2_taken_reg  <= |(s1_wmask & ring_good);
      s2_wport_reg  <= cmp_wport;
      s2_wgen_reg   <= cmp_wgen;
      s2_good_reg   <= s1_lookup && cmp_good;
      s2_supp_reg   <= s1_lookup && cmp_supp;
      s2_void_reg   <= s1_void_reg;
      s2_final_reg  <= s1_final_reg;
    end
  end

  // what the previous operation left in stage 3
  reg              last_wr_reg;
  reg  [ENT_W-1:0] last_ent_reg;
  reg              last_stash_reg;
  reg              last_bank_reg;
  reg  [WAY_W-1:0] last_way_reg;
  reg  [SLOT_W-1:0] last_slot_reg;
  reg  [ IDX_W-1:0] last_idx0_reg;
  reg  [ IDX_W-1:0] last_idx1_reg;
  reg  [ WAYS-1:0] last_kill0_reg;
  reg  [ WAYS-1:0] last_kill1_reg;
  reg  [ STASH-1:0] last_kill_st_reg;

  wire             same_row0 = last_idx0_reg == s2_idx0_reg[IDX_W-1:0];
  wire             same_row1 = last_idx1_reg == s2_idx1_reg[IDX_W-1:0];

  // rows with the previous write applied
  reg  [ROW_W-1:0] row0;
  reg  [ROW_W-1:0] row1;

  always @(*) begin
    row0 = s2_row0_reg;
    row1 = s2_row1_reg;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (last_wr_reg && !last_stash_reg && !last_bank_reg && last_way_reg == w[WAY_W-1:0] && same_row0)
        row0[w*ENT_W+:ENT_W] = last_ent_reg;
      if (last_wr_reg && !last_stash_reg && last_bank_reg && last_way_reg == w[WAY_W-1:0] && same_row1)
        row1[w*ENT_W+:ENT_W] = last_ent_reg;
      if (last_kill0_reg[w] && same_row0) row0[w*ENT_W+E_VALID] = 1'b0;
      if (last_kill1_reg[w] && same_row1) row1[w*ENT_W+E_VALID] = 1'b0;
    end
  end

  wire [ WAYS-1:0] hit0 = s2_hit0_reg & ~(last_kill0_reg &{WAYS{same_row0}});
  wire [ WAYS-1:0] hit1 = s2_hit1_reg & ~(last_kill1_reg &{WAYS{same_row1}});
  wire [ STASH-1:0] hit_st = s2_st_hit_reg & ~last_kill_st_reg;
  wire             found = s2_same_reg || |hit0 || |hit1 || |hit_st;

  // entry select
  reg  [ENT_W-1:0] ent;
  reg              loc_stash;
  reg              loc_bank;
  reg  [WAY_W-1:0] loc_way;
  reg  [SLOT_W-1:0] loc_slot;
  reg  [SLOT_W-1:0] hit_slot;

  always @(*) begin
    hit_slot = {SLOT_W{1'b0}};
    for (w = STASH - 1; w >= 0; w = w - 1) if (hit_st[w]) hit_slot = w[SLOT_W-1:0];
    st_rd_slot = (s2_kind_reg == K_SCRUB) ? s2_idx0_reg[SLOT_W-1:0] : hit_slot;
  end

  always @(*) begin
    ent       = st_rd_ent;
    loc_stash = 1'b1;
    loc_bank  = 1'b0;
    loc_way   = {WAY_W{1'b0}};
    loc_slot  = hit_slot;
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (hit1[w]) begin
        ent       = row1[w*ENT_W+:ENT_W];
        loc_stash = 1'b0;
        loc_bank  = 1'b1;
        loc_way   = w[WAY_W-1:0];
      end
    end
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (hit0[w]) begin
        ent       = row0[w*ENT_W+:ENT_W];
        loc_stash = 1'b0;
        loc_bank  = 1'b0;
        loc_way   = w[WAY_W-1:0];
      end
    end
    if (s2_same_reg) begin
      ent       = last_ent_reg;
      loc_stash = last_stash_reg;
      loc_bank  = last_bank_reg;
      loc_way   = last_way_reg;
      loc_slot  = last_slot_reg;
    end
  end

  // window arithmetic
  wire [15:0] top = ent[E_TOP+:16];
  wire [15:0] gap = s2_seq_reg - top;
  wire [15:0] back = top - s2_seq_reg;
  wire        ahead = found && gap != 16'd0 && !gap[15];
  wire        inwin = found && !ahead && (back >> BACK_W) == 16'd0;

  // An entry not refreshed for more than the skew time restarts its window
  // on a number behind it instead of calling it stale.
  reg  [SEEN_W-1:0] skew_limit_reg;
  reg               skew_on_reg;

  always @(posedge clk) begin
    skew_limit_reg <= {1'b0, cfg_skew_time} + 1'b1;
    skew_on_reg    <= cfg_skew_time != 16'd0;
  end

  wire [SEEN_W-1:0] age = now_reg - ent[E_SEEN+:SEEN_W];
  wire              aged = skew_on_reg && age > skew_limit_reg;

  // free ways of the two candidate sets
  reg  [ 2:0] free0;
  reg  [ 2:0] free1;
  reg  [WAY_W-1:0] free_way0;
  reg  [WAY_W-1:0] free_way1;

  always @(*) begin
    free0     = 3'd0;
    free1     = 3'd0;
    free_way0 = {WAY_W{1'b0}};
    free_way1 = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (!row0[w*ENT_W+E_VALID]) begin
        free0     = free0 + 3'd1;
        free_way0 = w[WAY_W-1:0];
      end
      if (!row1[w*ENT_W+E_VALID]) begin
        free1     = free1 + 3'd1;
        free_way1 = w[WAY_W-1:0];
      end
    end
  end

  // where COMMIT or MARK puts the entry
  reg       put_stash;
  reg       put_bank;
  reg [WAY_W-1:0] put_way;
  reg [SLOT_W-1:0] put_slot;
  reg       put_evict;

  always @(*) begin
    put_stash = loc_stash;
    put_bank  = loc_bank;
    put_way   = loc_way;
    put_slot  = loc_slot;
    put_evict = 1'b0;
    if (!found) begin
      if (free0 != 3'd0 || free1 != 3'd0) begin
        put_stash = 1'b0;
        put_bank  = free1 > free0;
        put_way   = (free1 > free0) ? free_way1 : free_way0;
      end else begin
        put_stash = 1'b1;
        put_slot  = st_free_slot;
        put_evict = !st_free_any;
      end
    end
  end

  wire [       1:0] s2_wmask = s2_wmask_reg & ~ring_fate;
  wire              s2_taken = s2_taken_reg || |(s2_wmask_reg & ring_good);

  // ===========================================================================
  // Stage 3: verdict, entry update and row write-back
  // ===========================================================================
  reg  [PORT_W-1:0] s3_port_reg;
  reg  [      15:0] s3_seq_reg;
  reg  [ GEN_W-1:0] s3_gen_reg;
  reg  [ ROW_W-1:0] s3_row0_reg;
  reg  [ ROW_W-1:0] s3_row1_reg;
  reg               s3_found_reg;
  reg  [ ENT_W-1:0] s3_ent_reg;
  reg  [      15:0] s3_gap_reg;
  reg  [BACK_W-1:0] s3_back_reg;
  reg               s3_ahead_reg;
  reg               s3_inwin_reg;
  reg               s3_stash_reg;
  reg               s3_bank_reg;
  reg  [ WAY_W-1:0] s3_way_reg;
  reg  [SLOT_W-1:0] s3_slot_reg;
  reg               s3_evict_reg;
  reg  [SLOT_W-1:0] s3_old_reg;
  reg  [       1:0] s3_wmask_reg;
  reg               s3_taken_reg;
  reg  [PORT_W-1:0] s3_wport_reg;
  reg  [ GEN_W-1:0] s3_wgen_reg;
  reg               s3_good_reg;
  reg               s3_supp_reg;
  reg               s3_held_reg;
  reg               s3_aged_reg;
  reg               s3_void_reg;
  reg               s3_final_reg;

  always @(posedge clk) begin
    if (rst) s3_valid_reg <= 1'b0;
    else s3_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_kind_reg   <= s2_kind_reg;
      s3_port_reg   <= s2_port_reg;
      s3_src_reg    <= s2_src_reg;
      s3_seq_reg    <= s2_seq_reg;
      s3_idx0_reg   <= s2_idx0_reg;
      s3_idx1_reg   <= s2_idx1_reg;
      s3_gen_reg    <= s2_gen_reg;
      s3_row0_reg   <= row0;
      s3_row1_reg   <= row1;
      s3_found_reg  <= found;
      s3_ent_reg    <= ent;
      s3_gap_reg    <= gap;
      s3_back_reg   <= back[BACK_W-1:0];
      s3_ahead_reg  <= ahead;
      s3_inwin_reg  <= inwin;
      s3_stash_reg  <= put_stash;
      s3_bank_reg   <= put_bank;
      s3_way_reg    <= put_way;
      s3_slot_reg   <= put_slot;
      s3_evict_reg  <= put_evict;
      s3_old_reg    <= st_old_slot;
      s3_wmask_reg  <= s2_wmask;
      s3_taken_reg  <= s2_taken;
      s3_wport_reg  <= s2_wport_reg;
      s3_wgen_reg   <= s2_wgen_reg;
      s3_good_reg   <= s2_good_reg;
      s3_supp_reg   <= s2_supp_reg;
      s3_held_reg   <= s2_kind_reg == K_LOOKUP && held_hit;
      s3_aged_reg   <= aged;
      s3_void_reg   <= s2_void_reg;
      s3_final_reg  <= s2_final_reg;
    end
  end

  // classification: a number neither ahead nor in the window restarts the
  // window of an aged entry and is stale otherwise
  wire behind = s3_found_reg && !s3_ahead_reg && !s3_inwin_reg;
  wire restart = behind && s3_aged_reg;
  wire stale = behind && !s3_aged_reg;
  wire s3_il = s3_port_reg == `TM_PORT_IL;

  // entry arithmetic
  wire             bit_a;
  wire             bit_b;
  wire [ENT_W-1:0] new_ent;

  tm_dup_entry #(
      .WIN   (WIN),
      .SEEN_W(SEEN_W),
      .ENT_W (ENT_W)
  ) u_entry (
      .top       (s3_ent_reg[E_TOP+:16]),
      .rx_a      (s3_ent_reg[E_RXA+:WIN]),
      .rx_b      (s3_ent_reg[E_RXB+:WIN]),
      .found     (s3_found_reg && !restart),
      .ahead     (s3_ahead_reg),
      .inwin     (s3_inwin_reg),
      .gap       (s3_gap_reg),
      .back      (s3_back_reg),
      .key       (s3_src_reg),
      .seq       (s3_seq_reg),
      .port      (s3_port_reg),
      .mark      (s3_kind_reg == K_MARK || (s3_kind_reg == K_LOOKUP && s3_il)),
      .now       (now_reg),
      .bit_a     (bit_a),
      .bit_b     (bit_b),
      .new_ent   (new_ent)
  );

  // verdict
  wire s3_lookup = s3_valid_reg && s3_kind_reg == K_LOOKUP;
  wire seen_any = s3_inwin_reg && (bit_a || bit_b);
  wire seen_own = s3_inwin_reg &&
      ((s3_port_reg == `TM_PORT_A && bit_a) || (s3_port_reg == `TM_PORT_B && bit_b));

  // A ring copy's wait ends with a fate up to this cycle. A final LOOKUP's
  // decision takes the fates up to stage 2 only, so that a fate input never
  // reaches the row write, and a later fate settles it through the register.
  wire [1:0] ring_left = s3_wmask_reg & ~ring_fate;
  wire ring_taken = s3_taken_reg || |(s3_wmask_reg & ring_good);
  wire taken_early = seen_any || s3_good_reg || s3_held_reg || s3_taken_reg;
  wire final_new = !stale && !taken_early && s3_wmask_reg == 2'b00;

  reg [`TM_VD_W-1:0] code;
  always @(*) begin
    if (stale) code = `TM_VD_STALE;
    else if (s3_final_reg) begin
      if (taken_early) code = `TM_VD_DUP;
      else if (s3_wmask_reg != 2'b00) code = `TM_VD_DEFER;
      else code = `TM_VD_NEW;
    end else begin
      if (seen_any || s3_good_reg || s3_held_reg || ring_taken) code = `TM_VD_DUP;
      else if (ring_left != 2'b00) code = `TM_VD_DEFER;
      else code = `TM_VD_NEW;
    end
  end

  wire forward = s3_il ? final_new : !seen_own && !s3_supp_reg && !stale && !s3_held_reg;

  // stale ring frames are never waited on or committed
  assign stale_mark = s3_lookup && !s3_final_reg && stale;
  assign stale_port = s3_port_reg;
  assign stale_gen  = s3_gen_reg;

  // a deferred interlink frame goes to its register
  assign il_defer   = s3_lookup && s3_il && code == `TM_VD_DEFER;
  assign il_src     = s3_src_reg;
  assign il_seq     = s3_seq_reg;
  assign il_gen     = s3_gen_reg;
  assign il_mask    = s3_wmask_reg;
  assign il_taken   = s3_taken_reg;

  // expired ways and stash slot of a SCRUB
  wire [WAYS-1:0] old0;
  wire [WAYS-1:0] old1;
  wire [SEEN_W-1:0] st_age = now_reg - s3_ent_reg[E_SEEN+:SEEN_W];
  wire old_st = aging_on && s3_ent_reg[E_VALID] && st_age > {1'b0, cfg_aging};

  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_expire
      wire [SEEN_W-1:0] age0 = now_reg - s3_row0_reg[g*ENT_W+E_SEEN+:SEEN_W];
      wire [SEEN_W-1:0] age1 = now_reg - s3_row1_reg[g*ENT_W+E_SEEN+:SEEN_W];
      assign old0[g] = aging_on && s3_row0_reg[g*ENT_W+E_VALID] && age0 > {1'b0, cfg_aging};
      assign old1[g] = aging_on && s3_row1_reg[g*ENT_W+E_VALID] && age1 > {1'b0, cfg_aging};
    end
  endgenerate

  // write-back
  // Nothing is written for a stale number, not even the last-seen time. A
  // final LOOKUP writes when it is NEW: the interlink's as MARK does, a ring
  // port's as its COMMIT would.
  assign s3_writes = s3_valid_reg && !stale &&
      ((s3_kind_reg == K_COMMIT && !s3_void_reg) || s3_kind_reg == K_MARK ||
       (s3_kind_reg == K_LOOKUP && s3_final_reg && final_new));
  wire s3_update = s3_writes;
  wire s3_scrub = s3_valid_reg && s3_kind_reg == K_SCRUB;

  reg [ROW_W-1:0] new_row0;
  reg [ROW_W-1:0] new_row1;

  always @(*) begin
    new_row0 = s3_row0_reg;
    new_row1 = s3_row1_reg;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (s3_scrub) begin
        if (old0[w]) new_row0[w*ENT_W+E_VALID] = 1'b0;
        if (old1[w]) new_row1[w*ENT_W+E_VALID] = 1'b0;
      end else if (s3_way_reg == w[WAY_W-1:0]) begin
        new_row0[w*ENT_W+:ENT_W] = new_ent;
        new_row1[w*ENT_W+:ENT_W] = new_ent;
      end
    end
  end

  assign wr_bank0 = s3_scrub || (s3_update && !s3_stash_reg && !s3_bank_reg);
  assign wr_bank1 = s3_scrub || (s3_update && !s3_stash_reg && s3_bank_reg);
  assign wr_row0  = new_row0;
  assign wr_row1  = new_row1;

  assign st_wr    = (s3_update && s3_stash_reg) || (s3_scrub && old_st);
  // an eviction takes the oldest slot, found in stage 2 apart from the rest
  wire [SLOT_W-1:0] put_slot_final = s3_evict_reg ? s3_old_reg : s3_slot_reg;

  assign st_wr_slot = s3_scrub ? s3_idx0_reg[SLOT_W-1:0] : put_slot_final;
  assign st_wr_ent  = s3_scrub ? {s3_ent_reg[ENT_W-1:1], 1'b0} : new_ent;

  always @(posedge clk) begin
    if (rst) begin
      last_wr_reg      <= 1'b0;
      last_kill0_reg   <= {WAYS{1'b0}};
      last_kill1_reg   <= {WAYS{1'b0}};
      last_kill_st_reg <= {STASH{1'b0}};
    end else begin
      last_wr_reg      <= s3_update;
      last_kill0_reg   <= s3_scrub ? old0 : {WAYS{1'b0}};
      last_kill1_reg   <= s3_scrub ? old1 : {WAYS{1'b0}};
      last_kill_st_reg <= {STASH{1'b0}};
      if ((s3_scrub && old_st) || (s3_update && s3_evict_reg)) last_kill_st_reg[st_wr_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      last_ent_reg   <= new_ent;
      last_stash_reg <= s3_stash_reg;
      last_bank_reg  <= s3_bank_reg;
      last_way_reg   <= s3_way_reg;
      last_slot_reg  <= put_slot_final;
      last_idx0_reg  <= s3_idx0_reg[IDX_W-1:0];
      last_idx1_reg  <= s3_idx1_reg[IDX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict and event outputs
  // ---------------------------------------------------------------------------
  reg [    NREQ-1:0] vd_valid_reg;
  reg [`TM_VD_W-1:0] vd_code_reg;
  reg                vd_forward_reg;
  reg [   GEN_W-1:0] vd_gen_reg;
  reg [  PORT_W-1:0] vd_wport_reg;
  reg [   GEN_W-1:0] vd_wgen_reg;
  reg                ev_evict_reg;
  reg [    NREQ-1:0] ev_restart_reg;

  always @(posedge clk) begin
    if (rst) begin
      vd_valid_reg   <= {NREQ{1'b0}};
      ev_evict_reg   <= 1'b0;
      ev_restart_reg <= {NREQ{1'b0}};
    end else begin
      for (p = 0; p < NREQ; p = p + 1) begin
        vd_valid_reg[p]   <= s3_lookup && s3_port_reg == p[PORT_W-1:0];
        ev_restart_reg[p] <= s3_update && restart && s3_port_reg == p[PORT_W-1:0];
      end
      ev_evict_reg <= s3_update && s3_evict_reg;
    end
  end

  // an interlink DEFER waits for the interlink's own settlement
  always @(posedge clk) begin
    if (s3_lookup) begin
      vd_code_reg    <= code;
      vd_forward_reg <= forward;
      vd_gen_reg     <= s3_gen_reg;
      vd_wport_reg   <= s3_il ? `TM_PORT_IL : s3_wport_reg;
      vd_wgen_reg    <= s3_il ? s3_gen_reg : s3_wgen_reg;
    end
  end

  assign vd_valid     = vd_valid_reg;
  assign vd_code      = {NREQ{vd_code_reg}};
  assign vd_forward   = {NREQ{vd_forward_reg}};
  assign vd_gen       = {NREQ{vd_gen_reg}};
  assign vd_wait_port = {NREQ{vd_wport_reg}};
  assign vd_wait_gen  = {NREQ{vd_wgen_reg}};
  assign ev_evict          = ev_evict_reg;
  assign ev_window_restart = ev_restart_reg;

endmodule
