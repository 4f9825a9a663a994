// =============================================================================
// dup_table_prop.sv : delivery once per source and number, small table
// =============================================================================
`include "tm_defs.vh"

module dup_table_prop #(
    parameter FATE_GAP = 12,
    parameter LOOK_GAP = 4,
    parameter QUIET    = 8
) (
    input wire clk,
    input wire rst,

    // one of the two sources watched with one number
    input wire        watch_source,
    input wire [15:0] watch_seq,

    // ring A and B requesters as the forwarding unit drives them
    input wire [ 1:0] lk_valid,
    input wire [ 1:0] lk_pick,
    input wire [31:0] lk_seq,
    input wire [ 1:0] fate_valid,
    input wire [ 1:0] fate_ok,

    // interlink requester: frames final when they ask
    input wire        il_valid,
    input wire        il_pick,
    input wire [15:0] il_seq,

    // DANP for the whole run: ring LOOKUPs final, no fates, no interlink
    input wire        danp
);

  localparam NREQ = `TM_NREQ;

  // two sources that share their set in both banks at two sets a bank, and
  // a suppression list turned off, as it sets only the forward flag
  localparam [47:0] source0 = 48'h0000_0000_0001;
  localparam [47:0] source1 = 48'h0000_0000_0201;
  localparam [15:0] cfg_suppress_age = 16'd0;
  localparam GEN_W = `TM_GEN_W;
  localparam PORT_W = `TM_PORT_W;

  wire [          47:0] src_a = lk_pick[0] ? source1 : source0;
  wire [          47:0] src_b = lk_pick[1] ? source1 : source0;
  wire [          47:0] src_il = il_pick ? source1 : source0;
  wire [          47:0] watch_src = watch_source ? source1 : source0;

  wire                  init_done;
  wire [      NREQ-1:0] lk_ready;
  wire [      NREQ-1:0] vd_valid;
  wire [ NREQ*`TM_VD_W-1:0] vd_code;
  wire [      NREQ-1:0] vd_forward;
  wire [NREQ*GEN_W-1:0] vd_gen;
  wire [NREQ*PORT_W-1:0] vd_wait_port;
  wire [NREQ*GEN_W-1:0] vd_wait_gen;
  wire                  settle_valid;
  wire [    PORT_W-1:0] settle_port;
  wire [     GEN_W-1:0] settle_gen;
  wire                  settle_ok;
  wire                  mk_ready;
  wire                  ev_evict;

  tm_dup_table #(
      .SETS (2),
      .WAYS (1),
      .STASH(2),
      .WIN  (8)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .sweep_start     (1'b0),
      .cfg_aging       (16'd0),
      .cfg_suppress_age(cfg_suppress_age),
      .cfg_skew_time   (16'd0),
      .lk_valid        ({il_valid, lk_valid}),
      .lk_ready        (lk_ready),
      .lk_src          ({src_il, src_b, src_a}),
      .lk_seq          ({il_seq, lk_seq}),
      .lk_final        ({1'b1, danp, danp}),
      .vd_valid        (vd_valid),
      .vd_code         (vd_code),
      .vd_forward      (vd_forward),
      .vd_gen          (vd_gen),
      .vd_wait_port    (vd_wait_port),
      .vd_wait_gen     (vd_wait_gen),
      .fate_valid      ({1'b0, fate_valid}),
      .fate_ok         ({1'b0, fate_ok}),
      .settle_valid    (settle_valid),
      .settle_port     (settle_port),
      .settle_gen      (settle_gen),
      .settle_ok       (settle_ok),
      .mk_valid        (1'b0),
      .mk_ready        (mk_ready),
      .mk_src          (48'd0),
      .mk_seq          (16'd0),
      .ev_evict        (ev_evict),
      .ev_window_restart()
  );

  // ---------------------------------------------------------------------------
  // Requester state: a port looks up one frame, then gives its fate
  // ---------------------------------------------------------------------------
  reg        started_reg = 1'b0;
  reg        watch_source_reg;
  reg [15:0] watch_seq_reg;
  reg [ 1:0] lk_hold_reg;
  reg [ 1:0] lk_pick_reg;
  reg [31:0] lk_seq_reg;
  reg [ 1:0] looked_reg;
  reg [ 4:0] since_fate_reg [0:1];

  // frame of each port: watched or not, its verdict and its fate
  reg [ 1:0] f_open_reg;
  reg [ 1:0] f_watch_reg;
  reg [ 1:0] f_code_ok_reg;
  reg [ 1:0] f_code_reg    [0:1];
  reg [ 1:0] f_fate_ok_reg;
  reg [ 1:0] f_fated_reg;

  // a deferred watched frame, from its verdict until its own fate and the
  // settlement it names are both known
  reg [ 1:0] r_valid_reg;
  reg [ 1:0] r_current_reg;
  reg [ 1:0] r_settled_reg;
  reg [ 1:0] r_failed_reg;
  reg [ 1:0] r_fated_reg;
  reg [ 1:0] r_good_reg;
  reg [ 1:0] r_wport_reg   [0:1];
  reg [ 3:0] r_wgen_reg    [0:1];

  // the interlink frame: watched or not, and its deferral until settled
  reg        il_hold_reg;
  reg        il_pick_reg;
  reg [15:0] il_seq_reg;
  reg        il_open_reg;
  reg        il_watch_reg;
  reg        danp_reg;

  // watched interlink deferrals until their settlements
  reg [ 1:0] il_wait_reg;
  reg [ 3:0] il_wgen_reg   [0:1];

  reg [ 1:0] delivered_reg;
  reg        need_reg;
  reg [ 5:0] quiet_reg;

  wire [1:0] take = lk_valid & lk_ready[1:0];
  wire [1:0] fate = fate_valid;

  // ---------------------------------------------------------------------------
  // Delivery events
  // ---------------------------------------------------------------------------
  // NEW with a good fate, or DEFER with a good fate and a failed first copy
  reg [1:0] code_now     [0:1];
  reg [1:0] code_known;
  reg [1:0] fate_known;
  reg [1:0] fate_good;
  reg [1:0] deliver_now;
  reg [1:0] need_now;
  reg [1:0] defer_open;
  reg [1:0] settle_hit;
  reg [1:0] r_settled;
  reg [1:0] r_failed;
  reg [1:0] r_fated;
  reg [1:0] r_good;
  reg [1:0] d_deliver;
  reg [1:0] d_close;
  integer p;

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      code_now[p]   = vd_valid[p] ? vd_code[p*2+:2] : f_code_reg[p];
      code_known[p] = vd_valid[p] || f_code_ok_reg[p];
      fate_known[p] = fate[p] || f_fated_reg[p];
      fate_good[p]  = fate[p] ? fate_ok[p] : f_fate_ok_reg[p];
      // the event fires in the cycle where the last of verdict and fate arrives
      // a final LOOKUP has no fate, and its frame is good
      deliver_now[p] = f_watch_reg[p] && f_open_reg[p] && code_known[p] && (fate_known[p] || danp_reg) &&
          (vd_valid[p] || fate[p]) && (fate_good[p] || danp_reg) && code_now[p] == `TM_VD_NEW;
      need_now[p] = f_watch_reg[p] && f_open_reg[p] && code_known[p] && (fate_known[p] || danp_reg) &&
          (vd_valid[p] || fate[p]) && (fate_good[p] || danp_reg) && code_now[p] != `TM_VD_STALE;
      defer_open[p] = f_watch_reg[p] && f_open_reg[p] && vd_valid[p] &&
          vd_code[p*2+:2] == `TM_VD_DEFER;
      settle_hit[p] = r_valid_reg[p] && !r_settled_reg[p] && settle_valid &&
          settle_port == r_wport_reg[p] && settle_gen == r_wgen_reg[p];
      r_settled[p] = r_settled_reg[p] || settle_hit[p];
      r_failed[p] = r_settled_reg[p] ? r_failed_reg[p] : !settle_ok;
      r_fated[p] = r_fated_reg[p] || (r_current_reg[p] && fate[p]);
      r_good[p] = r_fated_reg[p] ? r_good_reg[p] : fate_ok[p];
      // delivered when its own fate is good and the copy it waits for failed
      d_deliver[p] = r_valid_reg[p] && r_settled[p] && r_fated[p] && r_good[p] && r_failed[p];
      d_close[p] = r_valid_reg[p] && r_fated[p] && (!r_good[p] || r_settled[p]);
    end
  end

  // an injection: NEW, or a DEFER settled with settle_ok low
  wire il_take = il_valid && lk_ready[`TM_PORT_IL];
  wire il_verdict = il_open_reg && vd_valid[`TM_PORT_IL];
  wire [1:0] il_code = vd_code[2*`TM_VD_W+:`TM_VD_W];
  wire il_inject_now = il_watch_reg && il_verdict && il_code == `TM_VD_NEW;
  wire [1:0] il_settle;
  assign il_settle[0] = il_wait_reg[0] && settle_valid && settle_port == `TM_PORT_IL && settle_gen == il_wgen_reg[0];
  assign il_settle[1] = il_wait_reg[1] && settle_valid && settle_port == `TM_PORT_IL && settle_gen == il_wgen_reg[1];
  wire [1:0] il_inject_late = il_settle & {2{!settle_ok}};
  wire il_defer_watched = il_watch_reg && il_verdict && il_code == `TM_VD_DEFER;
  wire il_slot = il_wait_reg[0];

  wire [2:0] events = {1'b0, deliver_now[0]} + {1'b0, deliver_now[1]} +
                      {1'b0, d_deliver[0]} + {1'b0, d_deliver[1]} +
                      {2'b00, il_inject_now} + {2'b00, il_inject_late[0]} + {2'b00, il_inject_late[1]};

  always @(posedge clk) begin
    started_reg      <= 1'b1;
    watch_source_reg <= watch_source;
    watch_seq_reg    <= watch_seq;
    lk_hold_reg      <= lk_valid & ~lk_ready[1:0];
    lk_pick_reg      <= lk_pick;
    lk_seq_reg       <= lk_seq;
    il_hold_reg      <= il_valid && !lk_ready[`TM_PORT_IL];
    il_pick_reg      <= il_pick;
    il_seq_reg       <= il_seq;
    danp_reg         <= danp;
    if (rst) begin
      il_open_reg    <= 1'b0;
      il_wait_reg    <= 2'b00;
      looked_reg     <= 2'b00;
      f_open_reg     <= 2'b00;
      f_code_ok_reg  <= 2'b00;
      f_fated_reg    <= 2'b00;
      r_valid_reg    <= 2'b00;
      delivered_reg  <= 2'd0;
      need_reg       <= 1'b0;
      quiet_reg      <= 6'd0;
      since_fate_reg[0] <= 5'd31;
      since_fate_reg[1] <= 5'd31;
    end else begin
      for (p = 0; p < 2; p = p + 1) begin
        if (since_fate_reg[p] != 5'd31) since_fate_reg[p] <= since_fate_reg[p] + 1'b1;
        // a final LOOKUP's frame is over at its verdict
        if (fate[p] || (danp_reg && vd_valid[p])) begin
          since_fate_reg[p] <= 5'd0;
          looked_reg[p]     <= 1'b0;
          f_fated_reg[p]    <= 1'b1;
          f_fate_ok_reg[p]  <= fate_ok[p];
        end
        if (vd_valid[p]) begin
          f_code_ok_reg[p] <= 1'b1;
          f_code_reg[p]    <= vd_code[p*2+:2];
        end
        if (r_valid_reg[p]) begin
          r_settled_reg[p] <= r_settled[p];
          r_failed_reg[p]  <= r_failed[p];
          r_fated_reg[p]   <= r_fated[p];
          r_good_reg[p]    <= r_good[p];
          if (d_close[p]) r_valid_reg[p] <= 1'b0;
        end
        if (take[p]) r_current_reg[p] <= 1'b0;
        if (defer_open[p]) begin
          r_valid_reg[p]   <= 1'b1;
          r_current_reg[p] <= !take[p];
          r_settled_reg[p] <= 1'b0;
          r_fated_reg[p]   <= fate_known[p];
          r_good_reg[p]    <= fate_good[p];
          r_wport_reg[p]   <= vd_wait_port[p*PORT_W+:PORT_W];
          r_wgen_reg[p]    <= vd_wait_gen[p*GEN_W+:GEN_W];
        end
        if (take[p]) begin
          looked_reg[p]    <= 1'b1;
          f_open_reg[p]    <= 1'b1;
          f_code_ok_reg[p] <= 1'b0;
          f_fated_reg[p]   <= 1'b0;
          f_watch_reg[p]   <= (p == 0 ? src_a : src_b) == watch_src &&
                              lk_seq[p*16+:16] == watch_seq;
        end
      end
      if (il_settle[0]) il_wait_reg[0] <= 1'b0;
      if (il_settle[1]) il_wait_reg[1] <= 1'b0;
      if (il_verdict) il_open_reg <= 1'b0;
      if (il_defer_watched) begin
        il_wait_reg[il_slot] <= 1'b1;
        il_wgen_reg[il_slot] <= vd_gen[2*GEN_W+:GEN_W];
      end
      if (il_take) begin
        il_open_reg  <= 1'b1;
        il_watch_reg <= src_il == watch_src && il_seq == watch_seq;
      end
      if (il_watch_reg && il_verdict && il_code != `TM_VD_STALE) need_reg <= 1'b1;
      if (events != 3'd0)
        delivered_reg <= (delivered_reg + events[1:0] > 2'd2) ? 2'd3 : delivered_reg + events[1:0];
      if (need_now != 2'b00) need_reg <= 1'b1;
      quiet_reg <= (lk_valid != 2'b00 || looked_reg != 2'b00 || r_valid_reg != 2'b00 ||
                    il_valid || il_open_reg || il_wait_reg != 2'b00 ||
                    (f_open_reg & ~f_code_ok_reg & ~vd_valid[1:0]) != 2'b00) ? 6'd0 :
                   (quiet_reg == 6'd63) ? 6'd63 : quiet_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  wire [15:0] off_a = lk_seq[15:0] - watch_seq + 16'd1024;
  wire [15:0] off_b = lk_seq[31:16] - watch_seq + 16'd1024;
  wire [15:0] off_il = il_seq - watch_seq + 16'd1024;

  always @(*) begin
    if (!started_reg) assume (rst);

    // the watched source and number are fixed
    if (started_reg) assume (watch_source == watch_source_reg && watch_seq == watch_seq_reg);

    // a request is held with its fields until it is taken
    for (p = 0; p < 2; p = p + 1) begin
      if (started_reg && lk_hold_reg[p]) begin
        assume (lk_valid[p] && lk_pick[p] == lk_pick_reg[p]);
        assume (lk_seq[p*16+:16] == lk_seq_reg[p*16+:16]);
      end
      // one frame at a time: a fate only for a frame looked up, the next
      // request some cycles after it, fates no closer than a short frame
      if (fate[p]) assume (looked_reg[p] && since_fate_reg[p] >= FATE_GAP);
      if (lk_valid[p]) assume (!looked_reg[p] && (danp || since_fate_reg[p] >= LOOK_GAP));
      if (rst) assume (!lk_valid[p] && !fate[p]);
    end

    // numbers of the watched source stay within 1,024 of the watched number,
    // far inside half the number space
    if (lk_valid[0] && src_a == watch_src) assume (off_a < 16'd2048);
    if (lk_valid[1] && src_b == watch_src) assume (off_b < 16'd2048);

    // the interlink holds its request, and asks again only after the verdict,
    // while earlier frames may still wait for their settlements
    if (started_reg && il_hold_reg) assume (il_valid && il_pick == il_pick_reg && il_seq == il_seq_reg);
    if (il_valid) assume (!il_open_reg);
    if (rst) assume (!il_valid);

    // DANP holds for the run: no fates and no interlink
    if (started_reg) assume (danp == danp_reg);
    if (danp) assume (fate_valid == 2'b00 && !il_valid);
    if (il_valid && src_il == watch_src) assume (off_il < 16'd2048);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst && started_reg) begin
      // at most one delivery or injection of the watched source and number
      assert (delivered_reg <= 2'd1);
      // a stale frame is never forwarded
      for (p = 0; p < NREQ; p = p + 1)
        assert (!(vd_valid[p] && vd_code[p*2+:2] == `TM_VD_STALE && vd_forward[p]));
      // the harness follows one deferred watched frame per ring port and two
      // of the interlink
      for (p = 0; p < 2; p = p + 1) assert (!(defer_open[p] && r_valid_reg[p] && !d_close[p]));
      assert (!(il_defer_watched && il_wait_reg == 2'b11));
      // exactly one once a good copy was judged inside the window and all
      // frames, commits and settlements are over
      if (quiet_reg >= QUIET && need_reg) assert (delivered_reg == 2'd1);
    end
  end

endmodule
