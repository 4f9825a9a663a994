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
    input wire [           1:0]  adm_s2_port,
    input wire [           3:0]  adm_s2_accept,
    input wire [`TM_CLASS_W-1:0] adm_s2_class,
    input wire [           6:0]  adm_s2_charge,
    input wire [`TM_NPORT*`TM_NCLASS*12-1:0] occupancy,
    input wire [          12:0]  precharge,
    input wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    input wire [  `TM_LEN_W-1:0] cfg_max_len,
    input wire                   cfg_store_ring,
    input wire                   pc_go,
    input wire [           8:0]  pc_amount,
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
    input wire [2*`TM_STAT_W-1:0] ring_status,

    // stream grants, their amounts in grant order, and their returns
    input wire [           5:0]  pc_wp,
    input wire [           5:0]  pc_rp,
    input wire [         8*13-1:0] pc_fifo,
    input wire [          12:0]  pc_back_reg,
    input wire [           1:0]  pc_gnt,
    input wire [           1:0]  granted,
    input wire [           1:0]  start_return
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

  a_adm_precharge_alone :
  assert property (@(posedge clk) disable iff (rst) pc_go |-> !adm_pick && !adm_s2)
  else $error("tm_switch_chk: precharge granted beside an admission stage");

  // ---------------------------------------------------------------------------
  // Shared pool
  // ---------------------------------------------------------------------------
  // The committed cells are, over every queue, the larger of its occupancy
  // and its reservation, plus the precharges held for stream frames. A ring
  // copy that takes cells beyond its reservation, and a precharge grant, must
  // leave them within the pool. The host may raise a reservation at any time,
  // which can push the committed cells past the pool with nothing admitted,
  // so the pool is checked at each admission and grant, not as a bound.
  //
  // Admission works from registered copies of QUEUE and MAX_LEN that lag
  // the write by up to four cycles, so over that window a queue counts its
  // lowest recent reservation in the committed cells and its highest when the
  // cells taken by a copy are worked out, and the pool is its largest recent
  // size.
  localparam NQ         = `TM_NPORT * `TM_NCLASS;
  localparam POOL_FULL  = `TM_NCELL - 21;
  localparam CFG_WINDOW = 4;

  function [6:0] cells_of;
    input [13:0] len;
    begin
      if (len <= 14'd44) cells_of = 7'd1;
      else cells_of = 7'd1 + ((len - 14'd44 + 14'd63) >> 6);
    end
  endfunction

  // recent reservations and pool sizes
  reg [NQ*12-1:0] reserve_seen[1:CFG_WINDOW];
  reg [     17:0] pool_seen   [1:CFG_WINDOW];
  wire [17:0] pool_now = POOL_FULL - (cfg_store_ring ? 2 * cells_of(cfg_max_len - 14'd4) : 18'd0);
  integer age;
  always @(posedge clk) begin
    reserve_seen[1] <= cfg_reserve;
    pool_seen[1]    <= pool_now;
    for (age = 2; age <= CFG_WINDOW; age = age + 1) begin
      reserve_seen[age] <= reserve_seen[age-1];
      pool_seen[age]    <= pool_seen[age-1];
    end
  end

  reg     [11:0] reserve_low [0:NQ-1];
  reg     [11:0] reserve_high[0:NQ-1];
  reg     [11:0] reserve_then;
  reg     [17:0] pool_high;
  reg     [17:0] committed;
  reg     [17:0] taken;
  reg     [11:0] held;
  reg     [11:0] grown;
  reg     [ 4:0] slot;
  integer        queue;
  integer        egress;
  always @(*) begin
    pool_high = pool_now;
    for (age = 1; age <= CFG_WINDOW; age = age + 1)
      if (pool_seen[age] > pool_high) pool_high = pool_seen[age];

    committed = {5'd0, precharge};
    for (queue = 0; queue < NQ; queue = queue + 1) begin
      reserve_low[queue]  = cfg_reserve[queue*12+:12];
      reserve_high[queue] = cfg_reserve[queue*12+:12];
      for (age = 1; age <= CFG_WINDOW; age = age + 1) begin
        reserve_then = reserve_seen[age][queue*12+:12];
        if (reserve_then < reserve_low[queue]) reserve_low[queue] = reserve_then;
        if (reserve_then > reserve_high[queue]) reserve_high[queue] = reserve_then;
      end
      held      = occupancy[queue*12+:12];
      committed = committed + (held > reserve_low[queue] ? held : reserve_low[queue]);
    end

    // cells above the reservation that stage 2 adds, over its accepted copies
    taken = 18'd0;
    for (egress = 0; egress < `TM_NPORT; egress = egress + 1) begin
      slot  = {egress[1:0], adm_s2_class};
      held  = occupancy[slot*12+:12];
      grown = held + adm_s2_charge;
      if (adm_s2_accept[egress] && grown > reserve_high[slot])
        taken = taken + grown - (held > reserve_high[slot] ? held : reserve_high[slot]);
    end
  end

  wire ring_s2 = adm_s2 && !adm_s2_port[1];

  a_pool_admit_within :
  assert property (@(posedge clk) disable iff (rst) ring_s2 && taken != 0 |-> committed + taken <= pool_high)
  else $error("tm_switch_chk: ring port %0d admitted %0d pool cells with %0d committed against a pool of %0d",
              adm_s2_port, taken, committed, pool_high);

  a_pool_precharge_within :
  assert property (@(posedge clk) disable iff (rst) pc_go |-> committed + pc_amount <= pool_high)
  else $error("tm_switch_chk: precharge of %0d cells granted with %0d committed against a pool of %0d",
              pc_amount, committed, pool_high);

  // ---------------------------------------------------------------------------
  // Precharge held for stream grants
  // ---------------------------------------------------------------------------
  // The precharge equals the amounts granted and not yet decided, which each
  // stream keeps in grant order. A grant given back leaves its stream's list
  // at once, but is taken off the precharge one cycle later, while it stands
  // in pc_back_reg.
  reg [12:0] granted_sum;
  reg [ 2:0] pc_count   [0:1];
  reg [ 2:0] pc_slot;
  integer    stream;
  integer    entry;
  always @(*) begin
    granted_sum = 13'd0;
    for (stream = 0; stream < 2; stream = stream + 1) begin
      pc_count[stream] = pc_wp[stream*3+:3] - pc_rp[stream*3+:3];
      for (entry = 0; entry < 4; entry = entry + 1) begin
        pc_slot = pc_rp[stream*3+:3] + entry[2:0];
        if (entry < pc_count[stream])
          granted_sum = granted_sum + pc_fifo[{stream[0], pc_slot[1:0]}*13+:13];
      end
    end
  end

  a_pc_list_bound :
  assert property (@(posedge clk) disable iff (rst) pc_count[0] <= 3'd4 && pc_count[1] <= 3'd4)
  else $error("tm_switch_chk: %0d interlink and %0d host grants listed, at most 4 each", pc_count[0],
              pc_count[1]);

  a_precharge_granted :
  assert property (@(posedge clk) disable iff (rst) precharge == granted_sum + pc_back_reg)
  else $error("tm_switch_chk: precharge %0d cells, %0d granted and listed, %0d being given back",
              precharge, granted_sum, pc_back_reg);

  // A stream ingress asks only while it holds no grant, so a grant never
  // meets another, and a return always finds the grant it gives back.
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_grant
      a_grant_single :
      assert property (@(posedge clk) disable iff (rst) pc_gnt[q] |-> !granted[q])
      else $error("tm_switch_chk: stream %0d granted while it holds a grant", q + 2);

      a_return_held :
      assert property (@(posedge clk) disable iff (rst) start_return[q] |-> granted[q])
      else $error("tm_switch_chk: stream %0d returned a grant it does not hold", q + 2);

      a_return_clears :
      assert property (@(posedge clk) disable iff (rst) start_return[q] |=> !granted[q])
      else $error("tm_switch_chk: stream %0d holds a grant after its return", q + 2);
    end
  endgenerate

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
    .adm_s2_port  (u_admit.s2_port),
    .adm_s2_accept(u_admit.acc),
    .adm_s2_class (u_admit.s2_cls),
    .adm_s2_charge(u_admit.s2_charge),
    .occupancy    (u_admit.occ_bus),
    .precharge    (u_admit.precharge_reg),
    .cfg_reserve  (cfg_reserve),
    .cfg_max_len  (cfg_max_len),
    .cfg_store_ring(cfg_store_ring),
    .pc_go        (u_admit.u_stream.pc_go),
    .pc_amount    (u_admit.u_stream.pc_amount),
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
    .il_sp_hold   (g_eg[2].u_egress.pf_hold[g_eg[2].u_egress.sel_pf]),
    .il_sp_head   (g_eg[2].u_egress.pf_head[g_eg[2].u_egress.sel_pf]),
    .il_sp_status (g_eg[2].u_egress.sp_end[g_eg[2].u_egress.E_STAT+:`TM_STAT_W]),
    .host_go_pf     (g_eg[3].u_egress.go_pf),
    .host_go_discard(g_eg[3].u_egress.go_discard),
    .host_sp_hold   (g_eg[3].u_egress.pf_hold[g_eg[3].u_egress.sel_pf]),
    .host_sp_head   (g_eg[3].u_egress.pf_head[g_eg[3].u_egress.sel_pf]),
    .host_sp_status (g_eg[3].u_egress.sp_end[g_eg[3].u_egress.E_STAT+:`TM_STAT_W]),
    .ring_push      ({g_in[1].push, g_in[0].push}),
    .ring_status    ({g_in[1].status, g_in[0].status}),
    .pc_wp          ({u_admit.u_stream.pc_wp[1], u_admit.u_stream.pc_wp[0]}),
    .pc_rp          ({u_admit.u_stream.pc_rp[1], u_admit.u_stream.pc_rp[0]}),
    .pc_fifo        ({u_admit.u_stream.pc_fifo_amount[7], u_admit.u_stream.pc_fifo_amount[6],
                      u_admit.u_stream.pc_fifo_amount[5], u_admit.u_stream.pc_fifo_amount[4],
                      u_admit.u_stream.pc_fifo_amount[3], u_admit.u_stream.pc_fifo_amount[2],
                      u_admit.u_stream.pc_fifo_amount[1], u_admit.u_stream.pc_fifo_amount[0]}),
    .pc_back_reg    (u_admit.u_stream.pc_back_reg),
    .pc_gnt         (pc_gnt),
    .granted        ({g_in[3].granted_reg, g_in[2].granted_reg}),
    .start_return   (s_start_return),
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
