// =============================================================================
// tm_supervision_chk.sv : node table, sweep, stream and multiplexer rules
// =============================================================================
`include "tm_defs.vh"

// -----------------------------------------------------------------------------
// Node table: one way per MAC, one operation at a time, sweep period
// -----------------------------------------------------------------------------
module tm_sup_table_chk #(
    parameter SLACK         = 32,
    parameter PROVED_PERIOD = 24,
    parameter LATENCY       = 19,
    parameter LEARN_WAIT    = 8
) (
    input wire         clk,
    input wire         rst,
    input wire         init_reg,
    input wire         row_write,
    input wire [331:0] row_next,
    input wire [  5:0] op_set_reg,
    input wire         ram_en,
    input wire         phase_read,
    input wire         phase_judge,
    input wire         grant,
    input wire         grant_sweep,
    input wire [  5:0] sweep_set_reg,
    input wire         sweep_tick,
    input wire         sweep_pending_reg,
    input wire [ 23:0] cfg_sweep,
    input wire         take_a,
    input wire         take_b,
    input wire         upd_a_reg,
    input wire         upd_b_reg,
    input wire         grant_a,
    input wire         grant_b,
    input wire         learn_offer,
    input wire         learn_reg,
    input wire [ 47:0] learn_mac_reg,
    input wire [ 47:0] learn_mac,
    input wire         ev_learn_drop,
    input wire         flush,
    input wire         sweep_start,
    input wire         il_enable,
    input wire         grant_learn,
    input wire         grant_host,
    input wire         grant_walk,
    input wire         can_grant,
    input wire         host_pending_reg,
    input wire         walk_ready,
    input wire         sweep_ready,
    input wire [  2:0] ring_pending_reg
);

  localparam ENTRY_W = 83;
  localparam VALID_BIT = 80;

  reg armed;
  initial armed = 1'b0;
  always @(posedge clk) armed <= armed || rst;

  // ---------------------------------------------------------------------------
  // A MAC is held in at most one way of its set
  // ---------------------------------------------------------------------------
  function automatic bit row_unique(input logic [331:0] row);
    row_unique = 1'b1;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (row[i*ENTRY_W+VALID_BIT] && row[j*ENTRY_W+VALID_BIT] &&
            row[i*ENTRY_W+:48] == row[j*ENTRY_W+:48])
          row_unique = 1'b0;
      end
    end
  endfunction

  function automatic bit row_own_set(input logic [331:0] row, input logic [5:0] set);
    row_own_set = 1'b1;
    for (int i = 0; i < 4; i++) begin
      logic [47:0] mac = row[i*ENTRY_W+:48];
      logic [5:0] hash = mac[5:0] ^ mac[11:6] ^ mac[17:12] ^ mac[23:18] ^
          mac[29:24] ^ mac[35:30] ^ mac[41:36] ^ mac[47:42];
      if (row[i*ENTRY_W+VALID_BIT] && hash != set) row_own_set = 1'b0;
    end
  endfunction

  ap_mac_own_set :
  assert property (@(posedge clk) disable iff (rst || !armed)
      row_write |-> row_own_set(row_next, op_set_reg))
  else $error("tm_supervision: a MAC written into a set other than its own");

  ap_mac_one_way :
  assert property (@(posedge clk) disable iff (rst || !armed) row_write |-> row_unique(row_next))
  else $error("tm_supervision: a MAC written into two ways of its set");

  // ---------------------------------------------------------------------------
  // One read-modify-write at a time
  // ---------------------------------------------------------------------------
  ap_no_access_while_judging :
  assert property (@(posedge clk) disable iff (rst || !armed) phase_judge |-> !ram_en)
  else $error("tm_supervision: row RAM accessed between a read and its write");

  ap_grant_apart :
  assert property (@(posedge clk) disable iff (rst || !armed) grant |=> !grant ##1 !grant)
  else $error("tm_supervision: two operations granted within three cycles");

  ap_read_after_grant :
  assert property (@(posedge clk) disable iff (rst || !armed || init_reg) grant |=> phase_read)
  else $error("tm_supervision: a granted operation did not read its row");

  // A waiting supervision update is never replaced before it is served, which
  // holds while frames arrive no faster than line rate.
  ap_update_a_kept :
  assert property (@(posedge clk) disable iff (rst || !armed) take_a |-> !upd_a_reg || grant_a)
  else $error("tm_supervision: supervision update of A replaced while waiting");

  ap_update_b_kept :
  assert property (@(posedge clk) disable iff (rst || !armed) take_b |-> !upd_b_reg || grant_b)
  else $error("tm_supervision: supervision update of B replaced while waiting");

  // fixed priority: A, B, learn, then the maintenance requesters
  ap_priority_learn :
  assert property (@(posedge clk) disable iff (rst || !armed) grant_learn |-> !upd_a_reg && !upd_b_reg)
  else $error("tm_supervision: learn served over a waiting supervision update");

  ap_priority_b :
  assert property (@(posedge clk) disable iff (rst || !armed) grant_b |-> !upd_a_reg)
  else $error("tm_supervision: update of B served over a waiting update of A");

  ap_priority_maintenance :
  assert property (@(posedge clk) disable iff (rst || !armed)
      grant_host || grant_walk || grant_sweep |-> !upd_a_reg && !upd_b_reg && !learn_reg)
  else $error("tm_supervision: maintenance served over an update or a learn");

  ap_work_conserving :
  assert property (@(posedge clk) disable iff (rst || !armed)
      can_grant && (upd_a_reg || upd_b_reg || learn_reg || host_pending_reg || walk_ready ||
      sweep_ready) |-> grant)
  else $error("tm_supervision: table idle while a request waits");

  // ---------------------------------------------------------------------------
  // Learn offers wait in one register
  // ---------------------------------------------------------------------------
  ap_learn_held :
  assert property (@(posedge clk) disable iff (rst || !armed)
      learn_reg && !grant_learn && !flush && il_enable |=> learn_reg && $stable(learn_mac_reg))
  else $error("tm_supervision: waiting learn lost or changed before it was granted");

  // a mode change and a disabled interlink empty the register without a count
  ap_learn_cleared :
  assert property (@(posedge clk) disable iff (rst || !armed)
      sweep_start || !il_enable |=> !learn_reg && !ev_learn_drop)
  else $error("tm_supervision: learn kept or dropped across a mode change or interlink disable");

  ap_learn_taken :
  assert property (@(posedge clk) disable iff (rst || !armed)
      learn_offer && (!learn_reg || grant_learn || learn_mac == learn_mac_reg) |=>
      learn_reg && (learn_mac_reg == $past(learn_mac)))
  else $error("tm_supervision: learn offer not held although the register was free or merged");

  // a drop is counted only for an offer of another MAC while one waits
  ap_learn_drop_cause :
  assert property (@(posedge clk) disable iff (rst || !armed)
      ev_learn_drop |-> $past(learn_offer && learn_reg && !grant_learn && learn_mac != learn_mac_reg))
  else $error("tm_supervision: learn dropped while it could have been held");

  // With updates of A and B at most at line rate, a held learn is granted
  // within LEARN_WAIT cycles, before the next 60-byte interlink frame.
  reg [7:0] learn_wait;
  reg [7:0] since_take_a;
  reg [7:0] since_take_b;
  reg       takes_apart;

  always @(posedge clk) begin
    if (rst || !learn_reg || grant_learn) learn_wait <= 8'd0;
    else if (learn_wait != 8'hFF) learn_wait <= learn_wait + 8'd1;
    if (rst) begin
      since_take_a <= 8'hFF;
      since_take_b <= 8'hFF;
      takes_apart  <= 1'b1;
    end else begin
      since_take_a <= take_a ? 8'd1 : (since_take_a == 8'hFF) ? 8'hFF : since_take_a + 8'd1;
      since_take_b <= take_b ? 8'd1 : (since_take_b == 8'hFF) ? 8'hFF : since_take_b + 8'd1;
      if ((take_a && since_take_a < 8'd21) || (take_b && since_take_b < 8'd21)) takes_apart <= 1'b0;
    end
  end

  ap_learn_wait :
  assert property (@(posedge clk) disable iff (rst || !armed || !takes_apart)
      learn_wait <= LEARN_WAIT)
  else $error("tm_supervision: a learn waited %0d cycles", learn_wait);

  ap_ring_pending_bound :
  assert property (@(posedge clk) disable iff (rst || !armed) ring_pending_reg <= 3'd5)
  else $error("tm_supervision: more than five ring-break pulses waiting");

  // ---------------------------------------------------------------------------
  // Sweep visits every set in order, each within its period
  // ---------------------------------------------------------------------------
  reg [5:0] expect_set;
  reg [31:0] since [0:63];
  reg [23:0] widest;
  wire [31:0] period = 32'd64 * ({8'd0, (widest == 24'd0) ? 24'd1 : widest} + SLACK) + 32'd128;
  bit late;

  always @(posedge clk) begin
    if (rst || init_reg) begin
      expect_set <= 6'd0;
      widest     <= cfg_sweep;
      for (int s = 0; s < 64; s++) since[s] <= 32'd0;
    end else begin
      if (cfg_sweep > widest) widest <= cfg_sweep;
      for (int s = 0; s < 64; s++) since[s] <= since[s] + 32'd1;
      if (grant_sweep) begin
        since[sweep_set_reg] <= 32'd0;
        expect_set <= expect_set + 6'd1;
      end
    end
  end

  always @(*) begin
    late = 1'b0;
    for (int s = 0; s < 64; s++) if (since[s] > period) late = 1'b1;
  end

  ap_sweep_in_order :
  assert property (@(posedge clk) disable iff (rst || !armed || init_reg)
      grant_sweep |-> sweep_set_reg == expect_set)
  else $error("tm_supervision: sweep visited set %0d, expected %0d", sweep_set_reg, expect_set);

  // Every tick has its own visit within LATENCY cycles at the period of the
  // proof and above, as long as host and walker reads come 21 cycles apart.
  reg [15:0] sweep_wait;
  reg [ 7:0] since_host;
  reg [ 7:0] since_walk;
  reg        reads_apart;

  always @(posedge clk) begin
    if (rst || init_reg || grant_sweep) sweep_wait <= 16'd0;
    else if (sweep_pending_reg) sweep_wait <= sweep_wait + 16'd1;
    if (rst) begin
      since_host  <= 8'hFF;
      since_walk  <= 8'hFF;
      reads_apart <= 1'b1;
    end else begin
      since_host <= grant_host ? 8'd1 : (since_host == 8'hFF) ? 8'hFF : since_host + 8'd1;
      since_walk <= grant_walk ? 8'd1 : (since_walk == 8'hFF) ? 8'hFF : since_walk + 8'd1;
      if ((grant_host && since_host < 8'd21) || (grant_walk && since_walk < 8'd21))
        reads_apart <= 1'b0;
      if (grant_sweep) reads_apart <= 1'b1;
    end
  end

  // The timer takes a new SUP_SWEEP in the cycle after the write and ticks
  // from it one cycle later, so a shorter period is in force for two more
  // cycles, and ticks then merge as the datasheet allows.
  reg  [1:0] short_reg;
  wire       short_period = cfg_sweep < PROVED_PERIOD || short_reg != 2'd0;
  always @(posedge clk) begin
    if (rst) short_reg <= 2'd0;
    else short_reg <= {short_reg[0], cfg_sweep < PROVED_PERIOD};
  end

  ap_sweep_tick_served :
  assert property (@(posedge clk) disable iff (rst || !armed || init_reg || !reads_apart)
      !short_period && sweep_tick |-> !sweep_pending_reg || grant_sweep)
  else $error("tm_supervision: a sweep tick came while the last one still waited");

  ap_sweep_wait :
  assert property (@(posedge clk) disable iff (rst || !armed || init_reg || !reads_apart)
      !short_period |-> sweep_wait < LATENCY)
  else $error("tm_supervision: a sweep visit waited %0d cycles", sweep_wait);

  ap_every_set_in_period :
  assert property (@(posedge clk) disable iff (rst || !armed || init_reg) !late)
  else $error("tm_supervision: a set was not visited within 64 sweep periods");

endmodule

// -----------------------------------------------------------------------------
// Supervision stream: AXI4-Stream rules and the fixed sideband
// -----------------------------------------------------------------------------
module tm_sup_stream_chk (
    input wire                  clk,
    input wire                  rst,
    input wire [`TM_DATA_W-1:0] m_sup_tdata,
    input wire [`TM_KEEP_W-1:0] m_sup_tkeep,
    input wire                  m_sup_tlast,
    input wire [ `TM_HTX_W-1:0] m_sup_tuser,
    input wire                  m_sup_tvalid,
    input wire                  m_sup_tready
);

  reg armed;
  reg in_frame;
  initial begin
    armed = 1'b0;
    in_frame = 1'b0;
  end

  always @(posedge clk) begin
    armed <= armed || rst;
    if (rst) in_frame <= 1'b0;
    else if (m_sup_tvalid && m_sup_tready) in_frame <= !m_sup_tlast;
  end

  ap_valid_known :
  assert property (@(posedge clk) disable iff (rst || !armed) !$isunknown(m_sup_tvalid))
  else $error("tm_supervision: m_sup_tvalid unknown");

  ap_beat_held :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_sup_tvalid && !m_sup_tready |=> m_sup_tvalid && $stable(m_sup_tdata) &&
      $stable(m_sup_tkeep) && $stable(m_sup_tlast) && $stable(m_sup_tuser))
  else $error("tm_supervision: supervision beat changed or withdrawn before it was taken");

  ap_sof_first_only :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_sup_tvalid |-> m_sup_tuser[`TM_TUSER_SOF] == !in_frame)
  else $error("tm_supervision: start-of-frame bit not on exactly the first beat");

  ap_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (rst || !armed) in_frame |-> m_sup_tvalid)
  else $error("tm_supervision: gap inside a supervision frame");

  ap_sideband :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_sup_tvalid |-> m_sup_tuser[`TM_HTX_REDUNDANT] && !m_sup_tuser[`TM_TUSER_BAD] &&
      m_sup_tuser[`TM_HTX_MASK] == 4'd0 && !m_sup_tuser[`TM_HTX_TS_REQ] &&
      m_sup_tuser[`TM_HTX_TAG] == 8'd0 && m_sup_tkeep == 4'hF)
  else $error("tm_supervision: supervision sideband or keep not as specified");

endmodule

// -----------------------------------------------------------------------------
// Host multiplexer: no switch inside a frame, turns at frame boundaries
// -----------------------------------------------------------------------------
module tm_host_mux_chk (
    input wire                  clk,
    input wire                  rst,
    input wire [`TM_DATA_W-1:0] s_host_tdata,
    input wire                  s_host_tlast,
    input wire                  s_host_tvalid,
    input wire                  s_host_tready,
    input wire                  host_enable,
    input wire [`TM_DATA_W-1:0] s_sup_tdata,
    input wire                  s_sup_tlast,
    input wire                  s_sup_tvalid,
    input wire                  s_sup_tready,
    input wire [`TM_DATA_W-1:0] m_tdata,
    input wire                  m_tlast,
    input wire                  m_tvalid,
    input wire                  m_tready,
    input wire                  granted,
    input wire                  select_sup
);

  reg armed;
  reg open;
  reg owner_sup;
  reg host_passed;
  reg sup_passed;
  reg last_sup;
  reg idle_disabled;
  reg offered;
  initial begin
    offered = 1'b0;
    armed = 1'b0;
    open = 1'b0;
    owner_sup = 1'b0;
    host_passed = 1'b0;
    sup_passed = 1'b0;
    last_sup = 1'b1;
    idle_disabled = 1'b0;
  end

  wire take_host = s_host_tvalid && s_host_tready;
  wire host_offer = s_host_tvalid && host_enable;
  wire take_sup = s_sup_tvalid && s_sup_tready;

  // the owner is fixed by the first beat offered at a boundary
  always @(posedge clk) begin
    armed <= armed || rst;
    idle_disabled <= !rst && !granted && !host_enable && !s_sup_tvalid;
    if (rst) begin
      open <= 1'b0;
      offered <= 1'b0;
      last_sup <= 1'b1;
      host_passed <= 1'b0;
      sup_passed <= 1'b0;
    end else begin
      if (m_tvalid && m_tready && m_tlast) last_sup <= take_sup;
      if (m_tvalid && m_tready && m_tlast) open <= 1'b0;
      else if (m_tvalid && m_tready) open <= 1'b1;
      if (!open && m_tvalid) owner_sup <= select_sup;
      offered <= m_tvalid && !m_tready && !open;

      // frames that passed a waiting frame of the other source
      if (take_host && s_host_tlast) host_passed <= s_sup_tvalid;
      if (take_sup && s_sup_tlast) sup_passed <= host_offer;
      if (take_sup) host_passed <= 1'b0;
      if (take_host) sup_passed <= 1'b0;
    end
  end

  ap_ready_one_source :
  assert property (@(posedge clk) disable iff (rst || !armed) !(s_host_tready && s_sup_tready))
  else $error("tm_host_mux: both sources ready at once");

  ap_no_switch_in_frame :
  assert property (@(posedge clk) disable iff (rst || !armed)
      open |-> (owner_sup ? (m_tvalid == s_sup_tvalid && m_tdata == s_sup_tdata &&
      m_tlast == s_sup_tlast && !s_host_tready) : (m_tvalid == s_host_tvalid &&
      m_tdata == s_host_tdata && m_tlast == s_host_tlast && !s_sup_tready)))
  else $error("tm_host_mux: switched source inside a frame");

  // an offered first beat stays offered by its source, except that a
  // disabled host port withdraws its own
  ap_offer_kept :
  assert property (@(posedge clk) disable iff (rst || !armed)
      offered && (owner_sup || host_enable) |-> m_tvalid && (owner_sup ? !s_host_tready : !s_sup_tready))
  else $error("tm_host_mux: an offered first beat was withdrawn");

  // a disabled host port starts no frame
  ap_host_disabled_ready :
  assert property (@(posedge clk) disable iff (rst || !armed) !host_enable && !open |-> !s_host_tready)
  else $error("tm_host_mux: a disabled host port took a first beat");

  ap_ready_follows :
  assert property (@(posedge clk) disable iff (rst || !armed)
      (s_host_tready || s_sup_tready) |-> m_tready)
  else $error("tm_host_mux: a source taken while the ingress is not ready");

  // both waiting at a boundary: the source that did not send the last frame
  ap_turns :
  assert property (@(posedge clk) disable iff (rst || !armed)
      !granted && host_offer && s_sup_tvalid |-> select_sup != last_sup)
  else $error("tm_host_mux: the same source went twice while both were waiting");

  // a supervision frame waiting at a boundary waits for at most one host frame
  ap_sup_waits_one :
  assert property (@(posedge clk) disable iff (rst || !armed)
      host_passed && !open && s_sup_tvalid |-> !s_host_tready)
  else $error("tm_host_mux: a supervision frame waited for two host frames");

  ap_host_waits_one :
  assert property (@(posedge clk) disable iff (rst || !armed)
      sup_passed && !open && host_offer |-> !s_sup_tready)
  else $error("tm_host_mux: a host frame waited for two supervision frames");

  // a disabled host port is never chosen at a boundary
  ap_host_disabled :
  assert property (@(posedge clk) disable iff (rst || !armed)
      !granted && !host_enable && s_sup_tvalid |-> select_sup)
  else $error("tm_host_mux: a disabled host port was chosen");

  ap_host_disabled_alone :
  assert property (@(posedge clk) disable iff (rst || !armed) idle_disabled |-> !granted)
  else $error("tm_host_mux: a disabled host port was granted");

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------
bind tm_supervision tm_sup_table_chk u_table_chk (
    .clk              (clk),
    .rst              (rst),
    .init_reg         (u_table.init_reg),
    .row_write        (u_table.row_write),
    .row_next         (u_table.row_next),
    .op_set_reg       (u_table.op_set_reg),
    .ram_en           (u_table.u_rows.en),
    .phase_read       (u_table.phase_read),
    .phase_judge      (u_table.phase_judge),
    .grant            (u_table.grant),
    .grant_sweep      (u_table.grant_sweep),
    .sweep_set_reg    (u_table.sweep_set_reg),
    .sweep_tick       (u_table.sweep_tick),
    .sweep_pending_reg(u_table.sweep_pending_reg),
    .cfg_sweep        (u_regs.sweep_reg),
    .take_a           (u_table.take_a),
    .take_b           (u_table.take_b),
    .upd_a_reg        (u_table.upd_a_reg),
    .upd_b_reg        (u_table.upd_b_reg),
    .grant_a          (u_table.grant_a),
    .grant_b          (u_table.grant_b),
    .learn_offer      (u_table.learn_offer),
    .learn_reg        (u_table.learn_reg),
    .learn_mac_reg    (u_table.learn_mac_reg),
    .learn_mac        (u_table.learn_mac),
    .ev_learn_drop    (u_table.learn_drop_reg),
    .flush            (u_table.flush),
    .sweep_start      (sweep_start),
    .il_enable        (cfg_il_enable),
    .grant_learn      (u_table.grant_learn),
    .grant_host       (u_table.grant_host),
    .grant_walk       (u_table.grant_walk),
    .can_grant        (u_table.can_grant),
    .host_pending_reg (u_table.host_pending_reg),
    .walk_ready       (u_table.walk_ready),
    .sweep_ready      (u_table.sweep_ready),
    .ring_pending_reg (u_table.ring_pending_reg)
);

bind tm_supervision tm_sup_stream_chk u_stream_chk (
    .clk         (clk),
    .rst         (rst),
    .m_sup_tdata (m_sup_tdata),
    .m_sup_tkeep (m_sup_tkeep),
    .m_sup_tlast (m_sup_tlast),
    .m_sup_tuser (m_sup_tuser),
    .m_sup_tvalid(m_sup_tvalid),
    .m_sup_tready(m_sup_tready)
);

bind tm_host_mux tm_host_mux_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .s_host_tdata (s_host_tdata),
    .s_host_tlast (s_host_tlast),
    .s_host_tvalid(s_host_tvalid),
    .s_host_tready(s_host_tready),
    .host_enable  (cfg_host_enable),
    .s_sup_tdata  (s_sup_tdata),
    .s_sup_tlast  (s_sup_tlast),
    .s_sup_tvalid (s_sup_tvalid),
    .s_sup_tready (s_sup_tready),
    .m_tdata      (m_tdata),
    .m_tlast      (m_tlast),
    .m_tvalid     (m_tvalid),
    .m_tready     (m_tready),
    .granted      (grant_reg),
    .select_sup   (grant_reg ? owner_sup_reg : pick_sup)
);
