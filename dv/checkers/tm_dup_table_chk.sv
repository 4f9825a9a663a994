// =============================================================================
// tm_dup_table_chk.sv : assertions for tm_dup_table
// =============================================================================
`include "tm_defs.vh"

module tm_dup_table_chk (
    input wire                           clk,
    input wire                           rst,
    input wire                           init_done,
    input wire [           `TM_NREQ-1:0] lk_valid,
    input wire [           `TM_NREQ-1:0] lk_ready,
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
    input wire [         `TM_PORT_W-1:0] lk_port,
    input wire [          `TM_GEN_W-1:0] op_gen,
    input wire                           s2_valid,
    input wire [                    1:0] s2_kind,
    input wire [                    3:0] hit0,
    input wire [                    3:0] hit1,
    input wire [                   15:0] hit_st
);

  localparam NREQ = `TM_NREQ;
  localparam NGEN = 1 << `TM_GEN_W;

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

  always @(posedge clk) begin
    if (rst) open_reg <= {NREQ{1'b0}};
    else open_reg <= (open_reg & ~vd_valid) | (lk_valid & lk_ready);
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

      a_stale_not_forwarded :
      assert property (@(posedge clk) disable iff (rst)
          vd_valid[p] && vd_code[p*`TM_VD_W+:`TM_VD_W] == `TM_VD_STALE |-> !vd_forward[p])
      else $error("tm_dup_table_chk: stale frame forwarded");
    end

    // ring requesters only: the interlink waits while its deferral is open,
    // and a request in the cycle a sweep starts waits for the sweep's end
    for (p = 0; p < 2; p = p + 1) begin : g_ring
      a_verdict_bound :
      assert property (@(posedge clk) disable iff (rst) $rose(
          lk_valid[p] && init_done && !sweep_start
      ) |-> ##[1:14] vd_valid[p])
      else $error("tm_dup_table_chk: verdict later than 14 cycles after the request");
    end
  endgenerate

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
  // One valid copy of a source in its ways and the stash
  // ---------------------------------------------------------------------------
  a_one_copy :
  assert property (@(posedge clk) disable iff (rst) s2_valid && s2_kind != 2'd3 |-> $onehot0(
      {hit0, hit1, hit_st}
  ))
  else $error("tm_dup_table_chk: a source holds two valid entries");

endmodule

bind tm_dup_table tm_dup_table_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .init_done   (init_done),
    .lk_valid    (lk_valid),
    .lk_ready    (lk_ready),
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
    .lk_port     (lk_port),
    .op_gen      (op_gen),
    .s2_valid    (s2_valid_reg),
    .s2_kind     (s2_kind_reg),
    .hit0        (hit0),
    .hit1        (hit1),
    .hit_st      (hit_st)
);
