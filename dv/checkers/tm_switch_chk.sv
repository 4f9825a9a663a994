// =============================================================================
// tm_switch_chk.sv : assertions for tm_switch
// =============================================================================
`include "tm_defs.vh"

module tm_switch_chk (
    input wire                   clk,
    input wire                   rst,
    input wire                   init_done,
    input wire [  `TM_CELL_W:0]  free_cells,
    input wire [ `TM_NPORT-1:0]  s_in_valid,
    input wire [ `TM_NPORT-1:0]  s_in_ready,
    input wire [ `TM_NPORT-1:0]  s_in_sof,
    input wire [ `TM_NPORT-1:0]  s_in_eof,
    input wire [ `TM_NPORT-1:0]  m_eg_valid,
    input wire [ `TM_NPORT-1:0]  dec_valid,
    input wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc,
    input wire [ `TM_NPORT-1:0]  adm_valid,
    input wire                   adm_pick,
    input wire [           1:0]  adm_port,
    input wire [ `TM_NPORT-1:0]  res_valid,
    input wire                   quiet,

    // admission stages and per-cell state
    input wire                   adm_s2,
    input wire [          17:0]  pool_use,
    input wire [`TM_NPORT*`TM_NCLASS*12-1:0] reserve,
    input wire [           1:0]  adm_s2_port,
    input wire                   pc_go,
    input wire                   rc_adm_we,
    input wire [`TM_CELL_W-1:0]  rc_adm_head,
    input wire                   rc_we,
    input wire [`TM_CELL_W-1:0]  rc_waddr,
    input wire [           1:0]  rc_wdata,
    input wire                   rel_go,
    input wire [`TM_CELL_W-1:0]  rel_head,
    input wire                   r1_valid,
    input wire [`TM_CELL_W-1:0]  r1_head,
    input wire [           1:0]  r1_count,
    input wire                   hold_s2_il,
    input wire [`TM_CELL_W-1:0]  hold_s2_head,
    input wire                   hold_we,
    input wire [`TM_CELL_W-1:0]  hold_waddr,
    input wire [           1:0]  hold_wdata,
    input wire                   il_go_pf,
    input wire                   il_go_discard,
    input wire [  `TM_NPORT-1:0] flush,
    input wire                   il_sp_hold,
    input wire [`TM_CELL_W-1:0]  il_sp_head,
    input wire [`TM_STAT_W-1:0]  il_sp_status,
    input wire                   host_go_pf,
    input wire                   host_go_discard,
    input wire                   host_sp_hold,
    input wire [`TM_CELL_W-1:0]  host_sp_head,
    input wire [`TM_STAT_W-1:0]  host_sp_status,
    input wire [           1:0]  ring_push,
    input wire [2*`TM_STAT_W-1:0] ring_status
);

  // ---------------------------------------------------------------------------
  // Reset and initialization of the buffer, not the drain of a mode change
  // ---------------------------------------------------------------------------
  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> s_in_ready == 0)
  else $error("tm_switch_chk: ingress ready before initialization");

  a_no_egress_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> m_eg_valid == 0)
  else $error("tm_switch_chk: egress valid before initialization");

  // ---------------------------------------------------------------------------
  // Stream frames are held only at their first beat
  // ---------------------------------------------------------------------------
  // Inside a frame a stream ingress stalls only while its 8-word head FIFO is
  // full, which lasts while the writer waits for a spare cell (one pop in its
  // own slot every 8 cycles) and then for its staging register (written in
  // its slot, at most 8 cycles), or at a frame start for a record, which an
  // older frame frees within 16 cycles of its decision. Both waits together
  // stay within 32 cycles. A longer stall means a frame found no cell it was
  // precharged.
  localparam STALL_MAX = 32;

  genvar q;
  generate
    for (q = 2; q < `TM_NPORT; q = q + 1) begin : g_stream
      reg       open_reg;
      reg [5:0] stall_reg;
      wire      push = s_in_valid[q] && s_in_ready[q] && (open_reg || s_in_sof[q]);
      wire      stalled = open_reg && s_in_valid[q] && !s_in_ready[q];
      always @(posedge clk) begin
        if (rst) begin
          open_reg  <= 1'b0;
          stall_reg <= 6'd0;
        end else begin
          if (push) open_reg <= !s_in_eof[q];
          if (!stalled) stall_reg <= 6'd0;
          else if (stall_reg != 6'h3F) stall_reg <= stall_reg + 1'b1;
        end
      end
      a_stream_stall_bound :
      assert property (@(posedge clk) disable iff (rst) stall_reg <= STALL_MAX)
      else $error("tm_switch_chk: stream ingress %0d stalled inside a frame for more than %0d cycles", q, STALL_MAX);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Ring words are stored, or their frame ends bad
  // ---------------------------------------------------------------------------
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_ring
      reg  open_reg;
      reg  lost_reg;
      wire offered = init_done && s_in_valid[q] && (open_reg || s_in_sof[q]);
      wire stored = ring_push[q];
      wire edge_beat = s_in_sof[q] || s_in_eof[q];
      always @(posedge clk) begin
        if (rst) begin
          open_reg <= 1'b0;
          lost_reg <= 1'b0;
        end else begin
          if (offered && (stored || !edge_beat)) open_reg <= !s_in_eof[q];
          if (offered && !stored) lost_reg <= 1'b1;
          if (stored && s_in_eof[q]) lost_reg <= 1'b0;
        end
      end

      a_ring_edge_stored :
      assert property (@(posedge clk) disable iff (rst) offered && edge_beat |-> stored)
      else $error("tm_switch_chk: ring %0d frame start or end lost to a full head FIFO", q);

      a_ring_cut_ends_bad :
      assert property (@(posedge clk) disable iff (rst)
          stored && s_in_eof[q] && lost_reg |-> ring_status[q*`TM_STAT_W+`TM_STAT_TRUNC])
      else $error("tm_switch_chk: ring %0d frame lost a word and ended good", q);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // One admission answer per decision with a destination, within 5 cycles
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < `TM_NPORT; p = p + 1) begin : g_adm
      wire [3:0] dest = dec_desc[p*`TM_DESC_W+5+:4] & ~(4'b0001 << p);
      wire       asks = dec_valid[p] && dest != 4'd0;
      reg  [2:0] open_reg;
      reg  [2:0] age_reg;
      always @(posedge clk) begin
        if (rst) begin
          open_reg <= 3'd0;
          age_reg  <= 3'd0;
        end else begin
          open_reg <= open_reg + asks - adm_valid[p];
          if (open_reg + asks - adm_valid[p] == 0) age_reg <= 3'd0;
          else if (adm_valid[p]) age_reg <= 3'd0;
          else age_reg <= age_reg + 1'b1;
        end
      end
      a_adm_matched :
      assert property (@(posedge clk) disable iff (rst) adm_valid[p] |-> open_reg != 0 || asks)
      else $error("tm_switch_chk: admission answer without a decision on port %0d", p);
      a_adm_prompt :
      assert property (@(posedge clk) disable iff (rst) age_reg <= 3'd5)
      else $error("tm_switch_chk: admission answer later than 5 cycles on port %0d", p);
    end
  endgenerate

  // a port's next decision waits until its writer has taken the last result
  a_adm_fresh_record :
  assert property (@(posedge clk) disable iff (rst) adm_pick |-> !res_valid[adm_port])
  else $error("tm_switch_chk: port %0d admitted against a record already decided", adm_port);

  // ---------------------------------------------------------------------------
  // Admission stages
  // ---------------------------------------------------------------------------
  // stage 1 and stage 2 never hold decisions of the same port
  a_adm_stage_ports :
  assert property (@(posedge clk) disable iff (rst) adm_pick && adm_s2 |-> adm_port != adm_s2_port)
  else $error("tm_switch_chk: port %0d in both admission stages", adm_port);

  // The cells committed to the queues (occupancy or reservation, whichever is
  // larger) and the precharges of undecided stream frames never exceed the
  // shared pool, whatever the lag of the registered pool use. The host may
  // write reservations that add up to more than the buffer. The pool is then
  // empty, and no queue holds more than its reservation.
  localparam POOL_CELLS = `TM_NCELL - 21;

  reg     [17:0] reserve_sum;
  integer        queue;
  always @(*) begin
    reserve_sum = 18'd0;
    for (queue = 0; queue < `TM_NPORT * `TM_NCLASS; queue = queue + 1)
      reserve_sum = reserve_sum + reserve[queue*12+:12];
  end
  wire [17:0] pool_bound = reserve_sum > POOL_CELLS ? reserve_sum : POOL_CELLS;

  a_pool_not_overdrawn :
  assert property (@(posedge clk) disable iff (rst) init_done |-> pool_use <= pool_bound)
  else $error("tm_switch_chk: %0d cells committed against a pool of %0d", pool_use, pool_bound);

  a_adm_precharge_alone :
  assert property (@(posedge clk) disable iff (rst) pc_go |-> !adm_pick && !adm_s2)
  else $error("tm_switch_chk: precharge granted beside an admission stage");

  // ---------------------------------------------------------------------------
  // Reference counts: one write a cycle, no read of a count being set up, and
  // the count used by a release equals the last one written (forwarding)
  // ---------------------------------------------------------------------------
  reg [1:0] rc_shadow[0:`TM_NCELL-1];
  always @(posedge clk) if (rc_we) rc_shadow[rc_waddr] <= rc_wdata;

  a_rc_one_writer :
  assert property (@(posedge clk) disable iff (rst) !(rc_adm_we && r1_valid))
  else $error("tm_switch_chk: admission and release write the reference counts together");

  a_rc_no_read_of_new_frame :
  assert property (@(posedge clk) disable iff (rst) !(rc_adm_we && rel_go && rel_head == rc_adm_head))
  else $error("tm_switch_chk: release of head %0d while its count is written", rel_head);

  a_rc_forwarded :
  assert property (@(posedge clk) disable iff (rst) r1_valid |-> r1_count == rc_shadow[r1_head])
  else $error("tm_switch_chk: release of head %0d used count %0d, last written %0d", r1_head, r1_count,
              rc_shadow[r1_head]);

  a_rc_not_zero :
  assert property (@(posedge clk) disable iff (rst) r1_valid |-> r1_count != 2'd0)
  else $error("tm_switch_chk: release of head %0d with no copy left", r1_head);

  // ---------------------------------------------------------------------------
  // Hold state: a held interlink copy starts only when its current state says
  // settled and intact, and is discarded for its hold only when settled. The
  // flush of a mode change or a disabled port discards it also when intact,
  // but never unsettled.
  // ---------------------------------------------------------------------------
  reg [1:0] hold_shadow[0:`TM_NCELL-1];
  always @(posedge clk) if (hold_we) hold_shadow[hold_waddr] <= hold_wdata;

  // every interlink copy writes its row in the cycle after its stage 2
  a_hold_written :
  assert property (@(posedge clk) disable iff (rst) hold_s2_il |=> hold_we && hold_waddr == $past(hold_s2_head))
  else $error("tm_switch_chk: no hold state written for interlink copy %0d", $past(hold_s2_head));

  a_hold_start_settled :
  assert property (@(posedge clk) disable iff (rst) il_go_pf && il_sp_hold |-> hold_shadow[il_sp_head] == 2'b00)
  else $error("tm_switch_chk: held copy %0d started with hold state %b", il_sp_head, hold_shadow[il_sp_head]);

  a_hold_discard_settled :
  assert property (@(posedge clk) disable iff (rst)
                   il_go_discard && il_sp_hold && il_sp_status == 0 |->
                   hold_shadow[il_sp_head] == 2'b01 || (flush[`TM_DEST_IL] && hold_shadow[il_sp_head] == 2'b00))
  else $error("tm_switch_chk: held copy %0d discarded with hold state %b", il_sp_head, hold_shadow[il_sp_head]);

  // the same for a held host copy (a frame with no interlink copy)
  a_host_hold_start_settled :
  assert property (@(posedge clk) disable iff (rst) host_go_pf && host_sp_hold |-> hold_shadow[host_sp_head] == 2'b00)
  else $error("tm_switch_chk: held host copy %0d started with hold state %b", host_sp_head,
              hold_shadow[host_sp_head]);

  a_host_hold_discard_settled :
  assert property (@(posedge clk) disable iff (rst)
                   host_go_discard && host_sp_hold && host_sp_status == 0 |->
                   hold_shadow[host_sp_head] == 2'b01 || (flush[`TM_DEST_HOST] && hold_shadow[host_sp_head] == 2'b00))
  else $error("tm_switch_chk: held host copy %0d discarded with hold state %b", host_sp_head,
              hold_shadow[host_sp_head]);

  // ---------------------------------------------------------------------------
  // Cells conserved whenever nothing is in flight
  // ---------------------------------------------------------------------------
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) init_done && quiet |-> free_cells == `TM_NCELL)
  else $error("tm_switch_chk: %0d cells free with nothing held", free_cells);

endmodule

bind tm_switch tm_switch_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .init_done (init_ok),
    .free_cells(free_cells),
    .s_in_valid(s_in_valid),
    .s_in_ready(s_in_ready),
    .s_in_sof  (s_in_sof),
    .s_in_eof  (s_in_eof),
    .m_eg_valid(m_eg_valid),
    .dec_valid (dec_valid),
    .dec_desc  (dec_desc),
    .adm_valid (adm_valid),
    .adm_pick  (u_admit.pick),
    .adm_port  (u_admit.pp),
    .res_valid (u_admit.res_valid),
    .adm_s2       (u_admit.s2),
    .pool_use     (u_admit.part_sum[0] + u_admit.part_sum[1] + u_admit.part_sum[2] + u_admit.part_sum[3] +
                   {5'd0, u_admit.precharge_reg}),
    .reserve      (u_admit.reserve_reg),
    .adm_s2_port  (u_admit.s2_port),
    .pc_go        (u_admit.u_stream.pc_go),
    .rc_adm_we    (u_admit.u_release.rc_wr_valid_reg),
    .rc_adm_head  (u_admit.u_release.rc_wr_head_reg),
    .rc_we        (u_admit.u_release.rc_we),
    .rc_waddr     (u_admit.u_release.rc_waddr),
    .rc_wdata     (u_admit.u_release.rc_wdata),
    .rel_go       (u_admit.u_release.rel_go),
    .rel_head     (u_admit.u_release.r_head),
    .r1_valid     (u_admit.u_release.r1_valid),
    .r1_head      (u_admit.u_release.r1_head),
    .r1_count     (u_admit.u_release.r1_count),
    .hold_s2_il   (u_admit.u_hold.s2_valid && u_admit.u_hold.s2_il),
    .hold_s2_head (u_admit.u_hold.s2_head),
    .hold_we      (u_admit.u_hold.hold_we),
    .hold_waddr   (u_admit.u_hold.hold_waddr),
    .hold_wdata   (u_admit.u_hold.hold_wdata),
    .il_go_pf     (g_eg[2].u_egress.go_pf),
    .il_go_discard(g_eg[2].u_egress.go_discard),
    .flush        (flush_eg_reg),
    .il_sp_hold   (g_eg[2].u_egress.sp_hold),
    .il_sp_head   (g_eg[2].u_egress.pf_head[g_eg[2].u_egress.sel_pf]),
    .il_sp_status (g_eg[2].u_egress.sp_end[g_eg[2].u_egress.E_STAT+:`TM_STAT_W]),
    .host_go_pf     (g_eg[3].u_egress.go_pf),
    .host_go_discard(g_eg[3].u_egress.go_discard),
    .host_sp_hold   (g_eg[3].u_egress.sp_hold),
    .host_sp_head   (g_eg[3].u_egress.pf_head[g_eg[3].u_egress.sel_pf]),
    .host_sp_status (g_eg[3].u_egress.sp_end[g_eg[3].u_egress.E_STAT+:`TM_STAT_W]),
    .ring_push      ({g_in[1].push, g_in[0].push}),
    .ring_status    ({g_in[1].status, g_in[0].status}),
    .quiet     (!(|fr_valid) && !(|rel_valid) && !(|enq_valid) && !(|dec_valid) && !u_admit.u_release.r1_valid &&
                (u_buffer.fq_count == 0) &&
                g_eg[0].q_empty && g_eg[1].q_empty && g_eg[2].q_empty && g_eg[3].q_empty &&
                (g_eg[0].u_egress.src_reg == 0) && (g_eg[1].u_egress.src_reg == 0) &&
                (g_eg[2].u_egress.src_reg == 0) && (g_eg[3].u_egress.src_reg == 0) &&
                (g_in[0].u_writer.rec_wp_reg == g_in[0].u_writer.rec_rp_reg) &&
                (g_in[1].u_writer.rec_wp_reg == g_in[1].u_writer.rec_rp_reg) &&
                (g_in[2].u_writer.rec_wp_reg == g_in[2].u_writer.rec_rp_reg) &&
                (g_in[3].u_writer.rec_wp_reg == g_in[3].u_writer.rec_rp_reg))
);
