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

    // precharge of interlink and host frames
    input  wire [1:0] pc_req,
    output reg  [1:0] pc_gnt,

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

    // hold state of the interlink head frame
    input  wire [`TM_CELL_W-1:0] hold_head,
    output wire                  hold_wait,
    output wire                  hold_drop
);

  localparam CW = `TM_CELL_W;
  localparam NQ = `TM_NPORT * `TM_NCLASS;
  localparam DW = `TM_DESC_W;
  localparam NCAM = 8;
  // cells outside the shared pool: the free-list sentinel, the writers'
  // spares and the two ring reserves
  localparam POOL_TOTAL = `TM_NCELL - 1 - 8 - 12;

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
  always @(posedge clk) begin
    max_cells_reg   <= cells_of(cfg_max_len - 14'd4);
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

  reg [`TM_NCELL-1:0] hold_wait_reg;
  reg [`TM_NCELL-1:0] hold_drop_reg;
  assign hold_wait = hold_wait_reg[hold_head];
  assign hold_drop = hold_drop_reg[hold_head];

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
  // admission path starts at a decision port. The ring ports go first, which
  // answers two ring decisions of one cycle within 3 cycles. Interlink and
  // host frames are never dropped, so their answer leaves from the input.
  //
  // The pick is registered one cycle ahead, from the FIFO counts as they
  // will be and the writer records as they are, so the pick drives the
  // admission selects from a register. A port is not picked again until its
  // writer has seen the previous result, because until then the oldest
  // undecided record is still the frame just admitted.
  reg pick;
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
      rp_next = dq_rp[y] + {1'b0, pick && pp == y[1:0]};
      ready_next[y] = (wp_next != rp_next) && und_valid[y] && !(pick && pp == y[1:0]) &&
          !res_valid[y];
    end

    pick_next = 1'b1;
    if (ready_next[1:0] == 2'b11) pp_next = {1'b0, rr_next[0]};
    else if (ready_next[0]) pp_next = 2'd0;
    else if (ready_next[1]) pp_next = 2'd1;
    else if (ready_next[3:2] == 2'b11) pp_next = {1'b1, rr_next[1]};
    else if (ready_next[2]) pp_next = 2'd2;
    else if (ready_next[3]) pp_next = 2'd3;
    else begin
      pick_next = 1'b0;
      pp_next   = 2'd0;
    end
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
  wire d_settled = cam_settled[d_cam];

  // ---------------------------------------------------------------------------
  // Occupancy and shared pool
  // ---------------------------------------------------------------------------
  reg [11:0] occ[0:NQ-1];
  reg [17:0] committed_reg;
  reg [12:0] adm_delta_reg;
  reg [12:0] precharge_reg;
  reg [17:0] committed_sum;
  integer m;
  always @(*) begin
    committed_sum = 18'd0;
    for (m = 0; m < NQ; m = m + 1)
    committed_sum = committed_sum + {6'd0, (occ[m] > reserve_reg[m*12+:12]) ? occ[m] : reserve_reg[m*12+:12]};
  end

  wire    [17:0] pool_used = committed_reg + {5'd0, adm_delta_reg} + {5'd0, precharge_reg};
  wire    [13:0] shared_free = (pool_used >= POOL_TOTAL) ? 14'd0 : POOL_TOTAL - pool_used[13:0];

  // release picked this cycle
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

  reg [1:0] rc[0:`TM_NCELL-1];
  wire [CW-1:0] r_head = rel_head[rel_e*CW+:CW];
  wire [1:0] rc_now = rc[r_head];
  wire rel_last = (rc_now == 2'd1);
  wire rel_go = rel_pick && !(rel_last && fr_valid && !fr_ready);
  wire [4:0] rel_q = {rel_e, rel_class[rel_e*3+:3]};
  wire [6:0] rel_n = rel_charge[rel_e*7+:7];

  // The occupancy is lowered one cycle after a release, which keeps the
  // release pick and its reference-count read off the occupancy counters.
  reg rel_dec_valid_reg;
  reg [4:0] rel_dec_q_reg;
  reg [6:0] rel_dec_n_reg;

  reg [3:0] pend_enq;

  // ---------------------------------------------------------------------------
  // Admission of the picked decision
  // ---------------------------------------------------------------------------
  wire [1:0] p = pp;
  wire ring = !p[1];
  wire [3:0] dest = d[`TM_DESC_DEST] & ~(4'b0001 << p);
  wire [2:0] cls = d[`TM_DESC_CLASS];
  wire [CW-1:0] head = und_head[p*CW+:CW];
  wire rec_done = und_done[p];
  wire rec_empty = und_empty[p];
  wire [6:0] charge = rec_done ? und_ncells[p*7+:7] : d_cells;
  wire other = !p[0];
  wire [1:0] other_port = {1'b0, other};
  wire        bypass = ring && dest[other_port] && byp_ready[other] && !pend_enq[other_port] &&
                       bp_holding[p[0]] && und_held[p] && (bp_tag[p[0]*3+:3] == und_tag[p*3+:3]);
  wire        hold_match = ring && bp_holding[p[0]] && und_held[p] &&
                           (bp_tag[p[0]*3+:3] == und_tag[p*3+:3]);

  // A release in the same cycle is not credited to the admission, like the
  // pool count, which is one cycle old. This keeps the release pick and its
  // reference-count read off the admission path.
  reg [3:0] acc;
  reg [3:0] drop;
  reg [13:0] left;
  reg [13:0] need_sum;
  reg [4:0] qi;
  reg [11:0] base;
  reg [12:0] grown;
  reg [11:0] resv;
  reg [11:0] lim;
  reg [12:0] need;
  integer e;
  always @(*) begin
    acc      = 4'd0;
    drop     = 4'd0;
    left     = shared_free;
    need_sum = 14'd0;
    for (e = 0; e < 4; e = e + 1) begin
      qi    = {e[1:0], cls};
      base  = occ[qi];
      grown = {1'b0, base} + {6'd0, charge};
      resv  = reserve_reg[qi*12+:12];
      lim   = limit_reg[qi*12+:12];
      need  = ((grown > {1'b0, resv}) ? grown : {1'b0, resv}) - {1'b0, (base > resv) ? base : resv};
      if (dest[e] && !(bypass && e[1:0] == {1'b0, other})) begin
        if (!ring) begin
          acc[e]   = 1'b1;
          need_sum = need_sum + need;
        end else if ((rec_empty) || (e == `TM_DEST_IL && d[`TM_DESC_HOLD] && !d_camok)) begin
          drop[e] = 1'b1;
        end else if (grown <= {1'b0, resv} || (grown <= {1'b0, lim} && {1'b0, need} <= left)) begin
          acc[e]   = 1'b1;
          left     = left - need;
          need_sum = need_sum + need;
        end else begin
          drop[e] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream hold-off
  // ---------------------------------------------------------------------------
  // An egress is closed to stream frames while it holds more than two maximum
  // frames in all its classes, or while a class queue cannot take a maximum
  // frame below its limit. A queue whose limit is below one maximum frame never
  // closes its egress, because it could never take one.
  reg     [14:0] egress_queued     [0:2];
  reg     [ 2:0] egress_closed;
  reg     [ 2:0] egress_closed_reg;
  reg            pick_last_reg;
  integer        g;
  integer        h;
  always @(*) begin
    for (g = 0; g < 3; g = g + 1) begin
      egress_queued[g] = 15'd0;
      egress_closed[g] = 1'b0;
      for (h = 0; h < `TM_NCLASS; h = h + 1) begin
        egress_queued[g] = egress_queued[g] + {3'd0, occ[g*8+h]};
        if (limit_reg[(g*8+h)*12+:12] >= {5'd0, max_cells_reg} &&
            {1'b0, occ[g*8+h]} + {6'd0, max_cells_reg} > {1'b0, limit_reg[(g*8+h)*12+:12]})
          egress_closed[g] = 1'b1;
      end
      if (egress_queued[g] > {7'd0, max_cells_reg, 1'b0}) egress_closed[g] = 1'b1;
    end
  end

  // The closed flags lag the occupancy by a cycle, so no precharge is granted
  // in the cycle after an admission, whose charge they do not show yet.
  always @(posedge clk) begin
    if (rst) begin
      egress_closed_reg <= 3'd0;
      pick_last_reg     <= 1'b0;
    end else begin
      egress_closed_reg <= egress_closed;
      pick_last_reg     <= pick;
    end
  end

  // precharge grant when no decision is taken
  wire    [   2:0] il_reach = {1'b0, port_enable_reg[1:0]};
  wire    [   2:0] host_reach = port_enable_reg[2:0];
  wire    [   1:0] il_k = port_enable_reg[0] + port_enable_reg[1];
  wire    [   1:0] host_k = il_k + port_enable_reg[2];
  wire    [   1:0] il_kk = (il_k == 2'd0) ? 2'd1 : il_k;
  wire    [   1:0] host_kk = (host_k == 2'd0) ? 2'd1 : host_k;
  wire    [  12:0] il_amount = max_cells_reg * il_kk;
  wire    [  12:0] host_amount = max_cells_reg * host_kk;
  wire             il_open = (il_reach & egress_closed_reg) == 3'd0;
  wire             host_open = (host_reach & egress_closed_reg) == 3'd0;
  wire             il_go = pc_req[0] && il_open && ({1'b0, il_amount} <= shared_free);
  wire             host_go = pc_req[1] && host_open && ({1'b0, host_amount} <= shared_free);
  wire    [   1:0] pc_pick = il_go ? 2'd1 : host_go ? 2'd2 : 2'd0;
  wire             pc_host = pc_pick[1];
  wire    [  12:0] pc_amount = pc_host ? host_amount : il_amount;
  wire             pc_go = !pick && !pick_last_reg && (pc_pick != 2'd0);

  // precharge amounts kept per stream port until its decision
  reg     [  12:0] pc_fifo                                                                  [0:7];
  reg     [   2:0] pc_wp                                                                    [0:1];
  reg     [   2:0] pc_rp                                                                    [0:1];
  wire    [  12:0] pc_release = (pick && !ring) ? pc_fifo[{p[0], pc_rp[p[0]][1:0]}] : 13'd0;

  // ---------------------------------------------------------------------------
  // Registered results
  // ---------------------------------------------------------------------------
  reg     [   3:0] dw_mask_reg;

  // The reference count and hold state of an admitted frame are written one
  // cycle after its admission, off the admission path. Nothing reads them for
  // that head before then, because its first queue entry is written in the
  // same cycle.
  reg              rc_wr_valid_reg;
  reg     [CW-1:0] rc_wr_head_reg;
  reg     [   1:0] rc_wr_count_reg;
  reg              hold_wr_valid_reg;
  reg     [CW-1:0] hold_wr_head_reg;
  reg              hold_wr_wait_reg;
  reg              hold_wr_drop_reg;
  integer          z;
  always @(posedge clk) begin
    if (rst) begin
      rr_reg            <= 2'd0;
      pick              <= 1'b0;
      pp                <= 2'd0;
      rel_rr_reg        <= 2'd0;
      committed_reg     <= 18'd0;
      adm_delta_reg     <= 13'd0;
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
      fr_valid          <= 1'b0;
      rel_dec_valid_reg <= 1'b0;
      hold_wait_reg     <= {`TM_NCELL{1'b0}};
      for (z = 0; z < NQ; z = z + 1) occ[z] <= 12'd0;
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
      committed_reg <= committed_sum;
      rr_reg        <= rr_next;
      pick          <= pick_next;
      pp            <= pp_next;
      adm_delta_reg <= pick ? need_sum[12:0] : 13'd0;
      precharge_reg <= precharge_reg + (pc_go ? pc_amount : 13'd0) - pc_release;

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

      // answers of interlink and host decisions
      adm_valid[3:2]    <= dec_valid[3:2] & stream_asks;
      adm_drop[15:8]    <= 8'd0;

      // delayed writes of the previous admission
      rc_wr_valid_reg   <= 1'b0;
      hold_wr_valid_reg <= 1'b0;
      if (rc_wr_valid_reg) rc[rc_wr_head_reg] <= rc_wr_count_reg;
      if (hold_wr_valid_reg) begin
        hold_wait_reg[hold_wr_head_reg] <= hold_wr_wait_reg;
        hold_drop_reg[hold_wr_head_reg] <= hold_wr_drop_reg;
      end

      if (pick) begin
        dq_rp[p]  <= dq_rp[p] + 1'b1;
        enq_valid <= acc;
        enq_head  <= head;
        enq_class <= cls;
        if (ring) begin
          adm_valid[p]     <= (dest != 4'd0);
          adm_drop[p*4+:4] <= drop;
        end
        res_valid[p] <= 1'b1;
        res_bufmask  <= acc;
        res_charge   <= charge;
        for (z = 0; z < 4; z = z + 1) if (drop[z]) ev_tail_drop[{z[1:0], cls}] <= 1'b1;
        if (bypass) begin
          bp_go[p[0]]   <= 1'b1;
          byp_go[other] <= 1'b1;
        end else if (hold_match) begin
          bp_drop[p[0]] <= 1'b1;
        end
        byp_desc        <= d;
        dw_valid        <= (acc != 4'd0);
        dw_mask_reg     <= acc;
        dw_head         <= head;
        dw_data         <= {charge, d};
        rc_wr_valid_reg <= (acc != 4'd0);
        rc_wr_head_reg  <= head;
        rc_wr_count_reg <= acc[0] + acc[1] + acc[2] + acc[3];
        sq_clr          <= d[`TM_DESC_SEQ_NEW] && (acc[0] || acc[1]);
        sq_clr_head     <= head;
        if (!ring) pc_rp[p[0]] <= pc_rp[p[0]] + 1'b1;
      end

      if (pc_go) begin
        pc_gnt[pc_host]                         <= 1'b1;
        pc_fifo[{pc_host, pc_wp[pc_host][1:0]}] <= pc_amount;
        pc_wp[pc_host]                          <= pc_wp[pc_host] + 1'b1;
      end

      // occupancy
      for (z = 0; z < NQ; z = z + 1) begin
        occ[z] <= occ[z] + ((pick && acc[z[4:3]] && cls == z[2:0]) ? {5'd0, charge} : 12'd0)
                         - ((rel_dec_valid_reg && rel_dec_q_reg == z[4:0]) ? {5'd0, rel_dec_n_reg} : 12'd0);
      end

      // releases
      rel_dec_valid_reg <= rel_go;
      rel_dec_q_reg     <= rel_q;
      rel_dec_n_reg     <= rel_n;
      if (rel_go) begin
        rel_rr_reg <= rel_e + 1'b1;
        rc[r_head] <= rc_now - 1'b1;
      end
      if (fr_valid && fr_ready) fr_valid <= 1'b0;
      if (rel_go && rel_last) begin
        fr_valid  <= 1'b1;
        fr_head   <= r_head;
        fr_tail   <= rel_tail[rel_e*CW+:CW];
        fr_ncells <= rel_ncells[rel_e*7+:7];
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
            cam_gen[z] == settle_gen && !(pick && d_camok && d_cam == z[2:0])) begin
          if (cam_linked[z]) begin
            cam_valid[z] <= 1'b0;
            if (!cam_orphan[z]) begin
              hold_wait_reg[cam_head[z]] <= 1'b0;
              hold_drop_reg[cam_head[z]] <= settle_ok;
            end
          end else begin
            cam_settled[z] <= 1'b1;
            cam_ok[z]      <= settle_ok;
          end
        end
      end
      if (pick && d_camok) begin
        if (d_settled || (settle_valid && d[`TM_DESC_HOLD_PORT] == settle_port &&
                          d[`TM_DESC_HOLD_GEN] == settle_gen)) begin
          cam_valid[d_cam] <= 1'b0;
          if (acc[`TM_DEST_IL]) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b0;
            hold_wr_drop_reg  <= d_settled ? cam_ok[d_cam] : settle_ok;
          end
        end else begin
          cam_linked[d_cam] <= 1'b1;
          cam_orphan[d_cam] <= !acc[`TM_DEST_IL];
          cam_head[d_cam]   <= head;
          if (acc[`TM_DEST_IL]) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b1;
            hold_wr_drop_reg  <= 1'b0;
          end
        end
      end else if (pick && acc[`TM_DEST_IL]) begin
        hold_wr_valid_reg <= 1'b1;
        hold_wr_wait_reg  <= 1'b0;
        hold_wr_drop_reg  <= 1'b0;
      end
      hold_wr_head_reg <= head;
    end
  end

  // release handshake is combinational so a release is taken in one cycle
  always @(*) begin
    rel_ready = 4'd0;
    if (rel_go) rel_ready[rel_e] = 1'b1;
  end

  // bypass must not pass a frame whose enqueue is still in flight
  always @(*) begin
    pend_enq = enq_valid | (dw_valid ? dw_mask_reg : 4'd0);
  end

endmodule
