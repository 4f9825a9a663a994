// =============================================================================
// tm_dup_table_chk.sv : assertions for tm_dup_table
// =============================================================================
`include "tm_defs.vh"

module tm_dup_table_chk #(
    parameter ENT_W = 210
) (
    input wire                           clk,
    input wire                           rst,
    input wire                           init_done,
    input wire [           `TM_NREQ-1:0] lk_valid,
    input wire [           `TM_NREQ-1:0] lk_ready,
    input wire [           `TM_NREQ-1:0] lk_final,
    input wire [           `TM_NREQ-1:0] fate_valid,
    input wire [        `TM_IL_DEFER-1:0] il_open,
    input wire                           mk_valid,
    input wire                           mk_ready,
    input wire [           `TM_NREQ-1:0] vd_valid,
    input wire [  `TM_NREQ*`TM_VD_W-1:0] vd_code,
    input wire [           `TM_NREQ-1:0] vd_forward,
    input wire                           sweep_start,
    input wire [`TM_NREQ*`TM_PORT_W-1:0] vd_wait_port,
    input wire [ `TM_NREQ*`TM_GEN_W-1:0] vd_wait_gen,
    input wire                           settle_valid,
    input wire [         `TM_PORT_W-1:0] settle_port,
    input wire [          `TM_GEN_W-1:0] settle_gen,
    input wire                           issue,
    input wire [           `TM_NREQ-1:0] grant_lookup,
    input wire                           grant_scrub,
    input wire [                   47:0] op_src,
    input wire [         `TM_PORT_W-1:0] lk_port,
    input wire [          `TM_GEN_W-1:0] op_gen,
    input wire                           s2_valid,
    input wire [                    1:0] s2_kind,
    input wire [                    3:0] hit0,
    input wire [                    3:0] hit1,
    input wire [                   15:0] hit_st,
    input wire [           `TM_NREQ-1:0] good_held,
    input wire [           `TM_NREQ-1:0] good_keep,
    input wire                           sweep,
    input wire                           wr_bank0,
    input wire                           wr_bank1,
    input wire [                    7:0] addr0,
    input wire [                    7:0] addr1,
    input wire [          4*ENT_W-1:0] wr_row0,
    input wire [          4*ENT_W-1:0] wr_row1
);

  localparam NREQ = `TM_NREQ;
  localparam NGEN = 1 << `TM_GEN_W;

  // longest wait from a request's arrival to its issue: the windows of the
  // order of judgement
  localparam RING_WINDOW = 9;
  localparam FINAL_WINDOW = 5;
  localparam IL_WINDOW = 85;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_mk_ready :
  assert property (@(posedge clk) disable iff (rst) mk_ready |-> mk_valid && init_done)
  else $error("tm_dup_table_chk: MARK ready without a request or before init_done");

  // after reset only: a later sweep lets the operations already issued finish
  reg swept_reg;
  always @(posedge clk) begin
    if (rst) swept_reg <= 1'b0;
    else if (sweep_start) swept_reg <= 1'b1;
  end

  a_quiet :
  assert property (@(posedge clk) disable iff (rst) !init_done && !swept_reg && !sweep_start |->
      !vd_valid && !settle_valid)
  else $error("tm_dup_table_chk: output activity before init_done");

  a_spacing :
  assert property (@(posedge clk) disable iff (rst) issue |=> !issue)
  else $error("tm_dup_table_chk: two issues one cycle apart");

  a_one_issue :
  assert property (@(posedge clk) disable iff (rst) $onehot0({lk_ready, mk_ready}))
  else $error("tm_dup_table_chk: more than one request taken in a cycle");

  // ---------------------------------------------------------------------------
  // One verdict per accepted LOOKUP
  // ---------------------------------------------------------------------------
  reg [NREQ-1:0] open_reg;
  reg [NREQ-1:0] final_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg  <= {NREQ{1'b0}};
      final_reg <= {NREQ{1'b0}};
    end else begin
      open_reg <= (open_reg & ~vd_valid) | (lk_valid & lk_ready);
      final_reg <= (final_reg & ~(lk_valid & lk_ready)) | (lk_valid & lk_ready & lk_final);
    end
  end

  genvar p;
  generate
    for (p = 0; p < NREQ; p = p + 1) begin : g_port
      a_lk_ready :
      assert property (@(posedge clk) disable iff (rst) lk_ready[p] |-> lk_valid[p] && init_done)
      else $error("tm_dup_table_chk: LOOKUP ready without a request or before init_done");

      a_verdict_open :
      assert property (@(posedge clk) disable iff (rst) vd_valid[p] |-> open_reg[p])
      else $error("tm_dup_table_chk: verdict with no accepted LOOKUP");

      a_single_open :
      assert property (@(posedge clk) disable iff (rst) lk_valid[p] && lk_ready[p] |-> !open_reg[p] || vd_valid[p])
      else $error("tm_dup_table_chk: LOOKUP taken while the previous one has no verdict");

      // a port with final LOOKUPs asks again from the cycle after the verdict
      a_final_after_verdict :
      assert property (@(posedge clk) disable iff (rst) lk_valid[p] && lk_final[p] |-> !open_reg[p])
      else $error("tm_dup_table_chk: final LOOKUP requested before the previous verdict was out");

      a_stale_not_forwarded :
      assert property (@(posedge clk) disable iff (rst)
          vd_valid[p] && vd_code[p*`TM_VD_W+:`TM_VD_W] == `TM_VD_STALE |-> !vd_forward[p])
      else $error("tm_dup_table_chk: stale frame forwarded");
    end

    // ring requesters only: the interlink waits while its deferrals are at
    // the limit, and a request in the cycle a sweep starts waits for the
    // sweep's end
    for (p = 0; p < 2; p = p + 1) begin : g_ring
      a_verdict_bound :
      assert property (@(posedge clk) disable iff (rst) $rose(
          lk_valid[p] && init_done && !sweep_start
      ) |-> ##[1:14] vd_valid[p])
      else $error("tm_dup_table_chk: verdict later than 14 cycles after the request");

      // final ring LOOKUPs are DANP's, where no ring LOOKUP is pending
      a_final_no_fate :
      assert property (@(posedge clk) disable iff (rst) fate_valid[p] |-> !final_reg[p])
      else $error("tm_dup_table_chk: fate given for a final LOOKUP");

      a_final_not_defer :
      assert property (@(posedge clk) disable iff (rst)
          vd_valid[p] && final_reg[p] |-> vd_code[p*`TM_VD_W+:`TM_VD_W] != `TM_VD_DEFER)
      else $error("tm_dup_table_chk: final ring LOOKUP deferred");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Issue within the window from arrival
  // ---------------------------------------------------------------------------
  // A request arrives when lk_valid rises, or when the initialization or a
  // sweep ends, and an interlink request when fewer than TM_IL_DEFER of its
  // deferrals are open.
  reg [6:0] waited_reg[0:NREQ-1];
  wire [NREQ-1:0] counted;

  wire il_full = &il_open;

  assign counted = lk_valid & ~lk_ready & {NREQ{init_done && !sweep_start}} & ~{il_full, 2'b00};

  integer r;
  always @(posedge clk) begin
    for (r = 0; r < NREQ; r = r + 1) begin
      if (rst || !counted[r]) waited_reg[r] <= 7'd0;
      else if (waited_reg[r] != 7'd127) waited_reg[r] <= waited_reg[r] + 1'b1;
    end
  end

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_window
      a_ring_window :
      assert property (@(posedge clk) disable iff (rst)
          counted[p] |-> waited_reg[p] < (lk_final[p] ? FINAL_WINDOW : RING_WINDOW))
      else $error("tm_dup_table_chk: ring LOOKUP not issued within its window");
    end
  endgenerate

  a_il_window :
  assert property (@(posedge clk) disable iff (rst) counted[`TM_PORT_IL] |-> waited_reg[`TM_PORT_IL] < IL_WINDOW)
  else $error("tm_dup_table_chk: interlink LOOKUP not issued within its window");

  // ---------------------------------------------------------------------------
  // Settlement strictly after every DEFER naming it
  // ---------------------------------------------------------------------------
  reg [NGEN-1:0] settled_reg[0:NREQ-1];
  integer q;

  always @(posedge clk) begin
    if (rst) begin
      for (q = 0; q < NREQ; q = q + 1) settled_reg[q] <= {NGEN{1'b0}};
    end else begin
      if (settle_valid) settled_reg[settle_port][settle_gen] <= 1'b1;
      if (|grant_lookup) settled_reg[lk_port][op_gen] <= 1'b0;
    end
  end

  generate
    for (p = 0; p < NREQ; p = p + 1) begin : g_defer
      wire [`TM_PORT_W-1:0] wport = vd_wait_port[p*`TM_PORT_W+:`TM_PORT_W];
      wire [`TM_GEN_W-1:0] wgen = vd_wait_gen[p*`TM_GEN_W+:`TM_GEN_W];
      wire defer = vd_valid[p] && vd_code[p*`TM_VD_W+:`TM_VD_W] == `TM_VD_DEFER;

      a_defer_first :
      assert property (@(posedge clk) disable iff (rst) defer |->
          !settled_reg[wport][wgen] && !(settle_valid && settle_port == wport && settle_gen == wgen))
      else $error("tm_dup_table_chk: DEFER returned at or after the settlement it waits for");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Committing register free before the port's next good fate
  // ---------------------------------------------------------------------------
  // A port holds one committing frame, so its COMMIT must issue before the
  // cycle of the port's next good fate. A COMMIT issued in that very cycle
  // would clear the new frame's register. The fate timing of the interface
  // specification (at least 9 cycles after the verdict) keeps them apart.
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_good
      a_commit_first :
      assert property (@(posedge clk) disable iff (rst) good_keep[p] |-> !good_held[p])
      else $error("tm_dup_table_chk: a good fate while the port's previous COMMIT is still queued");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // One valid copy of a source in its ways and the stash
  // ---------------------------------------------------------------------------
  a_one_copy :
  assert property (@(posedge clk) disable iff (rst) s2_valid && s2_kind != 2'd3 |-> $onehot0(
      {hit0, hit1, hit_st}
  ))
  else $error("tm_dup_table_chk: a source holds two valid entries");

  // ---------------------------------------------------------------------------
  // Entries in the sets of their source
  // ---------------------------------------------------------------------------
  // The masks come from the generated table that specifies the hash, so a
  // row written anywhere else than at its sources' set indexes is caught.
`include "tm_dup_hash.vh"

  function automatic [7:0] set_of(input [8*48-1:0] masks, input [47:0] src);
    integer i;
    for (i = 0; i < 8; i = i + 1) set_of[i] = ^(src & masks[48*i+:48]);
  endfunction

  generate
    for (p = 0; p < 4; p = p + 1) begin : g_set
      wire [ENT_W-1:0] entry0 = wr_row0[p*ENT_W+:ENT_W];
      wire [ENT_W-1:0] entry1 = wr_row1[p*ENT_W+:ENT_W];

      a_bank0_set :
      assert property (@(posedge clk) disable iff (rst) !sweep && wr_bank0 && entry0[0] |->
          set_of(HASH0_MASKS, entry0[48:1]) == addr0)
      else $error("tm_dup_table_chk: bank 0 way %0d written outside its source's set", p);

      a_bank1_set :
      assert property (@(posedge clk) disable iff (rst) !sweep && wr_bank1 && entry1[0] |->
          set_of(HASH1_MASKS, entry1[48:1]) == addr1)
      else $error("tm_dup_table_chk: bank 1 way %0d written outside its source's set", p);
    end
  endgenerate

  // rows read at the issued source's sets
  a_read_set :
  assert property (@(posedge clk) disable iff (rst) issue && !grant_scrub |->
      addr0 == set_of(HASH0_MASKS, op_src) && addr1 == set_of(HASH1_MASKS, op_src))
  else $error("tm_dup_table_chk: rows read outside the issued source's sets");

endmodule

bind tm_dup_table tm_dup_table_chk #(
    .ENT_W(ENT_W)
) u_chk (
    .clk         (clk),
    .rst         (rst),
    .init_done   (init_done),
    .lk_valid    (lk_valid),
    .lk_ready    (lk_ready),
    .lk_final    (lk_final),
    .fate_valid  (fate_valid),
    .il_open     (u_track.slot_wait_reg | u_track.slot_due_reg),
    .mk_valid    (mk_valid),
    .mk_ready    (mk_ready),
    .vd_valid    (vd_valid),
    .vd_code     (vd_code),
    .vd_forward  (vd_forward),
    .sweep_start (sweep_start),
    .vd_wait_port(vd_wait_port),
    .vd_wait_gen (vd_wait_gen),
    .settle_valid(settle_valid),
    .settle_port (settle_port),
    .settle_gen  (settle_gen),
    .issue       (issue),
    .grant_lookup(grant_lookup),
    .grant_scrub (grant_scrub),
    .op_src      (op_src),
    .lk_port     (lk_port),
    .op_gen      (op_gen),
    .s2_valid    (s2_valid_reg),
    .s2_kind     (s2_kind_reg),
    .hit0        (hit0),
    .hit1        (hit1),
    .hit_st      (hit_st),
    .good_held   (u_track.good_valid_reg),
    .good_keep   (u_track.keep),
    .sweep       (sweep),
    .wr_bank0    (wr_bank0),
    .wr_bank1    (wr_bank1),
    .addr0       (addr0),
    .addr1       (addr1),
    .wr_row0     (wr_row0),
    .wr_row1     (wr_row1)
);
