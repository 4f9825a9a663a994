// =============================================================================
// tm_cover_supervision.sv : node table, arbiter and stream cover points
// =============================================================================

module tm_cover_supervision (
    input wire       clk,
    input wire       rst,
    input wire       grant_a,
    input wire       grant_b,
    input wire       grant_learn,
    input wire       grant_host,
    input wire       grant_walk,
    input wire       grant_sweep,
    input wire       learn_offer,
    input wire       learn_reg,
    input wire       learn_merge,
    input wire       upd_a_reg,
    input wire       upd_b_reg,
    input wire       ev_learn_drop,
    input wire       ev_node_full,
    input wire       ev_ring_break,
    input wire       own_rise,
    input wire       sweep_write,
    input wire [3:0] forget_reg,
    input wire [3:0] rise_reg,
    input wire       sweep_start,
    input wire       il_enable,
    input wire       init_reg,
    input wire       kind_proxy,
    input wire       frame_end
);

  // ---------------------------------------------------------------------------
  // Arbiter: every requester served, and the three-way collision
  // ---------------------------------------------------------------------------
  c_sup_grant_a :
  cover property (@(posedge clk) disable iff (rst) grant_a);

  c_sup_grant_b :
  cover property (@(posedge clk) disable iff (rst) grant_b);

  c_sup_grant_learn :
  cover property (@(posedge clk) disable iff (rst) grant_learn);

  c_sup_grant_host :
  cover property (@(posedge clk) disable iff (rst) grant_host);

  c_sup_grant_walk :
  cover property (@(posedge clk) disable iff (rst) grant_walk);

  c_sup_grant_sweep :
  cover property (@(posedge clk) disable iff (rst) grant_sweep);

  c_sup_collision :
  cover property (@(posedge clk) disable iff (rst) upd_a_reg && upd_b_reg && learn_offer);

  c_sup_learn_drop :
  cover property (@(posedge clk) disable iff (rst) ev_learn_drop);

  c_sup_learn_wait :
  cover property (@(posedge clk) disable iff (rst) learn_reg && !grant_learn);

  c_sup_learn_merge :
  cover property (@(posedge clk) disable iff (rst) learn_offer && learn_merge && !grant_learn);

  c_sup_learn_clear_disable :
  cover property (@(posedge clk) disable iff (rst) learn_reg && !grant_learn && !il_enable);

  c_sup_learn_clear_sweep :
  cover property (@(posedge clk) disable iff (rst) learn_reg && !grant_learn && sweep_start);

  // ---------------------------------------------------------------------------
  // Table events
  // ---------------------------------------------------------------------------
  c_sup_table_full :
  cover property (@(posedge clk) disable iff (rst) ev_node_full);

  c_sup_ring_break :
  cover property (@(posedge clk) disable iff (rst) ev_ring_break);

  c_sup_entry_break :
  cover property (@(posedge clk) disable iff (rst) sweep_write && !sweep_start && rise_reg != 4'd0);

  c_sup_own_break :
  cover property (@(posedge clk) disable iff (rst) own_rise);

  c_sup_forget :
  cover property (@(posedge clk) disable iff (rst) sweep_write && forget_reg != 4'd0);

  c_sup_sweep_restart :
  cover property (@(posedge clk) disable iff (rst) sweep_start && init_reg);

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  c_sup_proxy_frame :
  cover property (@(posedge clk) disable iff (rst) frame_end && kind_proxy);

endmodule

bind tm_supervision tm_cover_supervision u_cover (
    .clk          (clk),
    .rst          (rst),
    .grant_a      (u_table.grant_a),
    .grant_b      (u_table.grant_b),
    .grant_learn  (u_table.grant_learn),
    .grant_host   (u_table.grant_host),
    .grant_walk   (u_table.grant_walk),
    .grant_sweep  (u_table.grant_sweep),
    .learn_offer  (u_table.learn_offer),
    .learn_reg    (u_table.learn_reg),
    .learn_merge  (u_table.learn_merge),
    .upd_a_reg    (u_table.upd_a_reg),
    .upd_b_reg    (u_table.upd_b_reg),
    .ev_learn_drop(u_table.ev_learn_drop),
    .ev_node_full (u_table.ev_node_full),
    .ev_ring_break(u_table.ev_ring_break),
    .own_rise     (u_table.own_rise_reg),
    .sweep_write  (u_table.sweep_write),
    .forget_reg   (u_table.forget_reg),
    .rise_reg     (u_table.rise_reg),
    .sweep_start  (sweep_start),
    .il_enable    (cfg_il_enable),
    .init_reg     (u_table.init_reg),
    .kind_proxy   (u_tx.kind_proxy_reg),
    .frame_end    (u_tx.frame_end)
);
