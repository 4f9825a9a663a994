// =============================================================================
// tm_hsr_engine_chk.sv : top-level port assertions
// =============================================================================
`include "tm_defs.vh"

module tm_hsr_engine_chk (
    input wire        clk,
    input wire        rst,
    input wire        init_done,
    input wire        s_il_tvalid,
    input wire        s_il_tready,
    input wire        s_il_tlast,
    input wire        s_il_sof,
    input wire        s_host_tvalid,
    input wire        s_host_tready,
    input wire        s_host_tlast,
    input wire        s_host_sof,
    input wire        m_il_tvalid,
    input wire        m_il_tready,
    input wire        m_il_tlast,
    input wire        m_host_tvalid,
    input wire        m_host_tready,
    input wire        m_host_tlast,
    input wire [31:0] xgmii_a_txd,
    input wire [ 3:0] xgmii_a_txc,
    input wire [31:0] xgmii_b_txd,
    input wire [ 3:0] xgmii_b_txc,
    input wire [`TM_NPORT-1:0] cfg_port_enable,
    input wire        cfg_pps_enable,
    input wire [ 1:0] cfg_clock_state,
    input wire        pps_out,

    // stream grants at the buffer and what the ingress adapters hold of them
    input wire [ 1:0] grant_held,
    input wire [ 1:0] claim,
    input wire [ 1:0] token_held,
    input wire [ 1:0] first_held,
    input wire [ 1:0] start_return
);

  localparam [31:0] IDLE_D = 32'h0707_0707;

  // ---------------------------------------------------------------------------
  // Stream ports before initialization
  // ---------------------------------------------------------------------------
  // The ports follow reset from its first edge, so the first cycle of a
  // reset is left out. The rst of the cycle before is 0 until the first
  // edge, which a random start may bring before reset is driven.
  bit past_rst = 1'b0;
  always @(posedge clk) past_rst <= rst;

  a_ready_quiet :
  assert property (@(posedge clk)
      (past_rst || (!rst && !init_done)) |-> !s_il_tready && !s_host_tready);

  a_out_reset :
  assert property (@(posedge clk) past_rst |-> !m_il_tvalid && !m_host_tvalid);

  // A frame that was leaving at a disable or mode write goes on to its end,
  // a beat offered then stays offered until taken, and no frame starts
  // before initialization is done.
  wire [1:0] out_valid = {m_host_tvalid, m_il_tvalid};
  wire [1:0] out_ready = {m_host_tready, m_il_tready};
  wire [1:0] out_last = {m_host_tlast, m_il_tlast};

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_out
      reg open_reg;
      reg held_reg;
      always @(posedge clk) begin
        if (rst) begin
          open_reg <= 1'b0;
          held_reg <= 1'b0;
        end else begin
          if (out_valid[e] && out_ready[e]) open_reg <= !out_last[e];
          held_reg <= out_valid[e] && !out_ready[e];
        end
      end
      a_out_no_start :
      assert property (@(posedge clk) disable iff (rst) !init_done && out_valid[e] |-> open_reg || held_reg)
      else $error("tm_hsr_engine_chk: %s frame started before initialization was done",
                  e ? "host" : "interlink");
      a_out_held :
      assert property (@(posedge clk) disable iff (rst) held_reg |-> out_valid[e])
      else $error("tm_hsr_engine_chk: %s beat withdrawn before it was taken", e ? "host" : "interlink");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Ring transmit while disabled or before initialization
  // ---------------------------------------------------------------------------
  // A frame is open from its Start in lane 0 to the cycle with its Terminate.
  // Outside a frame a quiet port sends Idles. A frame already taken off its
  // queue at a disable goes out whole and may start up to 63 cycles after the
  // write, so one Start is allowed in that window. The window is closed after
  // reset.
  localparam QUIET_START_MAX = 63;

  wire [63:0] tx_d = {xgmii_b_txd, xgmii_a_txd};
  wire [7:0] tx_c = {xgmii_b_txc, xgmii_a_txc};
  wire [1:0] ring_on = {cfg_port_enable[`TM_DEST_B], cfg_port_enable[`TM_DEST_A]} & {2{init_done}};

  genvar r, lane;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_ring
      wire [31:0] txd = tx_d[32*r+:32];
      wire [ 3:0] txc = tx_c[4*r+:4];
      wire        start = txc[0] && txd[7:0] == 8'hFB;
      wire [ 3:0] term_lane;
      for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
        assign term_lane[lane] = txc[lane] && txd[8*lane+:8] == 8'hFD;
      end

      reg       open_reg;
      reg [6:0] quiet_reg;
      reg       late_start_reg;
      wire      grace = quiet_reg <= QUIET_START_MAX && !late_start_reg;
      always @(posedge clk) begin
        if (rst) begin
          open_reg       <= 1'b0;
          quiet_reg      <= QUIET_START_MAX + 1;
          late_start_reg <= 1'b0;
        end else begin
          if (start) open_reg <= term_lane == 4'd0;
          else if (term_lane != 4'd0) open_reg <= 1'b0;
          if (ring_on[r]) quiet_reg <= 7'd0;
          else if (quiet_reg <= QUIET_START_MAX) quiet_reg <= quiet_reg + 1'b1;
          late_start_reg <= !ring_on[r] && (late_start_reg || start);
        end
      end

      a_ring_idle :
      assert property (@(posedge clk) disable iff (rst)
          !ring_on[r] && !open_reg |-> (txc == 4'hF && txd == IDLE_D) || (start && grace))
      else $error("tm_hsr_engine_chk: ring %s sent other than Idle outside a frame while disabled or initializing",
                  r ? "B" : "A");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // PPS gate
  // ---------------------------------------------------------------------------
  // A pulse starts only while PPS_CTRL bit 0 is set and the clock state is
  // locked or in holdover. The PHC registers the output from the gate.
  wire pps_gate = cfg_pps_enable && (cfg_clock_state == 2'd1 || cfg_clock_state == 2'd2);
  reg  pps_gate_reg;
  reg  pps_reg;
  always @(posedge clk) begin
    pps_gate_reg <= pps_gate;
    pps_reg      <= pps_out;
  end

  a_pps_gated :
  assert property (@(posedge clk) disable iff (rst) pps_out && !pps_reg |-> pps_gate_reg)
  else $error("tm_hsr_engine_chk: pps_out rose with the PPS gate closed");

  // A frame whose first beat was taken is taken at the stream rate. The
  // buffer stalls an open stream frame for at most 32 cycles (switch
  // checker), and the ingress adapter adds its two-entry queue, its held beat
  // and its registered ready, so tready stays low inside a frame for at most
  // 40 cycles. A frame started by a start bit inside an open frame is taken
  // without a grant and may wait for it inside, so it is left out, and so are
  // the cycles of a mode sweep, which holds every port.
  localparam IN_STALL_MAX = 40;

  wire [1:0] in_valid = {s_host_tvalid, s_il_tvalid};
  wire [1:0] in_ready = {s_host_tready, s_il_tready};
  wire [1:0] in_last = {s_host_tlast, s_il_tlast};
  wire [1:0] in_sof = {s_host_sof, s_il_sof};

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_in
      reg       open_reg;
      reg       cut_reg;
      reg [6:0] stall_reg;
      wire      take = in_valid[s] && in_ready[s] && (open_reg || in_sof[s]);
      wire      stalled = open_reg && !cut_reg && in_valid[s] && !in_ready[s] && init_done;
      always @(posedge clk) begin
        if (rst) begin
          open_reg  <= 1'b0;
          cut_reg   <= 1'b0;
          stall_reg <= 7'd0;
        end else begin
          if (take) open_reg <= !in_last[s];
          if (take) cut_reg <= !in_last[s] && (cut_reg || (open_reg && in_sof[s]));
          if (!stalled) stall_reg <= 7'd0;
          else if (stall_reg != 7'h7F) stall_reg <= stall_reg + 1'b1;
        end
      end
      a_open_frame_streams :
      assert property (@(posedge clk) disable iff (rst) stall_reg <= IN_STALL_MAX)
      else $error("tm_hsr_engine_chk: %s frame held inside the frame for more than %0d cycles",
                  s ? "host" : "interlink", IN_STALL_MAX);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stream grants held by a first beat
  // ---------------------------------------------------------------------------
  // A grant the buffer holds for a stream belongs to a first beat that the
  // adapter still claims (waiting or granted) or has taken and not yet passed
  // on. A withdrawn first beat returns its grant in the cycle after the
  // claim is dropped, and the buffer clears it at the next edge, so that
  // cycle is the only one in which the grant stands alone.
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_grant
      a_grant_claimed :
      assert property (@(posedge clk) disable iff (rst)
          grant_held[s] && !claim[s] && !first_held[s] |-> start_return[s])
      else $error("tm_hsr_engine_chk: %s grant held at the buffer with no first beat at the adapter",
                  s ? "host" : "interlink");

      a_token_granted :
      assert property (@(posedge clk) disable iff (rst) token_held[s] |-> grant_held[s])
      else $error("tm_hsr_engine_chk: %s adapter holds a grant the buffer does not", s ? "host" : "interlink");
    end
  endgenerate

endmodule

bind tm_hsr_engine tm_hsr_engine_chk u_chk (
    .clk             (clk),
    .rst             (rst),
    .init_done       (init_done),
    .s_il_tvalid     (s_il_tvalid),
    .s_il_tready     (s_il_tready),
    .s_il_tlast      (s_il_tlast),
    .s_il_sof        (s_il_tuser[`TM_TUSER_SOF]),
    .s_host_tvalid   (s_host_tvalid),
    .s_host_tready   (s_host_tready),
    .s_host_tlast    (s_host_tlast),
    .s_host_sof      (s_host_tuser[`TM_TUSER_SOF]),
    .m_il_tvalid     (m_il_tvalid),
    .m_il_tready     (m_il_tready),
    .m_il_tlast      (m_il_tlast),
    .m_host_tvalid   (m_host_tvalid),
    .m_host_tready   (m_host_tready),
    .m_host_tlast    (m_host_tlast),
    .xgmii_a_txd     (xgmii_a_txd),
    .xgmii_a_txc     (xgmii_a_txc),
    .xgmii_b_txd     (xgmii_b_txd),
    .xgmii_b_txc     (xgmii_b_txc),
    .cfg_port_enable (cfg_port_enable),
    .cfg_pps_enable  (cfg_pps_enable),
    .cfg_clock_state (cfg_clock_state),
    .pps_out         (pps_out),
    .grant_held      ({u_switch.g_in[3].granted_reg, u_switch.g_in[2].granted_reg}),
    .claim           ({u_host_rx.start_wait || u_host_rx.token_reg, u_il_rx.start_wait || u_il_rx.token_reg}),
    .token_held      ({u_host_rx.token_reg, u_il_rx.token_reg}),
    .first_held      ({u_host_rx.held_valid_reg && u_host_rx.held_reg[`TM_DATA_W+`TM_KEEP_W] ||
                       u_host_rx.count_reg != 2'd0 && u_host_rx.entry0_reg[`TM_DATA_W+`TM_KEEP_W] ||
                       u_host_rx.count_reg == 2'd2 && u_host_rx.entry1_reg[`TM_DATA_W+`TM_KEEP_W],
                       u_il_rx.held_valid_reg && u_il_rx.held_reg[`TM_DATA_W+`TM_KEEP_W] ||
                       u_il_rx.count_reg != 2'd0 && u_il_rx.entry0_reg[`TM_DATA_W+`TM_KEEP_W] ||
                       u_il_rx.count_reg == 2'd2 && u_il_rx.entry1_reg[`TM_DATA_W+`TM_KEEP_W]}),
    .start_return    (start_return)
);
