// =============================================================================
// tm_sup_table.v : node table, arbiter, sweep and own-frame records
// =============================================================================
`include "tm_defs.vh"

module tm_sup_table (
    input wire clk,
    input wire rst,
    input wire sweep_start,

    // configuration and time base
    input wire [`TM_MODE_W-1:0] cfg_mode,
    input wire [          47:0] cfg_own_mac,
    input wire                  cfg_il_enable,
    input wire                  cfg_tx_enable,
    input wire                  cfg_table_enable,
    input wire [          14:0] cfg_forget,
    input wire [          14:0] cfg_break,
    input wire [          15:0] now,
    input wire                  sweep_tick,

    // supervision frames taken on A and B
    input wire        rx_a_take,
    input wire        rx_a_own,
    input wire [47:0] rx_a_mac,
    input wire        rx_b_take,
    input wire        rx_b_own,
    input wire [47:0] rx_b_mac,

    // learn offers
    input wire        learn_valid,
    input wire [47:0] learn_mac,

    // host read window
    input  wire        host_read,
    input  wire [ 7:0] host_index,
    output wire        node_latched,
    output wire        node_valid,
    output wire        node_proxy,
    output wire        node_one_path,
    output wire [47:0] node_mac,
    output wire [15:0] node_seen_a,
    output wire [15:0] node_seen_b,

    // proxy walker reads
    input  wire        walk_req,
    input  wire [ 7:0] walk_index,
    output wire        walk_done,
    output wire [ 7:0] walk_done_index,
    output wire        walk_proxy,
    output wire [47:0] walk_mac,

    // status and events
    output wire       init_done,
    output wire [8:0] node_count,
    output wire       own_one_path,
    output wire       ev_node_full,
    output wire       ev_learn_drop,
    output wire       ev_ring_break
);

  // ===========================================================================
  // Entry and row layout
  // ===========================================================================
  localparam WAYS = 4;
  localparam SETS = 64;
  localparam SET_W = 6;
  localparam [SET_W-1:0] LAST_SET = 6'd63;
  localparam ENTRY_W = 83;
  localparam ROW_W = WAYS * ENTRY_W;

  localparam MAC_LO = 0;
  localparam SEEN_A_LO = 48;
  localparam SEEN_B_LO = 64;
  localparam VALID_BIT = 80;
  localparam PROXY_BIT = 81;
  localparam ONE_BIT = 82;

  // ===========================================================================
  // Operations and phases
  // ===========================================================================
  localparam [2:0] OP_UPD_A = 3'd0;
  localparam [2:0] OP_UPD_B = 3'd1;
  localparam [2:0] OP_LEARN = 3'd2;
  localparam [2:0] OP_HOST = 3'd3;
  localparam [2:0] OP_WALK = 3'd4;
  localparam [2:0] OP_SWEEP = 3'd5;

  localparam [1:0] PHASE_READ = 2'd0;
  localparam [1:0] PHASE_JUDGE = 2'd1;
  localparam [1:0] PHASE_WRITE = 2'd2;

  function [SET_W-1:0] set_of;
    input [47:0] mac;
    begin
      set_of = mac[5:0] ^ mac[11:6] ^ mac[17:12] ^ mac[23:18] ^
               mac[29:24] ^ mac[35:30] ^ mac[41:36] ^ mac[47:42];
    end
  endfunction

  // path judgement shared by the entries and the own-frame records: a path
  // is heard within the break time, and a one-path split needs the heard
  // path two units inside it, so a node whose two ages grow together as it
  // leaves is never split
  function heard;
    input [15:0] age;
    input [14:0] limit;
    begin
      heard = (age <= {1'b0, limit});
    end
  endfunction

  function split_paths;
    input [15:0] age_a;
    input [15:0] age_b;
    input [14:0] limit;
    begin
      split_paths = (({1'b0, age_a} + 17'd2 <= {2'b00, limit}) & !heard(age_b, limit)) |
                    (({1'b0, age_b} + 17'd2 <= {2'b00, limit}) & !heard(age_a, limit));
    end
  endfunction

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  reg             init_reg;
  reg [SET_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (rst || sweep_start) begin
      init_reg     <= 1'b1;
      init_row_reg <= {SET_W{1'b0}};
    end else if (init_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_SET) init_reg <= 1'b0;
    end
  end

  wire flush = rst | sweep_start | init_reg;

  // ===========================================================================
  // Requests
  // ===========================================================================
  reg        upd_a_reg;
  reg [47:0] upd_a_mac_reg;
  reg        upd_b_reg;
  reg [47:0] upd_b_mac_reg;
  reg        learn_reg;
  reg [47:0] learn_mac_reg;
  reg        host_pending_reg;
  reg [ 7:0] host_index_reg;
  reg        sweep_pending_reg;
  reg [SET_W-1:0] sweep_set_reg;

  reg        op_valid_reg;
  reg [ 1:0] op_phase_reg;
  reg [ 2:0] op_kind_reg;
  reg [47:0] op_mac_reg;
  reg [SET_W-1:0] op_set_reg;
  reg [ 1:0] op_way_reg;

  wire       redbox = (cfg_mode == `TM_MODE_REDBOX_SAN) | (cfg_mode == `TM_MODE_REDBOX_PRP);
  wire       learn_offer = learn_valid & redbox & !learn_mac[40] & (learn_mac != cfg_own_mac) &
                           cfg_il_enable & !flush;
  wire       take_a = rx_a_take & !rx_a_own & cfg_table_enable & !flush;
  wire       take_b = rx_b_take & !rx_b_own & cfg_table_enable & !flush;

  // One read-modify-write at a time: a grant is made while no operation is in
  // its read or judge phase, so the next read always follows the last write.
  // A grant in a reset cycle loads only op_mac_reg, op_set_reg and op_way_reg,
  // which nothing reads before op_valid_reg is set, so rst stays off this path.
  wire       can_grant = !(sweep_start | init_reg) & (!op_valid_reg | (op_phase_reg == PHASE_WRITE));
  wire       sweep_in_flight = op_valid_reg & (op_kind_reg == OP_SWEEP);
  wire       walk_in_flight = op_valid_reg & (op_kind_reg == OP_WALK);
  wire       sweep_ready = sweep_pending_reg & !sweep_in_flight;

  wire       grant_a = can_grant & upd_a_reg;
  wire       grant_b = can_grant & !upd_a_reg & upd_b_reg;
  wire       grant_learn = can_grant & !upd_a_reg & !upd_b_reg & learn_reg;
  wire       grant_maint = can_grant & !upd_a_reg & !upd_b_reg & !learn_reg;
  // a sweep tick ranks above host reads and the walker, so neither can
  // hold a set visit past the next tick however fast the host reads
  wire       walk_ready = walk_req & !walk_in_flight;
  wire       grant_sweep = grant_maint & sweep_ready;
  wire       grant_host = grant_maint & !sweep_ready & host_pending_reg;
  wire       grant_walk = grant_maint & !sweep_ready & !host_pending_reg & walk_ready;
  wire       grant = grant_a | grant_b | grant_learn | grant_host | grant_walk | grant_sweep;

  reg  [ 2:0] grant_kind;
  reg  [47:0] grant_mac;
  reg  [ 7:0] grant_index;

  always @(*) begin
    grant_kind  = OP_SWEEP;
    grant_mac   = learn_mac_reg;
    grant_index = {sweep_set_reg, 2'd0};
    if (grant_a) begin
      grant_kind = OP_UPD_A;
      grant_mac  = upd_a_mac_reg;
    end else if (grant_b) begin
      grant_kind = OP_UPD_B;
      grant_mac  = upd_b_mac_reg;
    end else if (grant_learn) begin
      grant_kind = OP_LEARN;
    end else if (grant_host) begin
      grant_kind  = OP_HOST;
      grant_index = host_index_reg;
    end else if (grant_walk) begin
      grant_kind  = OP_WALK;
      grant_index = walk_index;
    end
  end

  wire grant_keyed = grant_a | grant_b | grant_learn;

  // A learn offer waits in one register until granted, and an offer of the
  // MAC already waiting merges with it. The register is free again before the
  // next offer of a 60-byte interlink frame, so only faster offers are dropped.
  // A disabled interlink and a mode change empty it, so no learn offered in
  // the old mode reaches the table after the sweep.
  wire learn_merge = learn_reg & (learn_mac == learn_mac_reg);
  wire learn_hold = learn_offer & (!learn_reg | grant_learn | learn_merge);
  wire learn_drop = learn_offer & !learn_hold;

  always @(posedge clk) begin
    if (flush) begin
      upd_a_reg         <= 1'b0;
      upd_b_reg         <= 1'b0;
      learn_reg         <= 1'b0;
      sweep_pending_reg <= 1'b0;
      sweep_set_reg     <= {SET_W{1'b0}};
      op_valid_reg      <= 1'b0;
      op_phase_reg      <= PHASE_READ;
      op_kind_reg       <= OP_SWEEP;
    end else begin
      if (take_a) upd_a_reg <= 1'b1;
      else if (grant_a) upd_a_reg <= 1'b0;
      if (take_b) upd_b_reg <= 1'b1;
      else if (grant_b) upd_b_reg <= 1'b0;
      if (!cfg_il_enable) learn_reg <= 1'b0;
      else if (learn_hold) learn_reg <= 1'b1;
      else if (grant_learn) learn_reg <= 1'b0;
      if (sweep_tick) sweep_pending_reg <= 1'b1;
      else if (grant_sweep) sweep_pending_reg <= 1'b0;
      if (grant_sweep) sweep_set_reg <= sweep_set_reg + 1'b1;

      if (grant) begin
        op_valid_reg <= 1'b1;
        op_phase_reg <= PHASE_READ;
        op_kind_reg  <= grant_kind;
      end else if (op_valid_reg) begin
        op_phase_reg <= op_phase_reg + 2'd1;
        if (op_phase_reg == PHASE_WRITE) op_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_a) upd_a_mac_reg <= rx_a_mac;
    if (take_b) upd_b_mac_reg <= rx_b_mac;
    if (learn_hold) learn_mac_reg <= learn_mac;
    if (grant) begin
      op_mac_reg <= grant_mac;
      op_set_reg <= grant_keyed ? set_of(grant_mac) : grant_index[7:2];
      op_way_reg <= grant_index[1:0];
    end
  end

  // ===========================================================================
  // Row RAM
  // ===========================================================================
  wire             phase_read = op_valid_reg & (op_phase_reg == PHASE_READ);
  wire             phase_judge = op_valid_reg & (op_phase_reg == PHASE_JUDGE);
  wire             phase_write = op_valid_reg & (op_phase_reg == PHASE_WRITE);
  wire             op_writes = (op_kind_reg == OP_UPD_A) | (op_kind_reg == OP_UPD_B) |
                               (op_kind_reg == OP_LEARN) | (op_kind_reg == OP_SWEEP);
  wire             row_write = phase_write & op_writes;
  wire [ROW_W-1:0] row;
  wire [ROW_W-1:0] row_next;

  tm_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk  (clk),
      .en   (init_reg | phase_read | row_write),
      .we   (init_reg | row_write),
      .addr (init_reg ? init_row_reg : op_set_reg),
      .wdata(init_reg ? {ROW_W{1'b0}} : row_next),
      .rdata(row)
  );

  // ===========================================================================
  // Judge phase
  // ===========================================================================
  // The row read stays on the RAM output until the write phase, because the
  // RAM is not enabled in between.
  wire [WAYS-1:0] match;
  wire [WAYS-1:0] free;
  wire [WAYS-1:0] forget;
  wire [WAYS-1:0] one_next;
  wire [WAYS-1:0] rise;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_judge
      wire [ENTRY_W-1:0] entry = row[w*ENTRY_W+:ENTRY_W];
      wire [15:0] age_a = now - entry[SEEN_A_LO+:16];
      wire [15:0] age_b = now - entry[SEEN_B_LO+:16];
      wire ring = entry[VALID_BIT] & !entry[PROXY_BIT];
      wire one_path = ring & split_paths(age_a, age_b, cfg_break);
      wire both_paths = ring & heard(age_a, cfg_break) & heard(age_b, cfg_break);

      assign match[w] = entry[VALID_BIT] & (entry[MAC_LO+:48] == op_mac_reg);
      assign free[w] = !entry[VALID_BIT];
      assign forget[w] = entry[VALID_BIT] & (age_a > {1'b0, cfg_forget}) &
          (age_b > {1'b0, cfg_forget});
      assign one_next[w] = one_path | (entry[ONE_BIT] & !both_paths);
      assign rise[w] = one_path & !entry[ONE_BIT] & !forget[w];
    end
  endgenerate

  reg [WAYS-1:0] match_reg;
  reg [WAYS-1:0] free_reg;
  reg [WAYS-1:0] forget_reg;
  reg [WAYS-1:0] one_next_reg;
  reg [WAYS-1:0] rise_reg;

  always @(posedge clk) begin
    if (phase_judge) begin
      match_reg    <= match;
      free_reg     <= free;
      forget_reg   <= forget;
      one_next_reg <= one_next;
      rise_reg     <= rise;
    end
  end

  // ===========================================================================
  // Write phase
  // ===========================================================================
  wire            hit_any = |match_reg;
  wire            free_any = |free_reg;
  wire [WAYS-1:0] first_free = free_reg & ~{free_reg[2:0], 1'b0} & ~{free_reg[1:0], 2'b0} &
                               ~{free_reg[0], 3'b0};
  wire            keyed = (op_kind_reg == OP_UPD_A) | (op_kind_reg == OP_UPD_B) |
                          (op_kind_reg == OP_LEARN);
  wire            learn = (op_kind_reg == OP_LEARN);
  wire            update_a = (op_kind_reg == OP_UPD_A);
  wire            update_b = (op_kind_reg == OP_UPD_B);
  wire            sweep = (op_kind_reg == OP_SWEEP);
  wire            allocate = phase_write & keyed & !hit_any & free_any;
  wire            full = phase_write & keyed & !hit_any & !free_any;

  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_write
      wire [ENTRY_W-1:0] entry = row[w*ENTRY_W+:ENTRY_W];
      reg  [ENTRY_W-1:0] entry_next;

      always @(*) begin
        entry_next = entry;
        if (sweep) begin
          if (forget_reg[w]) entry_next = {ENTRY_W{1'b0}};
          else entry_next[ONE_BIT] = one_next_reg[w];
        end else if (hit_any) begin
          if (match_reg[w]) begin
            if (update_a || (learn && entry[PROXY_BIT])) entry_next[SEEN_A_LO+:16] = now;
            if (update_b || (learn && entry[PROXY_BIT])) entry_next[SEEN_B_LO+:16] = now;
            if (!learn) entry_next[PROXY_BIT] = 1'b0;
          end
        end else if (first_free[w]) begin
          entry_next = {1'b0, learn, 1'b1, now, now, op_mac_reg};
        end
      end

      assign row_next[w*ENTRY_W+:ENTRY_W] = entry_next;
    end
  endgenerate

  // ===========================================================================
  // Host window and walker results
  // ===========================================================================
  wire [ENTRY_W-1:0] chosen = row[op_way_reg*ENTRY_W+:ENTRY_W];
  wire               host_done = phase_judge & (op_kind_reg == OP_HOST);

  reg                node_latched_reg;
  reg  [ENTRY_W-1:0] node_reg;
  reg                walk_done_reg;
  reg  [        7:0] walk_done_index_reg;
  reg                walk_proxy_reg;
  reg  [       47:0] walk_mac_reg;

  // While the table is being swept free every entry reads as free at once. A
  // read cut off by a mode change is asked again, and so answered that way.
  always @(posedge clk) begin
    if (rst) begin
      host_pending_reg <= 1'b0;
      node_latched_reg <= 1'b0;
      node_reg         <= {ENTRY_W{1'b0}};
      walk_done_reg    <= 1'b0;
    end else begin
      walk_done_reg <= phase_judge & (op_kind_reg == OP_WALK) & !flush;
      if (host_read) begin
        host_pending_reg <= 1'b1;
        node_latched_reg <= 1'b0;
      end else if (host_pending_reg && init_reg) begin
        host_pending_reg <= 1'b0;
        node_latched_reg <= 1'b1;
        node_reg         <= {ENTRY_W{1'b0}};
      end else if (sweep_start && op_valid_reg && (op_kind_reg == OP_HOST)) begin
        host_pending_reg <= 1'b1;
      end else begin
        if (grant_host) host_pending_reg <= 1'b0;
        if (host_done && !flush) begin
          node_latched_reg <= !host_pending_reg;
          node_reg         <= chosen;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (host_read) host_index_reg <= host_index;
    if (phase_judge) begin
      walk_done_index_reg <= {op_set_reg, op_way_reg};
      walk_proxy_reg      <= chosen[VALID_BIT] & chosen[PROXY_BIT];
      walk_mac_reg        <= chosen[MAC_LO+:48];
    end
  end

  // ===========================================================================
  // Own-frame records
  // ===========================================================================
  reg  [15:0] own_a_reg;
  reg  [15:0] own_b_reg;
  reg         tx_enable_reg;
  reg         own_flag_reg;
  reg         own_rise_reg;

  wire [15:0] own_age_a = now - own_a_reg;
  wire [15:0] own_age_b = now - own_b_reg;
  wire        own_split = split_paths(own_age_a, own_age_b, cfg_break);
  wire        own_both = heard(own_age_a, cfg_break) & heard(own_age_b, cfg_break);
  wire        own_judge = phase_judge & sweep & cfg_tx_enable;
  wire        tx_rise = cfg_tx_enable & !tx_enable_reg;

  // a record not seen since the transmit bit rose counts as seen when it rose
  always @(posedge clk) begin
    if (rst) begin
      own_a_reg     <= 16'd0;
      own_b_reg     <= 16'd0;
      tx_enable_reg <= 1'b0;
      own_flag_reg  <= 1'b0;
      own_rise_reg  <= 1'b0;
    end else begin
      tx_enable_reg <= cfg_tx_enable;
      own_rise_reg  <= 1'b0;
      if (sweep_start) begin
        own_a_reg    <= 16'd0;
        own_b_reg    <= 16'd0;
        own_flag_reg <= 1'b0;
      end else if (tx_rise) begin
        own_a_reg <= now;
        own_b_reg <= now;
      end else begin
        if (rx_a_take && rx_a_own) own_a_reg <= now;
        if (rx_b_take && rx_b_own) own_b_reg <= now;
        if (own_judge && !flush) begin
          if (own_split) own_flag_reg <= 1'b1;
          else if (own_both) own_flag_reg <= 1'b0;
          own_rise_reg <= own_split & !own_flag_reg;
        end
      end
    end
  end

  // ===========================================================================
  // Count and events
  // ===========================================================================
  reg  [8:0] count_reg;
  reg        full_reg;
  reg        learn_drop_reg;

  wire [2:0] forget_count = {2'd0, forget_reg[0]} + {2'd0, forget_reg[1]} +
                            {2'd0, forget_reg[2]} + {2'd0, forget_reg[3]};
  wire [2:0] rise_count = {2'd0, rise_reg[0]} + {2'd0, rise_reg[1]} + {2'd0, rise_reg[2]} +
                          {2'd0, rise_reg[3]} + {2'd0, own_rise_reg};
  wire       sweep_write = phase_write & sweep;

  always @(posedge clk) begin
    if (flush) begin
      count_reg <= 9'd0;
    end else if (allocate) begin
      count_reg <= count_reg + 9'd1;
    end else if (sweep_write) begin
      count_reg <= count_reg - {6'd0, forget_count};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      full_reg       <= 1'b0;
      learn_drop_reg <= 1'b0;
    end else begin
      full_reg       <= full & !sweep_start;
      learn_drop_reg <= learn_drop;
    end
  end

  // Up to five flags rise in one visit, the own record's included, and leave
  // one pulse a cycle. Two sweep writes are at least four cycles apart and the
  // own flag rises once until it clears, so no more than five ever wait.
  reg  [2:0] ring_pending_reg;
  reg        ring_pulse_reg;

  wire [2:0] ring_total = ring_pending_reg + ((sweep_write && !sweep_start) ? rise_count : 3'd0);
  wire       ring_any = (ring_total != 3'd0);

  always @(posedge clk) begin
    if (rst) begin
      ring_pending_reg <= 3'd0;
      ring_pulse_reg   <= 1'b0;
    end else begin
      ring_pending_reg <= ring_total - {2'd0, ring_any};
      ring_pulse_reg   <= ring_any;
    end
  end

  assign ev_ring_break   = ring_pulse_reg;
  assign init_done       = !init_reg;
  assign node_count      = count_reg;
  assign own_one_path    = own_flag_reg;
  assign ev_node_full    = full_reg;
  assign ev_learn_drop   = learn_drop_reg;

  assign node_latched    = node_latched_reg;
  assign node_valid      = node_reg[VALID_BIT];
  assign node_proxy      = node_reg[PROXY_BIT];
  assign node_one_path   = node_reg[ONE_BIT];
  assign node_mac        = node_reg[MAC_LO+:48];
  assign node_seen_a     = node_reg[SEEN_A_LO+:16];
  assign node_seen_b     = node_reg[SEEN_B_LO+:16];

  assign walk_done       = walk_done_reg;
  assign walk_done_index = walk_done_index_reg;
  assign walk_proxy      = walk_proxy_reg;
  assign walk_mac        = walk_mac_reg;

endmodule
