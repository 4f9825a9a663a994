// =============================================================================
// tm_cover_switch.sv : switch cover points at the unit ports
// =============================================================================
`include "tm_defs.vh"

module tm_cover_switch (
    input wire                            clk,
    input wire                            rst,
    input wire                            init_done,
    input wire [           `TM_NPORT-1:0] s_in_valid,
    input wire [           `TM_NPORT-1:0] s_in_ready,
    input wire [           `TM_NPORT-1:0] s_in_sof,
    input wire [           `TM_NPORT-1:0] dec_valid,
    input wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc,
    input wire [           `TM_NPORT-1:0] adm_valid,
    input wire                            settle_valid,
    input wire [          `TM_PORT_W-1:0] settle_port,
    input wire [           `TM_GEN_W-1:0] settle_gen,
    input wire [           `TM_NPORT-1:0] m_eg_valid,
    input wire [           `TM_NPORT-1:0] m_eg_ready,
    input wire [           `TM_NPORT-1:0] m_eg_eof,
    input wire [`TM_NPORT*`TM_STAT_W-1:0] m_eg_status,
    input wire [`TM_NPORT*`TM_NCLASS-1:0] ev_tail_drop,
    input wire [                     1:0] byp_go,
    input wire [                     1:0] q_empty,

    // stream start requests and their withdrawals
    input wire [                     1:0] pc_req_reg,
    input wire [                     1:0] pc_pick_ready,
    input wire                            pc_go_reg,
    input wire                            pc_host_reg,
    input wire [                     1:0] pc_gnt_reg,
    input wire [                     1:0] pc_cancel,
    input wire [                     1:0] pc_return
);

  localparam DW = `TM_DESC_W;
  localparam NHOLD = 1 << (`TM_PORT_W + `TM_GEN_W);
  localparam KEY_W = `TM_PORT_W + `TM_GEN_W;

  wire [DW-1:0] desc[0:1];
  assign desc[0] = dec_desc[0+:DW];
  assign desc[1] = dec_desc[DW+:DW];

  // ---------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------
  c_bypass_taken :
  cover property (@(posedge clk) disable iff (rst) byp_go != 2'd0);

  // a ring frame for the other ring finds a frame queued there through the
  // four cycles in which admission answers, so it cannot take the bypass
  wire [3:0] dest_a = desc[0][`TM_DESC_DEST];
  wire [3:0] dest_b = desc[1][`TM_DESC_DEST];
  wire       a_to_b = dec_valid[0] && dest_a[`TM_DEST_B];
  wire       b_to_a = dec_valid[1] && dest_b[`TM_DEST_A];

  c_bypass_refused_queued_a :
  cover property (@(posedge clk) disable iff (rst) a_to_b && !q_empty[1] ##1 !q_empty[1] [* 4]);

  c_bypass_refused_queued_b :
  cover property (@(posedge clk) disable iff (rst) b_to_a && !q_empty[0] ##1 !q_empty[0] [* 4]);

  // FCS error found after a ring frame began to leave the other ring egress
  c_fcs_after_cut_through_a :
  cover property (@(posedge clk) disable iff (rst)
      m_eg_valid[1] && m_eg_ready[1] && m_eg_eof[1] && m_eg_status[`TM_STAT_W+`TM_STAT_FCS]);

  c_fcs_after_cut_through_b :
  cover property (@(posedge clk) disable iff (rst)
      m_eg_valid[0] && m_eg_ready[0] && m_eg_eof[0] && m_eg_status[`TM_STAT_FCS]);

  // ---------------------------------------------------------------------------
  // Tail drop in every class of a ring egress
  // ---------------------------------------------------------------------------
  c_tail_drop_class0 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[0] || ev_tail_drop[8]);

  c_tail_drop_class1 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[1] || ev_tail_drop[9]);

  c_tail_drop_class2 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[2] || ev_tail_drop[10]);

  c_tail_drop_class3 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[3] || ev_tail_drop[11]);

  c_tail_drop_class4 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[4] || ev_tail_drop[12]);

  c_tail_drop_class5 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[5] || ev_tail_drop[13]);

  c_tail_drop_class6 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[6] || ev_tail_drop[14]);

  c_tail_drop_class7 :
  cover property (@(posedge clk) disable iff (rst) ev_tail_drop[7] || ev_tail_drop[15]);

  // ---------------------------------------------------------------------------
  // Interlink and host held at their first beat
  // ---------------------------------------------------------------------------
  c_interlink_held_off :
  cover property (@(posedge clk) disable iff (rst)
      init_done && s_in_valid[`TM_PORT_IL] && s_in_sof[`TM_PORT_IL] && !s_in_ready[`TM_PORT_IL]);

  c_host_held_off :
  cover property (@(posedge clk) disable iff (rst)
      init_done && s_in_valid[`TM_PORT_HOST] && s_in_sof[`TM_PORT_HOST] && !s_in_ready[`TM_PORT_HOST]);

  // ---------------------------------------------------------------------------
  // Held interlink copies: settlement before or after the admission answer
  // ---------------------------------------------------------------------------
  // state per (HOLD_PORT, HOLD_GEN): 0 none, 1 decided, 2 admitted. Ring
  // decisions are answered in order, so a queue per port pairs each answer
  // with its decision.
  reg  [        1:0] hold_state_reg[0:NHOLD-1];
  reg  [    KEY_W:0] dq_reg        [0:1][0:7];
  reg  [        2:0] dq_wp_reg     [0:1];
  reg  [        2:0] dq_rp_reg     [0:1];
  integer k;

  wire [KEY_W-1:0] settle_key = {settle_port, settle_gen};
  wire [      1:0] settle_state = hold_state_reg[settle_key];
  wire [KEY_W-1:0] dec_key      [0:1];
  wire [      1:0] dec_held;
  wire [      1:0] dec_answered;
  wire [    KEY_W:0] adm_entry    [0:1];

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_hold
      wire [3:0] dest = desc[h][`TM_DESC_DEST] & ~(4'b0001 << h);
      assign dec_key[h]      = {desc[h][`TM_DESC_HOLD_PORT], desc[h][`TM_DESC_HOLD_GEN]};
      assign dec_held[h]     = desc[h][`TM_DESC_HOLD] && dest[`TM_DEST_IL];
      assign dec_answered[h] = dec_valid[h] && dest != 4'd0;
      assign adm_entry[h]    = dq_reg[h][dq_rp_reg[h]];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < NHOLD; k = k + 1) hold_state_reg[k] <= 2'd0;
      for (k = 0; k < 2; k = k + 1) begin
        dq_wp_reg[k] <= 3'd0;
        dq_rp_reg[k] <= 3'd0;
      end
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (adm_valid[k]) begin
          dq_rp_reg[k] <= dq_rp_reg[k] + 3'd1;
          if (adm_entry[k][KEY_W] && hold_state_reg[adm_entry[k][KEY_W-1:0]] == 2'd1)
            hold_state_reg[adm_entry[k][KEY_W-1:0]] <= 2'd2;
        end
      end
      if (settle_valid) hold_state_reg[settle_key] <= 2'd0;
      for (k = 0; k < 2; k = k + 1) begin
        if (dec_answered[k]) begin
          dq_reg[k][dq_wp_reg[k]] <= {dec_held[k], dec_key[k]};
          dq_wp_reg[k]            <= dq_wp_reg[k] + 3'd1;
          if (dec_held[k]) hold_state_reg[dec_key[k]] <= 2'd1;
        end
      end
    end
  end

  c_hold_settled_before_admission :
  cover property (@(posedge clk) disable iff (rst) settle_valid && settle_state == 2'd1);

  c_hold_settled_after_admission :
  cover property (@(posedge clk) disable iff (rst) settle_valid && settle_state == 2'd2);

  // ---------------------------------------------------------------------------
  // Withdrawn stream first beats: the stage the cancel meets
  // ---------------------------------------------------------------------------
  // Stream 0 is the interlink and 1 the host. A cancel at the pick stops a
  // request that would have been granted in that cycle, and a cancel at the
  // request one that could not be, with nothing later under way.
  wire [1:0] charging = pc_go_reg ? (2'b01 << pc_host_reg) : 2'b00;
  wire [1:0] cancel_at_pick = pc_cancel & pc_req_reg & pc_pick_ready;
  wire [1:0] cancel_at_request = pc_cancel & pc_req_reg & ~pc_pick_ready & ~charging & ~pc_gnt_reg;
  wire [1:0] cancel_at_charge = pc_cancel & charging;
  wire [1:0] cancel_at_grant = pc_cancel & pc_gnt_reg;
  wire [1:0] given_back = pc_return | cancel_at_grant;

  c_cancel_request_il :
  cover property (@(posedge clk) disable iff (rst) cancel_at_request[0]);

  c_cancel_request_host :
  cover property (@(posedge clk) disable iff (rst) cancel_at_request[1]);

  c_cancel_pick_il :
  cover property (@(posedge clk) disable iff (rst) cancel_at_pick[0]);

  c_cancel_pick_host :
  cover property (@(posedge clk) disable iff (rst) cancel_at_pick[1]);

  c_cancel_charge_il :
  cover property (@(posedge clk) disable iff (rst) cancel_at_charge[0]);

  c_cancel_charge_host :
  cover property (@(posedge clk) disable iff (rst) cancel_at_charge[1]);

  c_cancel_grant_il :
  cover property (@(posedge clk) disable iff (rst) cancel_at_grant[0]);

  c_cancel_grant_host :
  cover property (@(posedge clk) disable iff (rst) cancel_at_grant[1]);

  c_return_grant_il :
  cover property (@(posedge clk) disable iff (rst) pc_return[0]);

  c_return_grant_host :
  cover property (@(posedge clk) disable iff (rst) pc_return[1]);

  c_return_both_streams :
  cover property (@(posedge clk) disable iff (rst) given_back == 2'b11);

endmodule

bind tm_switch tm_cover_switch u_cover (
    .clk         (clk),
    .rst         (rst),
    .init_done   (init_done),
    .s_in_valid  (s_in_valid),
    .s_in_ready  (s_in_ready),
    .s_in_sof    (s_in_sof),
    .dec_valid   (dec_valid),
    .dec_desc    (dec_desc),
    .adm_valid   (adm_valid),
    .settle_valid(settle_valid),
    .settle_port (settle_port),
    .settle_gen  (settle_gen),
    .m_eg_valid  (m_eg_valid),
    .m_eg_ready  (m_eg_ready),
    .m_eg_eof    (m_eg_eof),
    .m_eg_status (m_eg_status),
    .ev_tail_drop(ev_tail_drop),
    .byp_go      (byp_go),
    .q_empty     ({g_eg[1].q_empty, g_eg[0].q_empty}),
    .pc_req_reg  (u_admit.u_stream.pc_req_reg),
    .pc_pick_ready({u_admit.u_stream.pc_quiet && u_admit.u_stream.pc_room[1] && u_admit.u_stream.host_open &&
                    (u_admit.u_stream.host_amount <= u_admit.u_stream.free) && !u_admit.u_stream.il_go,
                    u_admit.u_stream.pc_quiet && u_admit.u_stream.pc_room[0] && u_admit.u_stream.il_open &&
                    (u_admit.u_stream.il_amount <= u_admit.u_stream.free)}),
    .pc_go_reg   (u_admit.u_stream.pc_go_reg),
    .pc_host_reg (u_admit.u_stream.pc_host_reg),
    .pc_gnt_reg  (u_admit.u_stream.pc_gnt_reg),
    .pc_cancel   (s_start_cancel),
    .pc_return   (s_start_return)
);
