// =============================================================================
// tm_admit.v : admission, queue occupancy, reference counts and holds
// =============================================================================
`include "tm_defs.vh"

module tm_admit (
    input wire clk,
    input wire rst,

    input  wire [              `TM_NPORT-1:0] cfg_port_enable,
    input  wire [              `TM_LEN_W-1:0] cfg_max_len,
    input  wire [            `TM_NPORT*4-1:0] cfg_strict,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit,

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

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Static configuration is registered at the input so that no admission path
  // starts at a configuration port. A change of a reservation or a limit
  // holds the pick for a cycle and the grants for three, until the headrooms
  // and the pool use are formed from the new values.
  reg [6:0] max_cells_reg;
  reg [NQ*12-1:0] reserve_reg;
  reg [NQ*12-1:0] limit_reg;
  reg [2:0] port_enable_reg;
  reg [8:0] max_x2_reg;
  reg [8:0] max_x3_reg;
  reg [NQ-1:0] strict_reg;
  reg cfg_new_reg;
  reg [1:0] cfg_age_reg;
  integer i;
  always @(posedge clk) begin
    max_cells_reg   <= cells_of(cfg_max_len - 14'd4);
    max_x2_reg      <= {1'b0, max_cells_reg, 1'b0};
    max_x3_reg      <= {1'b0, max_cells_reg, 1'b0} + {2'b00, max_cells_reg};
    reserve_reg     <= cfg_reserve;
    limit_reg       <= cfg_limit;
    port_enable_reg <= cfg_port_enable[2:0];
    for (i = 0; i < NQ; i = i + 1)
    strict_reg[i] <= ({1'b0, i[2:0]} + {1'b0, cfg_strict[(i/8)*4+:4]} >= 5'd8);
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_new_reg <= 1'b0;
      cfg_age_reg <= 2'd0;
    end else begin
      cfg_new_reg <= (cfg_reserve != reserve_reg) || (cfg_limit != limit_reg);
      if (cfg_new_reg) cfg_age_reg <= 2'd3;
      else if (cfg_age_reg != 2'd0) cfg_age_reg <= cfg_age_reg - 2'd1;
    end
  end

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
  reg dq_stated[0:`TM_NPORT*2-1];
  reg [1:0] dq_wp[0:`TM_NPORT-1];
  reg [1:0] dq_rp[0:`TM_NPORT-1];

  // Every decision is registered in its FIFO before it is picked, so no
  // admission path starts at a decision port. The ring ports go first.
  //
  // Admission takes two stages. Stage 1 (pick) selects the decision and the
  // headroom of its class at each egress and registers the needs and the
  // reservation and limit tests. Stage 2 (s2) tests the shared pool and
  // updates the occupancy. A pick may follow a pick. Stage 1 then counts the
  // copies of the decision in stage 2 as accepted wherever they are
  // candidates in the same class, and stage 2 counts its needs as taken from
  // the pool, until its result shows in the registers a cycle later.
  //
  // The pick is registered one cycle ahead. A port is not picked again until
  // its writer has seen the previous result, because until then the oldest
  // undecided record is still the frame just admitted.
  reg pick;
  reg s2;
  reg s2_last;
  reg [1:0] pp;
  reg [1:0] s2_port;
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
      rp_next = dq_rp[y] + {1'b0, s2 && s2_port == y[1:0]};
      ready_next[y] = (wp_next != rp_next) && und_valid[y] && !(pick && pp == y[1:0]) &&
          !(s2 && s2_port == y[1:0]) && !res_valid[y];
    end

    pick_next = !cfg_new_reg;
    pp_next   = pp;
    if (ready_next[1:0] == 2'b11) pp_next = {1'b0, rr_next[0]};
    else if (ready_next[0]) pp_next = 2'd0;
    else if (ready_next[1]) pp_next = 2'd1;
    else if (ready_next[3:2] == 2'b11) pp_next = {1'b1, rr_next[1]};
    else if (ready_next[2]) pp_next = 2'd2;
    else if (ready_next[3]) pp_next = 2'd3;
    else pick_next = 1'b0;
  end

  wire [2:0] dslot = {pp, dq_rp[pp][0]};
  wire [DW-1:0] d = dq_desc[dslot];

  // Each arriving decision's cell count from LEN is formed before the pick
  // and kept in the FIFO with it, which keeps the length arithmetic off the
  // admission path. A LEN of 0 states no length. A non-zero LEN is not
  // compared with MAX_LEN here, because a write since the frame's Start may
  // have moved it.
  reg [DW-1:0] arriving;
  reg [6:0] len_cells[0:`TM_NPORT-1];
  reg [`TM_NPORT-1:0] len_stated;
  reg [3:2] stream_asks;
  integer n;
  always @(*) begin
    for (n = 0; n < `TM_NPORT; n = n + 1) begin
      arriving      = dec_desc[n*DW+:DW];
      len_stated[n] = arriving[`TM_DESC_LEN] != 0;
      len_cells[n]  = len_stated[n] ? cells_of(arriving[`TM_DESC_LEN]) : max_cells_reg;
    end
    for (n = 2; n < `TM_NPORT; n = n + 1) begin
      arriving = dec_desc[n*DW+:DW];
      stream_asks[n] = (arriving[`TM_DESC_DEST] & ~(4'b0001 << n)) != 4'd0;
    end
  end
  wire [6:0] d_cells = dq_cells[dslot];
  wire d_stated = dq_stated[dslot];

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
  wire [6:0] own_cells = und_ncells[p*7+:7];

  // A ring frame is charged its stated length, or without one its own cell
  // count once ended and a maximum frame before. A stream frame has ended.
  wire [6:0] charge = (!ring || (!d_stated && und_done[p])) ? own_cells : d_cells;
  wire other = !p[0];
  wire [1:0] other_port = {1'b0, other};
  reg [3:0] pend_enq;
  wire held_here = bp_holding[p[0]] && und_held[p] && (bp_tag[p[0]*3+:3] == und_tag[p*3+:3]);
  wire bypass = ring && dest[other_port] && byp_ready[other] && !pend_enq[other_port] && held_here;
  wire hold_match = ring && held_here;

  // precharge of a stream decision, returned to the pool in its stage 2
  reg [12:0] pc_fifo_amount[0:7];
  reg [2:0] pc_wp[0:1];
  reg [2:0] pc_rp[0:1];
  wire [2:0] pc_slot = {p[0], pc_rp[p[0]][1:0]};

  // stage-2 registers
  reg [3:0] s2_cand;
  reg [3:0] s2_forced;
  reg [3:0] s2_in_res;
  reg [3:0] s2_in_lim;
  reg [6:0] s2_need[0:3];
  reg [SW-1:0] s2_pair[0:15];
  reg [CW-1:0] s2_head;
  reg [6:0] s2_charge;
  reg [2:0] s2_cls;
  reg [12:0] s2_pc_amount;

  // For a queue q of the frame's class, with headroom r = reservation - occ,
  // the copy stays within the reservation if the charge fits r, and takes
  // from the pool the part of the charge beyond r. The headrooms below the
  // reservation and the limit are kept in registers with the occupancy. A
  // copy of the decision in stage 2 in the same queue is added to the charge.
  reg [3:0] cand;
  reg [3:0] forced;
  reg [3:0] in_res;
  reg [3:0] in_lim;
  reg [6:0] need[0:3];
  reg [SW-1:0] pair[0:15];
  reg signed [HW-1:0] room_res;
  reg signed [HW-1:0] room_lim;
  reg signed [HW-1:0] ahead;
  reg signed [HW-1:0] want;
  reg [7:0] total;
  reg [4:0] qi;
  integer e;
  integer s;
  always @(*) begin
    for (e = 0; e < 4; e = e + 1) begin
      qi       = {e[1:0], cls};
      room_res = room_res_reg[qi];
      room_lim = room_lim_reg[qi];
      ahead    = (s2 && s2_cls == cls && s2_cand[e]) ? $signed({{(HW - 7) {1'b0}}, s2_charge}) :
          {HW{1'b0}};
      total    = {1'b0, charge} + ahead[7:0];
      want     = $signed({{(HW - 8) {1'b0}}, total});
      in_res[e] = (want <= room_res);
      in_lim[e] = (want <= room_lim);
      if (in_res[e]) need[e] = 7'd0;
      else if (room_res <= ahead) need[e] = charge;
      else need[e] = total[6:0] - room_res[6:0];
      cand[e] = dest[e] && !(bypass && e[1:0] == other_port);
      forced[e] = ring && (und_empty[p] || (e == `TM_DEST_IL && d[`TM_DESC_HOLD] && !dq_camok[dslot]));
    end

    // sums of pairs of needs; larger sets are completed in stage 2
    for (s = 0; s < 16; s = s + 1) begin
      pair[s] = {SW{1'b0}};
      for (e = 0; e < 4; e = e + 1)
      if (s[e] && (s[3:0] == 4'b0011 || s[3:0] == 4'b0101 || s[3:0] == 4'b1001 ||
                   s[3:0] == 4'b0110 || s[3:0] == 4'b1010 || s[3:0] == 4'b1100))
        pair[s] = pair[s] + {{(SW - 7) {1'b0}}, need[e]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: shared pool and results
  // ---------------------------------------------------------------------------
  // Every combination of earlier copies is tested against the pool at once,
  // and each copy then selects the test of the copies accepted before it. A
  // copy within its reservation needs nothing from the pool.
  wire [2:0] s2_slot = {s2_port, dq_rp[s2_port][0]};
  wire [DW-1:0] s2_d = dq_desc[s2_slot];
  wire s2_camok = dq_camok[s2_slot];
  wire [2:0] s2_cam = dq_cam[s2_slot];
  wire s2_ring = !s2_port[1];
  wire [3:0] s2_dest = s2_d[`TM_DESC_DEST] & ~(4'b0001 << s2_port);

  reg [SW-1:0] sum[0:15];
  reg [15:0] fits;
  reg [3:0] acc;
  reg [3:0] drop;
  reg [3:0] sofar;
  integer f;
  integer t;
  always @(*) begin
    for (f = 0; f < 16; f = f + 1) begin
      case (f)
        0: sum[f] = {SW{1'b0}};
        1, 2, 4, 8: sum[f] = {{(SW - 7) {1'b0}}, s2_need[(f==1)?0:(f==2)?1:(f==4)?2:3]};
        3, 5, 6, 9, 10, 12: sum[f] = s2_pair[f];
        7: sum[f] = s2_pair[3] + {{(SW - 7) {1'b0}}, s2_need[2]};
        11: sum[f] = s2_pair[3] + {{(SW - 7) {1'b0}}, s2_need[3]};
        13: sum[f] = s2_pair[5] + {{(SW - 7) {1'b0}}, s2_need[3]};
        14: sum[f] = s2_pair[6] + {{(SW - 7) {1'b0}}, s2_need[3]};
        default: sum[f] = s2_pair[3] + s2_pair[12];
      endcase
      fits[f] = (sum[f] <= free_small_reg);
    end
    acc   = 4'd0;
    drop  = 4'd0;
    sofar = 4'd0;
    for (t = 0; t < 4; t = t + 1) begin
      if (s2_cand[t]) begin
        if (!s2_ring) acc[t] = 1'b1;
        else if (s2_forced[t]) drop[t] = 1'b1;
        else if (s2_in_res[t] || (s2_in_lim[t] && fits[sofar|(4'b0001<<t)])) acc[t] = 1'b1;
        else drop[t] = 1'b1;
      end
      if (acc[t]) sofar[t] = 1'b1;
    end
  end
  wire [SW-1:0] need_taken = sum[acc];
  wire [SW-1:0] need_cand = sum[s2_cand];

  // The next stage 2 tests against the pool less every candidate need of
  // this one, which never depends on this one's pool test.
  wire [PW-1:0] left_next = pool_left - (s2 ? {{(PW - SW) {1'b0}}, need_cand} : {PW{1'b0}});
  wire left_none = (pool_used >= POOL_LIMIT) || (s2 && {{(PW - SW) {1'b0}}, need_cand} > pool_left);

  // ---------------------------------------------------------------------------
  // Stream hold-off
  // ---------------------------------------------------------------------------
  // Stream frames take their precharge from the shared pool only. The tests
  // are registered from the occupancy, so a precharge is granted only when
  // neither stage 2 nor a grant has changed the occupancy or the pool in the
  // cycles before, and never beside a pick.
  //
  // Interlink: an egress is closed while it holds more than two maximum frames
  // in all its classes, or while a class queue cannot take a maximum frame
  // below its limit.
  //
  // Host: at each egress the queue of the frame's class must take a maximum
  // frame within its limit, and the classes served ahead of it or with it
  // must hold no more than two maximum frames. These are the classes from it
  // up for a strict class, and all classes for a class of the deficit round
  // robin.
  //
  // A queue whose limit is below one maximum frame is left out of both tests,
  // because it could never take one.
  reg [NQ-1:0] fit_lim_reg;
  reg [NQ-1:0] few_above_reg;
  reg [NQ-1:0] small_lim_reg;
  reg [2:0] egress_closed_reg;
  reg [NQ-1:0] fit_lim;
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
  // reaches the grant. A request seen again in the cycles after its grant is
  // masked until the grant has reached the ingress.
  reg [1:0] pc_req_reg;
  reg [2:0] pc_class_reg;
  reg [1:0] pc_taken;
  always @(posedge clk) begin
    if (rst) pc_req_reg <= 2'd0;
    else pc_req_reg <= pc_req & ~pc_gnt & ~pc_taken;
    pc_class_reg <= pc_class;
  end

  // A grant takes effect from a register in the next cycle. The pick of that
  // cycle is held back, because its stage 2 would test the pool without it.
  reg pc_go_last;
  reg pc_go_last2;
  reg pc_go_reg;
  reg pc_host_reg;
  reg [8:0] pc_amount_reg;
  wire [2:0] il_reach = {1'b0, port_enable_reg[1:0]};
  wire [2:0] host_reach = port_enable_reg[2:0];
  wire [1:0] il_k = port_enable_reg[0] + port_enable_reg[1];
  wire [1:0] host_k = il_k + port_enable_reg[2];
  wire [8:0] il_amount = (il_k == 2'd2) ? max_x2_reg : {2'b00, max_cells_reg};
  wire [8:0] host_amount = (host_k == 2'd3) ? max_x3_reg : (host_k == 2'd2) ? max_x2_reg :
                           {2'b00, max_cells_reg};
  wire il_open = (il_reach & egress_closed_reg) == 3'd0;

  reg [2:0] host_ok;
  reg [4:0] hq;
  integer b;
  always @(*) begin
    for (b = 0; b < 3; b = b + 1) begin
      hq         = {b[1:0], pc_class_reg};
      host_ok[b] = !host_reach[b] || small_lim_reg[hq] ||
          (fit_lim_reg[hq] && (strict_reg[hq] ? few_above_reg[hq] : few_above_reg[b*8]));
    end
  end
  wire host_open = (host_ok == 3'b111);

  wire il_go = pc_req_reg[0] && il_open && ({{(PW - 9) {1'b0}}, il_amount} <= free_reg);
  wire host_go = pc_req_reg[1] && host_open && ({{(PW - 9) {1'b0}}, host_amount} <= free_reg);
  wire pc_quiet = !pick && !s2 && !s2_last && !pc_go_last && !pc_go_last2 && !cfg_new_reg &&
                  (cfg_age_reg == 2'd0);
  wire pc_go = pc_quiet && (il_go || host_go);
  wire pc_host = !il_go;
  wire [8:0] pc_amount = pc_host ? host_amount : il_amount;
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
  // Occupancy and headroom updates
  // ---------------------------------------------------------------------------
  // Every value is formed with and without the stage-2 charge ahead of the
  // pool test, which then only selects. The kept nets stop synthesis from
  // folding the selection back into the adders behind the test.
  reg [OW-1:0] occ_early[0:NQ-1];
  reg [NQ-1:0] late_sel;
  integer o;
  always @(*) begin
    for (o = 0; o < NQ; o = o + 1) begin
      occ_early[o] = {OW{1'b0}};
      if (rel_dec_valid_reg && rel_dec_q_reg == o[4:0])
        occ_early[o] = occ_early[o] - {{(OW - 7) {1'b0}}, rel_dec_n_reg};
      late_sel[o] = s2 && acc[o/8] && s2_cls == o[2:0];
    end
  end

  (* keep *) wire [OW-1:0] occ_base[0:NQ-1];
  (* keep *) wire [OW-1:0] occ_grown[0:NQ-1];
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_occ
      assign occ_base[gq]  = occ[gq] + occ_early[gq];
      assign occ_grown[gq] = occ_base[gq] + {{(OW - 7) {1'b0}}, s2_charge};
    end
  endgenerate

  // A register write of a reservation or limit reaches the headrooms one
  // cycle after the registered copy, while the pick is held.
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

  (* keep *) wire signed [HW-1:0] res_less[0:NQ-1];
  (* keep *) wire signed [HW-1:0] lim_less[0:NQ-1];
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_room
      assign res_less[gq] = base_res[gq] - $signed({{(HW - 7) {1'b0}}, s2_charge});
      assign lim_less[gq] = base_lim[gq] - $signed({{(HW - 7) {1'b0}}, s2_charge});
    end
  endgenerate

  integer v;
  always @(posedge clk) begin
    for (v = 0; v < NQ; v = v + 1) begin
      room_res_reg[v] <= late_sel[v] ? res_less[v] : base_res[v];
      room_lim_reg[v] <= late_sel[v] ? lim_less[v] : base_lim[v];
    end
  end

  // ---------------------------------------------------------------------------
  // Registered state
  // ---------------------------------------------------------------------------
  reg [3:0] dw_mask_reg;
  wire s2_settled = cam_settled[s2_cam];
  wire s2_settles_now = settle_valid && s2_d[`TM_DESC_HOLD_PORT] == settle_port &&
                        s2_d[`TM_DESC_HOLD_GEN] == settle_gen;
  integer z;
  always @(posedge clk) begin
    if (rst) begin
      rr_reg            <= 2'd0;
      pick              <= 1'b0;
      s2                <= 1'b0;
      s2_last           <= 1'b0;
      pp                <= 2'd0;
      s2_port           <= 2'd0;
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
      few_above_reg     <= {NQ{1'b0}};
      small_lim_reg     <= {NQ{1'b0}};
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
      s2_port <= pp;

      // pool
      for (z = 0; z < `TM_NPORT; z = z + 1) part_reg[z] <= part_sum[z];
      committed_reg  <= part_reg[0] + part_reg[1] + part_reg[2] + part_reg[3];
      need1_reg      <= s2 ? need_taken : {SW{1'b0}};
      need2_reg      <= need1_reg;
      free_reg       <= (pool_used >= POOL_LIMIT) ? {PW{1'b0}} : pool_left;
      free_small_reg <= left_none ? {SW{1'b0}} :
                        (left_next >= {{(PW - SW) {1'b0}}, {SW{1'b1}}}) ? {SW{1'b1}} : left_next[SW-1:0];
      precharge_reg  <= precharge_reg + (pc_go_reg ? {4'd0, pc_amount_reg} : 13'd0) -
                        ((s2 && !s2_ring) ? s2_pc_amount : 13'd0);

      // stream tests
      egress_closed_reg <= egress_closed;
      fit_lim_reg       <= fit_lim;
      few_above_reg     <= few_above;
      small_lim_reg     <= small_lim;
      pc_go_last        <= pc_go;
      pc_go_last2       <= pc_go_last;
      pc_go_reg         <= pc_go;

      // decision capture
      for (z = 0; z < `TM_NPORT; z = z + 1) begin
        if (dec_valid[z]) begin
          dq_desc[{z[1:0], dq_wp[z][0]}]   <= dec_desc[z*DW+:DW];
          dq_camok[{z[1:0], dq_wp[z][0]}]  <= (z == 0) ? got_a : (z == 1) ? got_b : 1'b0;
          dq_cam[{z[1:0], dq_wp[z][0]}]    <= (z == 0) ? cam_lo : cam_hi;
          dq_cells[{z[1:0], dq_wp[z][0]}]  <= len_cells[z];
          dq_stated[{z[1:0], dq_wp[z][0]}] <= len_stated[z];
          dq_wp[z]                         <= dq_wp[z] + 1'b1;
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
        for (z = 0; z < 4; z = z + 1) s2_need[z] <= need[z];
        for (z = 0; z < 16; z = z + 1) s2_pair[z] <= pair[z];
        s2_head      <= head;
        s2_charge    <= charge;
        s2_cls       <= cls;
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
        dq_rp[s2_port] <= dq_rp[s2_port] + 1'b1;
        enq_valid      <= acc;
        enq_head       <= s2_head;
        enq_class      <= s2_cls;
        if (s2_ring) begin
          adm_valid[s2_port]     <= (s2_dest != 4'd0);
          adm_drop[s2_port*4+:4] <= drop;
        end
        res_valid[s2_port] <= 1'b1;
        res_bufmask        <= acc;
        res_charge         <= s2_charge;
        for (z = 0; z < 4; z = z + 1) if (drop[z]) ev_tail_drop[{z[1:0], s2_cls}] <= 1'b1;
        dw_valid        <= (acc != 4'd0);
        dw_mask_reg     <= acc;
        dw_head         <= s2_head;
        dw_data         <= {s2_charge, s2_d};
        rc_wr_valid_reg <= (acc != 4'd0);
        rc_wr_head_reg  <= s2_head;
        rc_wr_count_reg <= acc[0] + acc[1] + acc[2] + acc[3];
        sq_clr          <= s2_d[`TM_DESC_SEQ_NEW] && (acc[0] || acc[1]);
        sq_clr_head     <= s2_head;
        if (!s2_ring) pc_rp[s2_port[0]] <= pc_rp[s2_port[0]] + 1'b1;
      end

      if (pc_go) begin
        pc_host_reg   <= pc_host;
        pc_amount_reg <= pc_amount;
      end
      if (pc_go_reg) begin
        pc_gnt[pc_host_reg]                                    <= 1'b1;
        pc_fifo_amount[{pc_host_reg, pc_wp[pc_host_reg][1:0]}] <= {4'd0, pc_amount_reg};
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
      if (s2 && s2_camok) begin
        if (s2_settled || s2_settles_now) begin
          cam_valid[s2_cam] <= 1'b0;
          if (acc[`TM_DEST_IL]) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b0;
            hold_wr_drop_reg  <= s2_settled ? cam_ok[s2_cam] : settle_ok;
          end
        end else begin
          cam_linked[s2_cam] <= 1'b1;
          cam_orphan[s2_cam] <= !acc[`TM_DEST_IL];
          cam_head[s2_cam]   <= s2_head;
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
