// =============================================================================
// tm_admit.v : admission, queue occupancy, reference counts and holds
// =============================================================================
`include "tm_defs.vh"

module tm_admit (
    input wire clk,
    input wire rst,

    input  wire [              `TM_NPORT-1:0] cfg_port_enable,
    input  wire [              `TM_LEN_W-1:0] cfg_max_len,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit,
    output wire [                        6:0] max_cells,

    // decisions
    input  wire [           `TM_NPORT-1:0] dec_valid,
    input  wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc,
    output reg  [           `TM_NPORT-1:0] adm_valid,
    output reg  [ `TM_NPORT*`TM_NPORT-1:0] adm_drop,
    output reg  [`TM_NPORT*`TM_NCLASS-1:0] ev_tail_drop,
    input  wire                            settle_valid,
    input  wire [          `TM_PORT_W-1:0] settle_port,
    input  wire [           `TM_GEN_W-1:0] settle_gen,
    input  wire                            settle_ok,

    // oldest undecided frame of each writer
    input  wire [           `TM_NPORT-1:0] und_valid,
    input  wire [`TM_NPORT*`TM_CELL_W-1:0] und_head,
    input  wire [           `TM_NPORT-1:0] und_done,
    input  wire [           `TM_NPORT-1:0] und_empty,
    input  wire [         `TM_NPORT*7-1:0] und_ncells,
    input  wire [           `TM_NPORT-1:0] und_held,
    input  wire [         `TM_NPORT*3-1:0] und_tag,
    output reg  [           `TM_NPORT-1:0] res_valid,
    output reg  [                     3:0] res_bufmask,
    output reg  [                     6:0] res_charge,

    // head FIFO holds of the ring ingresses, bypass of the ring egresses
    input wire [1:0] bp_holding,
    input wire [5:0] bp_tag,
    output reg [1:0] bp_go,
    output reg [1:0] bp_drop,
    input wire [1:0] byp_ready,
    output reg [1:0] byp_go,
    output reg [`TM_DESC_W-1:0] byp_desc,

    // descriptor store and queues
    output reg                   dw_valid,
    output reg [ `TM_CELL_W-1:0] dw_head,
    output reg [ `TM_DESC_W+6:0] dw_data,
    output reg [  `TM_NPORT-1:0] enq_valid,
    output reg [`TM_CLASS_W-1:0] enq_class,
    output reg [ `TM_CELL_W-1:0] enq_head,
    output reg                   sq_clr,
    output reg [ `TM_CELL_W-1:0] sq_clr_head,

    // precharge of interlink and host frames, host class at the first beat
    input  wire [            1:0] pc_req,
    input  wire [`TM_CLASS_W-1:0] pc_class,
    output reg  [            1:0] pc_gnt,

    // releases from the egresses
    input  wire [            `TM_NPORT-1:0] rel_valid,
    input  wire [ `TM_NPORT*`TM_CELL_W-1:0] rel_head,
    input  wire [ `TM_NPORT*`TM_CELL_W-1:0] rel_tail,
    input  wire [          `TM_NPORT*7-1:0] rel_ncells,
    input  wire [`TM_NPORT*`TM_CLASS_W-1:0] rel_class,
    input  wire [          `TM_NPORT*7-1:0] rel_charge,
    output reg  [            `TM_NPORT-1:0] rel_ready,

    output reg                   fr_valid,
    output reg  [`TM_CELL_W-1:0] fr_head,
    output reg  [`TM_CELL_W-1:0] fr_tail,
    output reg  [           6:0] fr_ncells,
    input  wire                  fr_ready,

    // hold state of an interlink prefetch head, one cycle after its address
    input  wire [`TM_CELL_W-1:0] hold_head,
    output wire                  hold_wait,
    output wire                  hold_drop
);

  localparam CW = `TM_CELL_W;
  localparam NQ = `TM_NPORT * `TM_NCLASS;
  localparam DW = `TM_DESC_W;
  localparam NCAM = 8;
  localparam OW = 12;
  localparam HW = 14;
  localparam PW = 18;
  localparam SW = 9;

  // cells outside the shared pool: the free-list sentinel, the writers'
  // spares and the two ring reserves
  localparam POOL_TOTAL = `TM_NCELL - 1 - 8 - 12;
  localparam [PW-1:0] POOL_LIMIT = POOL_TOTAL;

  function [6:0] cells_of;
    input [13:0] len;
    reg [13:0] rest;
    begin
      if (len <= 14'd44) cells_of = 7'd1;
      else begin
        rest     = len - 14'd44 + 14'd63;
        cells_of = 7'd1 + rest[12:6];
      end
    end
  endfunction

  // Static configuration is registered at the input so that no admission path
  // starts at a configuration port. A change takes effect one cycle later.
  reg [6:0] max_cells_reg;
  reg [NQ*12-1:0] reserve_reg;
  reg [NQ*12-1:0] limit_reg;
  reg [2:0] port_enable_reg;
  reg [8:0] max_x2_reg;
  reg [8:0] max_x3_reg;
  always @(posedge clk) begin
    max_cells_reg   <= cells_of(cfg_max_len - 14'd4);
    max_x2_reg      <= {1'b0, max_cells_reg, 1'b0};
    max_x3_reg      <= {1'b0, max_cells_reg, 1'b0} + {2'b00, max_cells_reg};
    reserve_reg     <= cfg_reserve;
    limit_reg       <= cfg_limit;
    port_enable_reg <= cfg_port_enable[2:0];
  end
  assign max_cells = max_cells_reg;

  // ---------------------------------------------------------------------------
  // Hold table
  // ---------------------------------------------------------------------------
  reg                 cam_valid     [0:NCAM-1];
  reg [          1:0] cam_port      [0:NCAM-1];
  reg [          3:0] cam_gen       [0:NCAM-1];
  reg                 cam_settled   [0:NCAM-1];
  reg                 cam_ok        [0:NCAM-1];
  reg                 cam_linked    [0:NCAM-1];
  reg                 cam_orphan    [0:NCAM-1];
  reg [       CW-1:0] cam_head      [0:NCAM-1];

  // allocation at the decision input: A takes the lowest free entry, B the highest
  reg     [2:0] cam_lo;
  reg     [2:0] cam_hi;
  reg           cam_lo_ok;
  reg           cam_hi_ok;
  integer       c;
  always @(*) begin
    cam_lo    = 3'd0;
    cam_hi    = 3'd0;
    cam_lo_ok = 1'b0;
    cam_hi_ok = 1'b0;
    for (c = NCAM - 1; c >= 0; c = c - 1) begin
      if (!cam_valid[c]) begin
        cam_lo    = c[2:0];
        cam_lo_ok = 1'b1;
      end
    end
    for (c = 0; c < NCAM; c = c + 1) begin
      if (!cam_valid[c]) begin
        cam_hi    = c[2:0];
        cam_hi_ok = 1'b1;
      end
    end
  end

  wire [DW-1:0] desc_a = dec_desc[0*DW+:DW];
  wire [DW-1:0] desc_b = dec_desc[1*DW+:DW];
  wire [3:0] dest_a = desc_a[`TM_DESC_DEST];
  wire [3:0] dest_b = desc_b[`TM_DESC_DEST];
  wire want_a = dec_valid[0] && desc_a[`TM_DESC_HOLD] && dest_a[`TM_DEST_IL];
  wire want_b = dec_valid[1] && desc_b[`TM_DESC_HOLD] && dest_b[`TM_DEST_IL];
  wire got_a = want_a && cam_lo_ok;
  wire got_b = want_b && cam_hi_ok && !(got_a && cam_lo == cam_hi);

  // a settlement in the cycle of its decision is kept with the new entry
  wire settle_a = settle_valid && desc_a[`TM_DESC_HOLD_PORT] == settle_port &&
                  desc_a[`TM_DESC_HOLD_GEN] == settle_gen;
  wire settle_b = settle_valid && desc_b[`TM_DESC_HOLD_PORT] == settle_port &&
                  desc_b[`TM_DESC_HOLD_GEN] == settle_gen;

  // settled entries of linked frames write their outcome back, lowest first
  reg     [2:0] wb_entry;
  reg           wb_any;
  integer       w;
  always @(*) begin
    wb_entry = 3'd0;
    wb_any   = 1'b0;
    for (w = NCAM - 1; w >= 0; w = w - 1) begin
      if (cam_valid[w] && cam_linked[w] && cam_settled[w]) begin
        wb_entry = w[2:0];
        wb_any   = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision FIFOs, two deep per port
  // ---------------------------------------------------------------------------
  reg [DW-1:0] dq_desc[0:`TM_NPORT*2-1];
  reg [2:0] dq_cam[0:`TM_NPORT*2-1];
  reg dq_camok[0:`TM_NPORT*2-1];
  reg [6:0] dq_cells[0:`TM_NPORT*2-1];
  reg [1:0] dq_wp[0:`TM_NPORT-1];
  reg [1:0] dq_rp[0:`TM_NPORT-1];

  // Every decision is registered in its FIFO before it is picked, so no
  // admission path starts at a decision port. The ring ports go first.
  //
  // Admission takes two stages. Stage 1 (pick) selects the decision and the
  // occupancy of its class at each egress and registers the needs and the
  // reservation and limit tests. Stage 2 (s2) checks the shared pool and
  // updates the occupancy. A pick is never made in the cycle after a pick,
  // so stage 1 always reads an occupancy that stage 2 has finished with.
  //
  // The pick is registered one cycle ahead. A port is not picked again until
  // its writer has seen the previous result, because until then the oldest
  // undecided record is still the frame just admitted. The port of the pick
  // is held through stage 2, which reads the same FIFO entry.
  reg pick;
  reg s2;
  reg s2_last;
  reg [1:0] pp;
  reg [1:0] rr_reg;
  reg [1:0] rr_next;
  reg [3:0] ready_next;
  reg pick_next;
  reg [1:0] pp_next;
  reg [1:0] wp_next;
  reg [1:0] rp_next;
  integer y;
  always @(*) begin
    rr_next = rr_reg;
    if (pick) rr_next[pp[1]] = !pp[0];
    for (y = 0; y < `TM_NPORT; y = y + 1) begin
      wp_next = dq_wp[y] + {1'b0, dec_valid[y]};
      rp_next = dq_rp[y] + {1'b0, s2 && pp == y[1:0]};
      ready_next[y] = (wp_next != rp_next) && und_valid[y] && !((pick || s2) && pp == y[1:0]) &&
          !res_valid[y];
    end

    pick_next = !pick;
    pp_next   = pp;
    if (ready_next[1:0] == 2'b11) pp_next = {1'b0, rr_next[0]};
    else if (ready_next[0]) pp_next = 2'd0;
    else if (ready_next[1]) pp_next = 2'd1;
    else if (ready_next[3:2] == 2'b11) pp_next = {1'b1, rr_next[1]};
    else if (ready_next[2]) pp_next = 2'd2;
    else if (ready_next[3]) pp_next = 2'd3;
    else pick_next = 1'b0;
    if (pick) pp_next = pp;
  end

  wire [2:0] dslot = {pp, dq_rp[pp][0]};
  wire [DW-1:0] d = dq_desc[dslot];

  // Each arriving decision's cell count from LEN is formed before the pick
  // and kept in the FIFO with it, which keeps the length arithmetic off the
  // admission path. An unknown length is charged as a maximum frame.
  reg [DW-1:0] arriving;
  reg [6:0] len_cells[0:`TM_NPORT-1];
  reg [3:2] stream_asks;
  integer n;
  always @(*) begin
    for (n = 0; n < `TM_NPORT; n = n + 1) begin
      arriving = dec_desc[n*DW+:DW];
      len_cells[n] = (arriving[`TM_DESC_LEN] != 0) ? cells_of(arriving[`TM_DESC_LEN]) :
          max_cells_reg;
    end
    for (n = 2; n < `TM_NPORT; n = n + 1) begin
      arriving = dec_desc[n*DW+:DW];
      stream_asks[n] = (arriving[`TM_DESC_DEST] & ~(4'b0001 << n)) != 4'd0;
    end
  end
  wire [6:0] d_cells = dq_cells[dslot];
  wire d_camok = dq_camok[dslot];
  wire [2:0] d_cam = dq_cam[dslot];

  // ---------------------------------------------------------------------------
  // Occupancy and shared pool
  // ---------------------------------------------------------------------------
  reg [OW-1:0] occ[0:NQ-1];
  reg signed [HW-1:0] room_res_reg[0:NQ-1];
  reg signed [HW-1:0] room_lim_reg[0:NQ-1];

  // The committed cells, the sum over the queues of the occupancy or the
  // reservation, whichever is larger, are added in two registered steps and
  // so lag the occupancy by two cycles. The needs of the two latest stage-2
  // admissions cover the lag. A release shows late, which only makes the
  // pool look fuller.
  reg [PW-1:0] part_reg[0:`TM_NPORT-1];
  reg [PW-1:0] committed_reg;
  reg [SW-1:0] need1_reg;
  reg [SW-1:0] need2_reg;
  reg [12:0] precharge_reg;
  reg [PW-1:0] part_sum[0:`TM_NPORT-1];
  reg [11:0] larger;
  integer m;
  integer k;
  always @(*) begin
    for (m = 0; m < `TM_NPORT; m = m + 1) begin
      part_sum[m] = {PW{1'b0}};
      for (k = 0; k < `TM_NCLASS; k = k + 1) begin
        larger = (occ[m*8+k] > reserve_reg[(m*8+k)*12+:12]) ? occ[m*8+k] :
            reserve_reg[(m*8+k)*12+:12];
        part_sum[m] = part_sum[m] + {{(PW - 12) {1'b0}}, larger};
      end
    end
  end

  wire [PW-1:0] pool_used = committed_reg + {{(PW - SW) {1'b0}}, need1_reg} +
                            {{(PW - SW) {1'b0}}, need2_reg} + {{(PW - 13) {1'b0}}, precharge_reg};
  wire [PW-1:0] pool_left = POOL_LIMIT - pool_used;
  reg [PW-1:0] free_reg;
  reg [SW-1:0] free_small_reg;

  // suffix sums of each egress's occupancy from a class up, for the stream tests
  reg [OW+2:0] above[0:NQ-1];
  integer a;
  integer u;
  always @(*) begin
    for (a = 0; a < `TM_NPORT; a = a + 1) begin
      above[a*8+7] = {3'd0, occ[a*8+7]};
      for (u = 6; u >= 0; u = u - 1) above[a*8+u] = above[a*8+u+1] + {3'd0, occ[a*8+u]};
    end
  end

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  // The reference counts sit in a RAM with a registered read. A release is
  // taken in stage R0, which reads the count, and decremented in R1. A count
  // written in R1 and read again in the same cycle is forwarded. The count of
  // an admitted frame is written in the cycle after stage 2, so no release
  // is taken in stage 2, which keeps that cycle's write port free.
  reg     [ 1:0] rel_rr_reg;
  reg            rel_pick;
  reg     [ 1:0] rel_e;
  reg     [ 1:0] rel_idx;
  integer        q;
  always @(*) begin
    rel_pick = 1'b0;
    rel_e    = 2'd0;
    for (q = 3; q >= 0; q = q - 1) begin
      rel_idx = rel_rr_reg + q[1:0];
      if (rel_valid[rel_idx]) begin
        rel_pick = 1'b1;
        rel_e    = rel_idx;
      end
    end
  end

  reg r1_valid;
  reg [CW-1:0] r1_head;
  reg [CW-1:0] r1_tail;
  reg [6:0] r1_ncells;
  reg r1_fwd;
  reg [1:0] r1_fwd_count;
  wire [1:0] rc_rdata;
  wire [1:0] r1_count = r1_fwd ? r1_fwd_count : rc_rdata;
  wire r1_last = r1_valid && (r1_count == 2'd1);

  wire [CW-1:0] r_head = rel_head[rel_e*CW+:CW];
  wire rel_go = rel_pick && !s2 && !(fr_valid && !fr_ready) && !r1_last;
  wire [4:0] rel_q = {rel_e, rel_class[rel_e*3+:3]};
  wire [6:0] rel_n = rel_charge[rel_e*7+:7];

  // The occupancy is lowered one cycle after a release, which keeps the
  // release pick off the occupancy counters.
  reg rel_dec_valid_reg;
  reg [4:0] rel_dec_q_reg;
  reg [6:0] rel_dec_n_reg;

  reg rc_wr_valid_reg;
  reg [CW-1:0] rc_wr_head_reg;
  reg [1:0] rc_wr_count_reg;

  wire rc_we = rc_wr_valid_reg || r1_valid;
  wire [CW-1:0] rc_waddr = rc_wr_valid_reg ? rc_wr_head_reg : r1_head;
  wire [1:0] rc_wdata = rc_wr_valid_reg ? rc_wr_count_reg : r1_count - 2'd1;

  tm_ram_1r1w #(
      .DEPTH(`TM_NCELL),
      .WIDTH(2)
  ) u_refcount (
      .clk    (clk),
      .wr_en  (rc_we),
      .wr_addr(rc_waddr),
      .wr_data(rc_wdata),
      .rd_en  (rel_go),
      .rd_addr(r_head),
      .rd_data(rc_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: needs and tests at each egress
  // ---------------------------------------------------------------------------
  wire [1:0] p = pp;
  wire ring = !p[1];
  wire [3:0] dest = d[`TM_DESC_DEST] & ~(4'b0001 << p);
  wire [2:0] cls = d[`TM_DESC_CLASS];
  wire [CW-1:0] head = und_head[p*CW+:CW];
  wire [6:0] charge = und_done[p] ? und_ncells[p*7+:7] : d_cells;
  wire other = !p[0];
  wire [1:0] other_port = {1'b0, other};
  reg [3:0] pend_enq;
  wire held_here = bp_holding[p[0]] && und_held[p] && (bp_tag[p[0]*3+:3] == und_tag[p*3+:3]);
  wire bypass = ring && dest[other_port] && byp_ready[other] && !pend_enq[other_port] && held_here;
  wire hold_match = ring && held_here;

  // precharge record of a stream decision
  reg [12:0] pc_fifo_amount[0:7];
  reg [2:0] pc_fifo_resm[0:7];
  reg [2:0] pc_fifo_cls[0:7];
  reg [6:0] pc_fifo_max[0:7];
  reg [2:0] pc_wp[0:1];
  reg [2:0] pc_rp[0:1];
  wire [2:0] pc_slot = {p[0], pc_rp[p[0]][1:0]};
  wire [2:0] pc_resm = pc_fifo_resm[pc_slot];
  wire [2:0] pc_rcls = pc_fifo_cls[pc_slot];
  wire [6:0] pc_max = pc_fifo_max[pc_slot];

  // For a queue q of the frame's class, with headroom r = reservation - occ,
  // the copy stays within the reservation if the charge fits r, and takes
  // from the pool the part of the charge beyond r. The headrooms below the
  // reservation and the limit are kept in registers with the occupancy.
  reg [3:0] cand;
  reg [3:0] forced;
  reg [3:0] in_res;
  reg [3:0] in_lim;
  reg [6:0] need[0:3];
  reg [SW-1:0] subset[0:15];
  reg signed [HW-1:0] room_res;
  reg signed [HW-1:0] room_lim;
  reg signed [HW-1:0] want;
  reg [4:0] qi;
  integer e;
  integer s;
  always @(*) begin
    want = {{(HW - 7) {1'b0}}, charge};
    for (e = 0; e < 4; e = e + 1) begin
      qi       = {e[1:0], cls};
      room_res = room_res_reg[qi];
      room_lim = room_lim_reg[qi];
      in_res[e] = (want <= room_res);
      in_lim[e] = (want <= room_lim);
      if (in_res[e]) need[e] = 7'd0;
      else if (room_res <= 0) need[e] = charge;
      else need[e] = charge - room_res[6:0];
      cand[e] = dest[e] && !(bypass && e[1:0] == other_port);
      forced[e] = ring && (und_empty[p] || (e == `TM_DEST_IL && d[`TM_DESC_HOLD] && !d_camok));
    end
    for (s = 0; s < 16; s = s + 1) begin
      subset[s] = {SW{1'b0}};
      for (e = 0; e < 4; e = e + 1) if (s[e]) subset[s] = subset[s] + {{(SW - 7) {1'b0}}, need[e]};
    end
  end

  // stage-2 registers
  reg [3:0] s2_cand;
  reg [3:0] s2_forced;
  reg [3:0] s2_in_res;
  reg [3:0] s2_in_lim;
  reg [SW-1:0] s2_subset[0:15];
  reg [CW-1:0] s2_head;
  reg [6:0] s2_charge;
  reg [2:0] s2_resm;
  reg [6:0] s2_pc_max;
  reg [2:0] s2_pc_cls;
  reg [12:0] s2_pc_amount;

  // ---------------------------------------------------------------------------
  // Stage 2: shared pool and results
  // ---------------------------------------------------------------------------
  // Every combination of earlier copies is tested against the pool at once,
  // and each copy then selects the test of the copies accepted before it. A
  // copy within its reservation needs nothing from the pool.
  reg [15:0] fits;
  reg [3:0] acc;
  reg [3:0] drop;
  reg [3:0] sofar;
  integer f;
  integer t;
  always @(*) begin
    for (f = 0; f < 16; f = f + 1) fits[f] = (s2_subset[f] <= free_small_reg);
    acc   = 4'd0;
    drop  = 4'd0;
    sofar = 4'd0;
    for (t = 0; t < 4; t = t + 1) begin
      if (s2_cand[t]) begin
        if (!ring) acc[t] = 1'b1;
        else if (s2_forced[t]) drop[t] = 1'b1;
        else if (s2_in_res[t] || (s2_in_lim[t] && fits[sofar|(4'b0001<<t)])) acc[t] = 1'b1;
        else drop[t] = 1'b1;
      end
      if (acc[t]) sofar[t] = 1'b1;
    end
  end
  wire [SW-1:0] need_taken = s2_subset[acc];

  // ---------------------------------------------------------------------------
  // Stream hold-off
  // ---------------------------------------------------------------------------
  // These tests are registered from the occupancy, so a precharge is granted
  // only when neither stage 2 nor a grant has changed the occupancy in the
  // cycle before, and never beside a pick, whose stage 1 reads it.
  //
  // Interlink: an egress is closed while it holds more than two maximum frames
  // in all its classes, or while a class queue cannot take a maximum frame
  // below its limit. A queue whose limit is below one maximum frame never
  // closes its egress, because it could never take one.
  //
  // Host: at each egress the queue of the frame's class must take a maximum
  // frame within its limit, with the classes from it up holding no more than
  // two maximum frames. Where the reservation holds the frame, it is held in
  // the queue's occupancy, elsewhere in the pool.
  reg [NQ-1:0] fit_lim_reg;
  reg [NQ-1:0] fit_res_reg;
  reg [NQ-1:0] few_above_reg;
  reg [2:0] egress_closed_reg;
  reg [NQ-1:0] fit_lim;
  reg [NQ-1:0] fit_res;
  reg [NQ-1:0] few_above;
  reg [NQ-1:0] small_lim;
  reg [2:0] egress_closed;
  reg [12:0] grown;
  integer g;
  integer h;
  always @(*) begin
    for (g = 0; g < NQ; g = g + 1) begin
      grown        = {1'b0, occ[g]} + {6'd0, max_cells_reg};
      fit_lim[g]   = (grown <= {1'b0, limit_reg[g*12+:12]});
      fit_res[g]   = (grown <= {1'b0, reserve_reg[g*12+:12]});
      few_above[g] = (above[g] <= {{(OW - 6) {1'b0}}, max_x2_reg});
      small_lim[g] = (limit_reg[g*12+:12] < {5'd0, max_cells_reg});
    end
    for (g = 0; g < 3; g = g + 1) begin
      egress_closed[g] = !few_above[g*8];
      for (h = 0; h < `TM_NCLASS; h = h + 1)
      if (!small_lim[g*8+h] && !fit_lim[g*8+h]) egress_closed[g] = 1'b1;
    end
  end

  // Requests and the host class are registered at the input, so no port
  // reaches the occupancy. A request seen again in the cycle after its grant
  // is not granted twice, because no grant follows a grant.
  reg [1:0] pc_req_reg;
  reg [2:0] pc_class_reg;
  reg [1:0] pc_taken;
  always @(posedge clk) begin
    if (rst) pc_req_reg <= 2'd0;
    else pc_req_reg <= pc_req & ~pc_gnt & ~pc_taken;
    pc_class_reg <= pc_class;
  end

  // A grant takes effect from a register in the next cycle: the pick that
  // would read the occupancy in that cycle is held back, and the tests,
  // which lag the occupancy by a cycle, wait two cycles for the next grant.
  reg pc_go_last;
  reg pc_go_last2;
  reg pc_go_reg;
  reg pc_host_reg;
  reg [8:0] pc_amount_reg;
  reg [2:0] host_resm_reg;
  reg [2:0] pc_class_go_reg;
  wire [2:0] il_reach = {1'b0, port_enable_reg[1:0]};
  wire [2:0] host_reach = port_enable_reg[2:0];
  wire [1:0] il_k = port_enable_reg[0] + port_enable_reg[1];
  wire [8:0] il_amount = (il_k == 2'd2) ? max_x2_reg : {2'b00, max_cells_reg};
  wire il_open = (il_reach & egress_closed_reg) == 3'd0;

  reg [2:0] host_ok;
  reg [2:0] host_resm;
  reg [4:0] hq;
  integer b;
  always @(*) begin
    for (b = 0; b < 3; b = b + 1) begin
      hq           = {b[1:0], pc_class_reg};
      host_ok[b]   = !host_reach[b] || (fit_lim_reg[hq] && few_above_reg[hq]);
      host_resm[b] = host_reach[b] && fit_res_reg[hq];
    end
  end
  wire [2:0] host_pool = host_reach & ~host_resm;
  wire [1:0] host_k = host_pool[0] + host_pool[1] + host_pool[2];
  wire [8:0] host_amount = (host_k == 2'd3) ? max_x3_reg : (host_k == 2'd2) ? max_x2_reg :
                           (host_k == 2'd1 || host_reach == 3'd0) ? {2'b00, max_cells_reg} : 9'd0;
  wire host_open = (host_ok == 3'b111);

  wire il_go = pc_req_reg[0] && il_open && ({{(PW - 9) {1'b0}}, il_amount} <= free_reg);
  wire host_go = pc_req_reg[1] && host_open && ({{(PW - 9) {1'b0}}, host_amount} <= free_reg);
  wire pc_go = !pick && !s2 && !s2_last && !pc_go_last && !pc_go_last2 && (il_go || host_go);
  wire pc_host = !il_go;
  wire [8:0] pc_amount = pc_host ? host_amount : il_amount;
  wire [2:0] pc_hold = (pc_go_reg && pc_host_reg) ? host_resm_reg : 3'd0;
  always @(*) begin
    pc_taken = 2'd0;
    if (pc_go_reg) pc_taken[pc_host_reg] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Hold state RAM
  // ---------------------------------------------------------------------------
  // Written at admission for every interlink copy ({wait, drop}) and again
  // when a linked entry settles. The admission write goes first, and a
  // settled entry waits in the table until the port is free. The interlink
  // egress reads it one cycle after it gives the address.
  reg hold_wr_valid_reg;
  reg [CW-1:0] hold_wr_head_reg;
  reg hold_wr_wait_reg;
  reg hold_wr_drop_reg;
  wire wb_write = wb_any && !cam_orphan[wb_entry] && !hold_wr_valid_reg;
  wire wb_free = wb_any && (cam_orphan[wb_entry] || !hold_wr_valid_reg);
  wire hold_we = hold_wr_valid_reg || wb_write;
  wire [CW-1:0] hold_waddr = hold_wr_valid_reg ? hold_wr_head_reg : cam_head[wb_entry];
  wire [1:0] hold_wdata = hold_wr_valid_reg ? {hold_wr_wait_reg, hold_wr_drop_reg} :
                          {1'b0, cam_ok[wb_entry]};
  wire [1:0] hold_rdata;

  tm_ram_1r1w #(
      .DEPTH(`TM_NCELL),
      .WIDTH(2)
  ) u_hold (
      .clk    (clk),
      .wr_en  (hold_we),
      .wr_addr(hold_waddr),
      .wr_data(hold_wdata),
      .rd_en  (1'b1),
      .rd_addr(hold_head),
      .rd_data(hold_rdata)
  );

  assign hold_wait = hold_rdata[1];
  assign hold_drop = hold_rdata[0];

  // ---------------------------------------------------------------------------
  // Registered state
  // ---------------------------------------------------------------------------
  reg [3:0] dw_mask_reg;
  wire d_settled = cam_settled[d_cam];
  wire d_settles_now = settle_valid && d[`TM_DESC_HOLD_PORT] == settle_port &&
                       d[`TM_DESC_HOLD_GEN] == settle_gen;
  // Occupancy changes. A host frame whose reservation held it at its grant
  // returns that maximum frame at its decision and is charged as usual. The
  // charge of stage 2 comes last, from the pool test.
  reg [OW-1:0] occ_early[0:NQ-1];
  reg [NQ-1:0] late_sel;
  integer o;
  always @(*) begin
    for (o = 0; o < NQ; o = o + 1) begin
      occ_early[o] = {OW{1'b0}};
      if (s2 && o / 8 != 3 && s2_resm[o/8] && s2_pc_cls == o[2:0])
        occ_early[o] = occ_early[o] - {{(OW - 7) {1'b0}}, s2_pc_max};
      if (o / 8 != 3 && pc_hold[o/8] && pc_class_go_reg == o[2:0])
        occ_early[o] = occ_early[o] + {{(OW - 7) {1'b0}}, max_cells_reg};
      if (rel_dec_valid_reg && rel_dec_q_reg == o[4:0])
        occ_early[o] = occ_early[o] - {{(OW - 7) {1'b0}}, rel_dec_n_reg};
      late_sel[o] = s2 && acc[o/8] && cls == o[2:0];
    end
  end

  // Every value is formed with and without the stage-2 charge ahead of the
  // pool test, which then only selects. The kept nets stop synthesis from
  // folding the selection back into the adders behind the test.
  (* keep *) wire [OW-1:0] occ_base[0:NQ-1];
  (* keep *) wire [OW-1:0] occ_grown[0:NQ-1];
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_occ
      assign occ_base[gq]  = occ[gq] + occ_early[gq];
      assign occ_grown[gq] = occ_base[gq] + {{(OW - 7) {1'b0}}, s2_charge};
    end
  endgenerate

  // Headrooms follow the occupancy in the same edge. A register write of a
  // reservation or limit reaches them one cycle after the registered copy.
  reg signed [HW-1:0] base_res[0:NQ-1];
  reg signed [HW-1:0] base_lim[0:NQ-1];
  integer r;
  always @(*) begin
    for (r = 0; r < NQ; r = r + 1) begin
      base_res[r] = $signed({2'b00, reserve_reg[r*12+:12]}) - $signed({{(HW - OW) {1'b0}}, occ[r]}) -
          $signed({{(HW - OW) {occ_early[r][OW-1]}}, occ_early[r]});
      base_lim[r] = $signed({2'b00, limit_reg[r*12+:12]}) - $signed({{(HW - OW) {1'b0}}, occ[r]}) -
          $signed({{(HW - OW) {occ_early[r][OW-1]}}, occ_early[r]});
    end
  end

  integer v;
  (* keep *) wire signed [HW-1:0] res_less[0:NQ-1];
  (* keep *) wire signed [HW-1:0] lim_less[0:NQ-1];
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_room
      assign res_less[gq] = base_res[gq] - $signed({{(HW - 7) {1'b0}}, s2_charge});
      assign lim_less[gq] = base_lim[gq] - $signed({{(HW - 7) {1'b0}}, s2_charge});
    end
  endgenerate

  always @(posedge clk) begin
    for (v = 0; v < NQ; v = v + 1) begin
      room_res_reg[v] <= late_sel[v] ? res_less[v] : base_res[v];
      room_lim_reg[v] <= late_sel[v] ? lim_less[v] : base_lim[v];
    end
  end

  integer z;
  always @(posedge clk) begin
    if (rst) begin
      rr_reg            <= 2'd0;
      pick              <= 1'b0;
      s2                <= 1'b0;
      s2_last           <= 1'b0;
      pp                <= 2'd0;
      rel_rr_reg        <= 2'd0;
      committed_reg     <= {PW{1'b0}};
      free_reg          <= {PW{1'b0}};
      free_small_reg    <= {SW{1'b0}};
      need1_reg         <= {SW{1'b0}};
      need2_reg         <= {SW{1'b0}};
      precharge_reg     <= 13'd0;
      adm_valid         <= 4'd0;
      ev_tail_drop      <= {NQ{1'b0}};
      res_valid         <= 4'd0;
      bp_go             <= 2'd0;
      bp_drop           <= 2'd0;
      byp_go            <= 2'd0;
      dw_valid          <= 1'b0;
      dw_mask_reg       <= 4'd0;
      rc_wr_valid_reg   <= 1'b0;
      hold_wr_valid_reg <= 1'b0;
      enq_valid         <= 4'd0;
      sq_clr            <= 1'b0;
      pc_gnt            <= 2'd0;
      pc_go_last        <= 1'b0;
      pc_go_last2       <= 1'b0;
      pc_go_reg         <= 1'b0;
      fr_valid          <= 1'b0;
      r1_valid          <= 1'b0;
      r1_fwd            <= 1'b0;
      rel_dec_valid_reg <= 1'b0;
      egress_closed_reg <= 3'd0;
      fit_lim_reg       <= {NQ{1'b0}};
      fit_res_reg       <= {NQ{1'b0}};
      few_above_reg     <= {NQ{1'b0}};
      for (z = 0; z < `TM_NPORT; z = z + 1) part_reg[z] <= {PW{1'b0}};
      for (z = 0; z < NQ; z = z + 1) occ[z] <= {OW{1'b0}};
      for (z = 0; z < NCAM; z = z + 1) cam_valid[z] <= 1'b0;
      for (z = 0; z < `TM_NPORT; z = z + 1) begin
        dq_wp[z] <= 2'd0;
        dq_rp[z] <= 2'd0;
      end
      for (z = 0; z < 2; z = z + 1) begin
        pc_wp[z] <= 3'd0;
        pc_rp[z] <= 3'd0;
      end
    end else begin
      rr_reg  <= rr_next;
      pick    <= pick_next && !pc_go;
      pp      <= pp_next;
      s2      <= pick;
      s2_last <= s2;

      // pool
      for (z = 0; z < `TM_NPORT; z = z + 1) part_reg[z] <= part_sum[z];
      committed_reg <= part_reg[0] + part_reg[1] + part_reg[2] + part_reg[3];
      need1_reg     <= s2 ? need_taken : {SW{1'b0}};
      need2_reg     <= need1_reg;
      free_reg      <= (pool_used >= POOL_LIMIT) ? {PW{1'b0}} : pool_left;
      free_small_reg <= (pool_used >= POOL_LIMIT) ? {SW{1'b0}} :
                        (pool_left >= {{(PW - SW) {1'b0}}, {SW{1'b1}}}) ? {SW{1'b1}} : pool_left[SW-1:0];
      precharge_reg <= precharge_reg + (pc_go_reg ? {4'd0, pc_amount_reg} : 13'd0) -
                       ((s2 && !ring) ? s2_pc_amount : 13'd0);

      // stream tests
      egress_closed_reg <= egress_closed;
      fit_lim_reg       <= fit_lim;
      fit_res_reg       <= fit_res;
      few_above_reg     <= few_above;
      pc_go_last        <= pc_go;
      pc_go_last2       <= pc_go_last;
      pc_go_reg         <= pc_go;

      // decision capture
      for (z = 0; z < `TM_NPORT; z = z + 1) begin
        if (dec_valid[z]) begin
          dq_desc[{z[1:0], dq_wp[z][0]}]  <= dec_desc[z*DW+:DW];
          dq_camok[{z[1:0], dq_wp[z][0]}] <= (z == 0) ? got_a : (z == 1) ? got_b : 1'b0;
          dq_cam[{z[1:0], dq_wp[z][0]}]   <= (z == 0) ? cam_lo : cam_hi;
          dq_cells[{z[1:0], dq_wp[z][0]}] <= len_cells[z];
          dq_wp[z]                        <= dq_wp[z] + 1'b1;
        end
      end

      // defaults for pulses
      adm_valid         <= 4'd0;
      ev_tail_drop      <= {NQ{1'b0}};
      res_valid         <= 4'd0;
      bp_go             <= 2'd0;
      bp_drop           <= 2'd0;
      byp_go            <= 2'd0;
      dw_valid          <= 1'b0;
      sq_clr            <= 1'b0;
      pc_gnt            <= 2'd0;
      enq_valid         <= 4'd0;
      rc_wr_valid_reg   <= 1'b0;
      hold_wr_valid_reg <= 1'b0;

      // answers of interlink and host decisions
      adm_valid[3:2]    <= dec_valid[3:2] & stream_asks;
      adm_drop[15:8]    <= 8'd0;

      // stage 1
      if (pick) begin
        s2_cand   <= cand;
        s2_forced <= forced;
        s2_in_res <= in_res;
        s2_in_lim <= in_lim;
        for (z = 0; z < 16; z = z + 1) s2_subset[z] <= subset[z];
        s2_head      <= head;
        s2_charge    <= charge;
        s2_resm      <= (p == `TM_PORT_HOST) ? pc_resm : 3'd0;
        s2_pc_max    <= pc_max;
        s2_pc_cls    <= pc_rcls;
        s2_pc_amount <= ring ? 13'd0 : pc_fifo_amount[pc_slot];
        if (bypass) begin
          bp_go[p[0]]   <= 1'b1;
          byp_go[other] <= 1'b1;
        end else if (hold_match) begin
          bp_drop[p[0]] <= 1'b1;
        end
        byp_desc <= d;
      end

      // stage 2
      if (s2) begin
        dq_rp[p]  <= dq_rp[p] + 1'b1;
        enq_valid <= acc;
        enq_head  <= s2_head;
        enq_class <= cls;
        if (ring) begin
          adm_valid[p]     <= (dest != 4'd0);
          adm_drop[p*4+:4] <= drop;
        end
        res_valid[p] <= 1'b1;
        res_bufmask  <= acc;
        res_charge   <= s2_charge;
        for (z = 0; z < 4; z = z + 1) if (drop[z]) ev_tail_drop[{z[1:0], cls}] <= 1'b1;
        dw_valid        <= (acc != 4'd0);
        dw_mask_reg     <= acc;
        dw_head         <= s2_head;
        dw_data         <= {s2_charge, d};
        rc_wr_valid_reg <= (acc != 4'd0);
        rc_wr_head_reg  <= s2_head;
        rc_wr_count_reg <= acc[0] + acc[1] + acc[2] + acc[3];
        sq_clr          <= d[`TM_DESC_SEQ_NEW] && (acc[0] || acc[1]);
        sq_clr_head     <= s2_head;
        if (!ring) pc_rp[p[0]] <= pc_rp[p[0]] + 1'b1;
      end

      if (pc_go) begin
        pc_host_reg     <= pc_host;
        pc_amount_reg   <= pc_amount;
        host_resm_reg   <= pc_host ? host_resm : 3'd0;
        pc_class_go_reg <= pc_class_reg;
      end
      if (pc_go_reg) begin
        pc_gnt[pc_host_reg]                                    <= 1'b1;
        pc_fifo_amount[{pc_host_reg, pc_wp[pc_host_reg][1:0]}] <= {4'd0, pc_amount_reg};
        pc_fifo_resm[{pc_host_reg, pc_wp[pc_host_reg][1:0]}]   <= host_resm_reg;
        pc_fifo_cls[{pc_host_reg, pc_wp[pc_host_reg][1:0]}]    <= pc_class_go_reg;
        pc_fifo_max[{pc_host_reg, pc_wp[pc_host_reg][1:0]}]    <= max_cells_reg;
        pc_wp[pc_host_reg]                                     <= pc_wp[pc_host_reg] + 1'b1;
      end

      for (z = 0; z < NQ; z = z + 1) occ[z] <= late_sel[z] ? occ_grown[z] : occ_base[z];

      // releases
      rel_dec_valid_reg <= rel_go;
      rel_dec_q_reg     <= rel_q;
      rel_dec_n_reg     <= rel_n;
      r1_valid          <= rel_go;
      r1_head           <= r_head;
      r1_tail           <= rel_tail[rel_e*CW+:CW];
      r1_ncells         <= rel_ncells[rel_e*7+:7];
      r1_fwd            <= rel_go && r1_valid && (r1_head == r_head);
      r1_fwd_count      <= r1_count - 2'd1;
      if (rel_go) rel_rr_reg <= rel_e + 1'b1;
      if (fr_valid && fr_ready) fr_valid <= 1'b0;
      if (r1_last) begin
        fr_valid  <= 1'b1;
        fr_head   <= r1_head;
        fr_tail   <= r1_tail;
        fr_ncells <= r1_ncells;
      end

      // hold table
      if (got_a) begin
        cam_valid[cam_lo]   <= 1'b1;
        cam_port[cam_lo]    <= desc_a[`TM_DESC_HOLD_PORT];
        cam_gen[cam_lo]     <= desc_a[`TM_DESC_HOLD_GEN];
        cam_settled[cam_lo] <= settle_a;
        cam_ok[cam_lo]      <= settle_ok;
        cam_linked[cam_lo]  <= 1'b0;
        cam_orphan[cam_lo]  <= 1'b0;
      end
      if (got_b) begin
        cam_valid[cam_hi]   <= 1'b1;
        cam_port[cam_hi]    <= desc_b[`TM_DESC_HOLD_PORT];
        cam_gen[cam_hi]     <= desc_b[`TM_DESC_HOLD_GEN];
        cam_settled[cam_hi] <= settle_b;
        cam_ok[cam_hi]      <= settle_ok;
        cam_linked[cam_hi]  <= 1'b0;
        cam_orphan[cam_hi]  <= 1'b0;
      end
      for (z = 0; z < NCAM; z = z + 1) begin
        if (cam_valid[z] && !cam_settled[z] && settle_valid && cam_port[z] == settle_port &&
            cam_gen[z] == settle_gen) begin
          cam_settled[z] <= 1'b1;
          cam_ok[z]      <= settle_ok;
        end
      end
      if (wb_free) cam_valid[wb_entry] <= 1'b0;
      if (s2 && d_camok) begin
        if (d_settled || d_settles_now) begin
          cam_valid[d_cam] <= 1'b0;
          if (acc[`TM_DEST_IL]) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b0;
            hold_wr_drop_reg  <= d_settled ? cam_ok[d_cam] : settle_ok;
          end
        end else begin
          cam_linked[d_cam] <= 1'b1;
          cam_orphan[d_cam] <= !acc[`TM_DEST_IL];
          cam_head[d_cam]   <= s2_head;
          if (acc[`TM_DEST_IL]) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b1;
            hold_wr_drop_reg  <= 1'b0;
          end
        end
      end else if (s2 && acc[`TM_DEST_IL]) begin
        hold_wr_valid_reg <= 1'b1;
        hold_wr_wait_reg  <= 1'b0;
        hold_wr_drop_reg  <= 1'b0;
      end
      hold_wr_head_reg <= s2_head;
    end
  end

  // release handshake is combinational so a release is taken in one cycle
  always @(*) begin
    rel_ready = 4'd0;
    if (rel_go) rel_ready[rel_e] = 1'b1;
  end

  // bypass must not pass a frame whose enqueue is still in flight
  always @(*) begin
    pend_enq = enq_valid | (dw_valid ? dw_mask_reg : 4'd0) | (s2 ? s2_cand : 4'd0);
  end

endmodule
