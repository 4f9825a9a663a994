// =============================================================================
// tm_admit.v : admission, queue occupancy, reference counts and holds
// =============================================================================
`include "tm_defs.vh"

module tm_admit (
    input wire clk,
    input wire rst,

    input  wire [              `TM_NPORT-1:0] cfg_port_enable,
    input  wire [              `TM_LEN_W-1:0] cfg_max_len,
    input  wire                               cfg_store_ring,
    output reg  [                        6:0] ring_reserve,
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
    output reg [`TM_DESC_DEC_W+6:0] dw_data,
    output reg [  `TM_NPORT-1:0] enq_valid,
    output reg [`TM_CLASS_W-1:0] enq_class,
    output reg [ `TM_CELL_W-1:0] enq_head,
    output reg                   sq_clr,
    output reg [ `TM_CELL_W-1:0] sq_clr_head,

    // precharge of interlink and host frames, host class and egresses at the
    // first beat, and requests and grants of withdrawn first beats
    input  wire [            1:0] pc_req,
    input  wire [`TM_CLASS_W-1:0] pc_class,
    input  wire [            2:0] pc_reach,
    input  wire [            1:0] pc_cancel,
    input  wire [            1:0] pc_return,
    output wire [            1:0] pc_gnt,

    // releases from the egresses
    input  wire [            `TM_NPORT-1:0] rel_valid,
    input  wire [ `TM_NPORT*`TM_CELL_W-1:0] rel_head,
    input  wire [ `TM_NPORT*`TM_CELL_W-1:0] rel_tail,
    input  wire [          `TM_NPORT*7-1:0] rel_ncells,
    input  wire [`TM_NPORT*`TM_CLASS_W-1:0] rel_class,
    input  wire [          `TM_NPORT*7-1:0] rel_charge,
    output wire [            `TM_NPORT-1:0] rel_ready,

    output wire                  fr_valid,
    output wire [`TM_CELL_W-1:0] fr_head,
    output wire [`TM_CELL_W-1:0] fr_tail,
    output wire [           6:0] fr_ncells,
    input  wire                  fr_ready,

    // hold state of a prefetch head of the interlink and host egresses, one
    // cycle after its address
    input  wire [`TM_CELL_W-1:0] hold_head,
    output wire                  hold_wait,
    output wire                  hold_drop,
    input  wire [`TM_CELL_W-1:0] hold_head_host,
    output wire                  hold_wait_host,
    output wire                  hold_drop_host
);

  localparam CW = `TM_CELL_W;
  localparam NQ = `TM_NPORT * `TM_NCLASS;
  localparam DW = `TM_DESC_W;
  localparam OW = 12;
  localparam HW = 14;
  localparam PW = 18;
  localparam SW = 9;

  genvar gq;

  // cells outside the shared pool: the free-list sentinel, the writers'
  // spares and the two ring reserves
  localparam RESERVE = 6;
  localparam POOL_TOTAL = `TM_NCELL - 1 - 8 - 2 * RESERVE;
  localparam [PW-1:0] POOL_FULL = POOL_TOTAL;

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
  // When ring frames are decided only at their end (DANP), each ring reserve
  // grows by a maximum frame, so a frame is stored whole before its decision.
  reg [6:0] max_cells_reg;
  reg [PW-1:0] pool_limit_reg;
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
    ring_reserve    <= RESERVE[6:0] + (cfg_store_ring ? max_cells_reg : 7'd0);
    pool_limit_reg  <= POOL_FULL - (cfg_store_ring ? {{(PW - 9) {1'b0}}, max_x2_reg} : {PW{1'b0}});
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
  wire [2:0] cam_lo;
  wire [2:0] cam_hi;
  wire got_a;
  wire got_b;
  reg [1:0] hold_want;
  reg [2*`TM_PORT_W-1:0] hold_port;
  reg [2*`TM_GEN_W-1:0] hold_gen;
  reg [DW-1:0] ring_desc;
  reg [3:0] ring_dest;
  integer j;
  always @(*) begin
    for (j = 0; j < 2; j = j + 1) begin
      ring_desc = dec_desc[j*DW+:DW];
      ring_dest = ring_desc[`TM_DESC_DEST];
      hold_want[j] = dec_valid[j] && ring_desc[`TM_DESC_HOLD] && (ring_dest[`TM_DEST_IL] || ring_dest[`TM_DEST_HOST]);
      hold_port[j*`TM_PORT_W+:`TM_PORT_W] = ring_desc[`TM_DESC_HOLD_PORT];
      hold_gen[j*`TM_GEN_W+:`TM_GEN_W] = ring_desc[`TM_DESC_HOLD_GEN];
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
  wire [PW-1:0] pool_left = pool_limit_reg - pool_used;
  reg [PW-1:0] free_reg;
  reg [SW-1:0] free_small_reg;

  // suffix sums of each egress's occupancy from a class up, for the stream tests
  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  // The occupancy is lowered one cycle after a release, which keeps the
  // release pick off the occupancy counters.
  wire rel_dec_valid_reg;
  wire [4:0] rel_dec_q_reg;
  wire [6:0] rel_dec_n_reg;

  // ---------------------------------------------------------------------------
  // Stage 1: needs and tests at each egress
  // ---------------------------------------------------------------------------
  wire [1:0] p = pp;
  wire ring = !p[1];
  wire [3:0] dest = d[`TM_DESC_DEST] & ~(4'b0001 << p);

  // A HOLD holds the interlink copy, or the host copy of a frame that has no
  // interlink copy (a unicast to a RedBox or QuadBox).
  wire [1:0] held_egress = dest[`TM_DEST_IL] ? `TM_PORT_IL : `TM_PORT_HOST;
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
  wire [2*13-1:0] pc_head_amount;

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
      forced[e] = ring && (und_empty[p] || (e[1:0] == held_egress && d[`TM_DESC_HOLD] && !dq_camok[dslot]));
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
  wire [`TM_DESC_DEC_W-1:0] s2_d = dq_desc[s2_slot][`TM_DESC_DEC_W-1:0];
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
  wire s2_held = acc[`TM_DEST_IL] || (acc[`TM_DEST_HOST] && !s2_dest[`TM_DEST_IL]);
  wire [SW-1:0] need_cand = sum[s2_cand];

  // The next stage 2 tests against the pool less every candidate need of
  // this one, which never depends on this one's pool test.
  wire [PW-1:0] left_next = pool_left - (s2 ? {{(PW - SW) {1'b0}}, need_cand} : {PW{1'b0}});
  wire left_none = (pool_used >= pool_limit_reg) || (s2 && {{(PW - SW) {1'b0}}, need_cand} > pool_left);

  // ---------------------------------------------------------------------------
  // Hold table and releases
  // ---------------------------------------------------------------------------
  tm_admit_hold u_hold (
      .clk         (clk),
      .rst         (rst),
      .dec_want    (hold_want),
      .dec_hold_port(hold_port),
      .dec_hold_gen(hold_gen),
      .cam_lo      (cam_lo),
      .cam_hi      (cam_hi),
      .got_a       (got_a),
      .got_b       (got_b),
      .settle_valid(settle_valid),
      .settle_port (settle_port),
      .settle_gen  (settle_gen),
      .settle_ok   (settle_ok),
      .s2_valid    (s2),
      .s2_camok    (s2_camok),
      .s2_cam      (s2_cam),
      .s2_hold_port(s2_d[`TM_DESC_HOLD_PORT]),
      .s2_hold_gen (s2_d[`TM_DESC_HOLD_GEN]),
      .s2_il       (acc[`TM_DEST_IL]),
      .s2_held     (s2_held),
      .s2_head     (s2_head),
      .hold_head   (hold_head),
      .hold_wait   (hold_wait),
      .hold_drop   (hold_drop),
      .hold_head_host(hold_head_host),
      .hold_wait_host(hold_wait_host),
      .hold_drop_host(hold_drop_host)
  );

  tm_admit_release u_release (
      .clk       (clk),
      .rst       (rst),
      .s2_valid  (s2),
      .s2_accept (acc),
      .s2_head   (s2_head),
      .rel_valid (rel_valid),
      .rel_head  (rel_head),
      .rel_tail  (rel_tail),
      .rel_ncells(rel_ncells),
      .rel_class (rel_class),
      .rel_charge(rel_charge),
      .rel_ready (rel_ready),
      .dec_valid (rel_dec_valid_reg),
      .dec_queue (rel_dec_q_reg),
      .dec_cells (rel_dec_n_reg),
      .fr_valid  (fr_valid),
      .fr_head   (fr_head),
      .fr_tail   (fr_tail),
      .fr_ncells (fr_ncells),
      .fr_ready  (fr_ready)
  );

  // ---------------------------------------------------------------------------
  // Stream hold-off
  // ---------------------------------------------------------------------------
  // Stream frames take their precharge from the shared pool only. The tests
  // are registered from the occupancy, so a precharge is granted only when
  // neither stage 2 nor a grant has changed the occupancy or the pool in the
  // cycles before, and never beside a pick.
  wire pc_go;
  wire pc_charge;
  wire [8:0] pc_amount_reg;
  wire [12:0] pc_back_reg;
  wire [NQ*OW-1:0] occ_bus;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_occ_bus
      assign occ_bus[gq*OW+:OW] = occ[gq];
    end
  endgenerate

  tm_admit_stream u_stream (
      .clk           (clk),
      .rst           (rst),
      .port_enable   (port_enable_reg),
      .max_cells     (max_cells_reg),
      .max_x2        (max_x2_reg),
      .max_x3        (max_x3_reg),
      .strict        (strict_reg),
      .limit         (limit_reg),
      .occ_bus       (occ_bus),
      .free          (free_reg),
      .busy          (pick || s2 || s2_last || cfg_new_reg || (cfg_age_reg != 2'd0)),
      .pc_req        (pc_req),
      .pc_class      (pc_class),
      .pc_reach      (pc_reach),
      .pc_cancel     (pc_cancel),
      .pc_return     (pc_return),
      .pc_gnt        (pc_gnt),
      .pc_go         (pc_go),
      .pc_charge     (pc_charge),
      .pc_amount_reg (pc_amount_reg),
      .pc_back_reg   (pc_back_reg),
      .pc_pop        ((s2 && !s2_ring) ? (2'b01 << s2_port[0]) : 2'b00),
      .pc_head_amount(pc_head_amount)
  );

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
  integer z;
  always @(posedge clk) begin
    if (rst) begin
      rr_reg            <= 2'd0;
      pick              <= 1'b0;
      s2                <= 1'b0;
      s2_last           <= 1'b0;
      pp                <= 2'd0;
      s2_port           <= 2'd0;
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
      enq_valid         <= 4'd0;
      sq_clr            <= 1'b0;
      for (z = 0; z < `TM_NPORT; z = z + 1) part_reg[z] <= {PW{1'b0}};
      for (z = 0; z < NQ; z = z + 1) occ[z] <= {OW{1'b0}};
      for (z = 0; z < `TM_NPORT; z = z + 1) begin
        dq_wp[z] <= 2'd0;
        dq_rp[z] <= 2'd0;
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
      free_reg       <= (pool_used >= pool_limit_reg) ? {PW{1'b0}} : pool_left;
      free_small_reg <= left_none ? {SW{1'b0}} :
                        (left_next >= {{(PW - SW) {1'b0}}, {SW{1'b1}}}) ? {SW{1'b1}} : left_next[SW-1:0];
      precharge_reg  <= precharge_reg + (pc_charge ? {4'd0, pc_amount_reg} : 13'd0) -
                        ((s2 && !s2_ring) ? s2_pc_amount : 13'd0) - pc_back_reg;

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
      enq_valid         <= 4'd0;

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
        s2_pc_amount <= ring ? 13'd0 : pc_head_amount[p[0]*13+:13];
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
        sq_clr          <= s2_d[`TM_DESC_SEQ_NEW] && (acc[0] || acc[1]);
        sq_clr_head     <= s2_head;
      end

      for (z = 0; z < NQ; z = z + 1) occ[z] <= late_sel[z] ? occ_grown[z] : occ_base[z];
    end
  end

  // bypass must not pass a frame whose enqueue is still in flight
  always @(*) begin
    pend_enq = enq_valid | (dw_valid ? dw_mask_reg : 4'd0) | (s2 ? s2_cand : 4'd0);
  end

endmodule
