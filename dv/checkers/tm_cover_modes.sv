// =============================================================================
// tm_cover_modes.sv : operating mode and PRP trailer cover points
// =============================================================================
`include "tm_defs.vh"

module tm_cover_modes (
    input wire                     clk,
    input wire                     rst,
    input wire [   `TM_MODE_W-1:0] cfg_mode,
    input wire                     cfg_redbox_lan,
    input wire [              2:0] dec_valid,
    input wire [              2:0] end_valid,
    input wire [3*`TM_STAT_W-1:0]  end_status,
    input wire [3*`TM_RCT_W-1:0]   end_rct,
    input wire [    `TM_NPORT-1:0] ev_wrong_lan
);

  wire       ring_decided = dec_valid[`TM_PORT_A] || dec_valid[`TM_PORT_B];
  wire       il_decided = dec_valid[`TM_PORT_IL];

  // ---------------------------------------------------------------------------
  // A ring frame and an interlink frame decided in every mode
  // ---------------------------------------------------------------------------
  c_mode_danh_ring :
  cover property (@(posedge clk) disable iff (rst) ring_decided && cfg_mode == `TM_MODE_DANH);

  c_mode_danh_interlink :
  cover property (@(posedge clk) disable iff (rst) il_decided && cfg_mode == `TM_MODE_DANH);

  c_mode_danp_lan :
  cover property (@(posedge clk) disable iff (rst) ring_decided && cfg_mode == `TM_MODE_DANP);

  c_mode_danp_interlink :
  cover property (@(posedge clk) disable iff (rst) il_decided && cfg_mode == `TM_MODE_DANP);

  c_mode_redbox_san_ring :
  cover property (@(posedge clk) disable iff (rst) ring_decided && cfg_mode == `TM_MODE_REDBOX_SAN);

  c_mode_redbox_san_interlink :
  cover property (@(posedge clk) disable iff (rst) il_decided && cfg_mode == `TM_MODE_REDBOX_SAN);

  c_mode_redbox_prp_ring :
  cover property (@(posedge clk) disable iff (rst) ring_decided && cfg_mode == `TM_MODE_REDBOX_PRP);

  c_mode_redbox_prp_interlink :
  cover property (@(posedge clk) disable iff (rst) il_decided && cfg_mode == `TM_MODE_REDBOX_PRP);

  c_mode_quadbox_ring :
  cover property (@(posedge clk) disable iff (rst) ring_decided && cfg_mode == `TM_MODE_QUADBOX);

  c_mode_quadbox_interlink :
  cover property (@(posedge clk) disable iff (rst) il_decided && cfg_mode == `TM_MODE_QUADBOX);

  // ---------------------------------------------------------------------------
  // Trailers at the good end of a frame where one is expected
  // ---------------------------------------------------------------------------
  wire [ 3:0] il_lan = cfg_redbox_lan ? `TM_RCT_LAN_B : `TM_RCT_LAN_A;
  wire [11:0] own_lan = {il_lan, `TM_RCT_LAN_B, `TM_RCT_LAN_A};
  wire [ 2:0] expect_trailer = {
    cfg_mode == `TM_MODE_REDBOX_PRP, cfg_mode == `TM_MODE_DANP, cfg_mode == `TM_MODE_DANP
  };

  reg  [ 2:0] end_good;
  reg  [ 2:0] trailer_valid;
  reg  [ 2:0] trailer_own_lan;
  reg  [ 2:0] trailer_suffix;
  integer     p;

  always @(*) begin
    for (p = 0; p < 3; p = p + 1) begin
      end_good[p]        = end_valid[p] && end_status[`TM_STAT_W*p+:`TM_STAT_W] == {`TM_STAT_W{1'b0}};
      trailer_valid[p]   = end_rct[`TM_RCT_W*p+`TM_RCT_VALID];
      trailer_suffix[p]  = end_rct[`TM_RCT_W*p+`TM_RCT_SUFFIX];
      trailer_own_lan[p] = end_rct[`TM_RCT_W*p+2+:4] == own_lan[4*p+:4];
    end
  end

  wire [2:0] judged = end_good & expect_trailer;

  c_trailer_valid :
  cover property (@(posedge clk) disable iff (rst) |(judged & trailer_valid & trailer_own_lan));

  c_trailer_wrong_lan :
  cover property (@(posedge clk) disable iff (rst) |ev_wrong_lan);

  c_trailer_wrong_suffix :
  cover property (@(posedge clk) disable iff (rst) |(judged & ~trailer_suffix));

  c_trailer_wrong_size :
  cover property (@(posedge clk) disable iff (rst) |(judged & trailer_suffix & ~trailer_valid));

endmodule

bind tm_fwd tm_cover_modes u_cover_modes (
    .clk           (clk),
    .rst           (rst),
    .cfg_mode      (cfg_mode),
    .cfg_redbox_lan(cfg_redbox_lan),
    .dec_valid     (dec_valid[2:0]),
    .end_valid     (end_valid),
    .end_status    (end_status),
    .end_rct       (end_rct),
    .ev_wrong_lan  (ev_wrong_lan)
);

// -----------------------------------------------------------------------------
// Interlink deferrals
// -----------------------------------------------------------------------------
module tm_cover_fwd_il (
    input wire       clk,
    input wire       rst,
    input wire [1:0] head,
    input wire [3:0] entry_defer_reg,
    input wire [3:0] settle_hit
);

  // a settlement that passes an older open deferral
  reg     older_open;
  reg     passed;
  reg     [1:0] index;
  integer n;
  always @(*) begin
    older_open = 1'b0;
    passed     = 1'b0;
    for (n = 0; n < 4; n = n + 1) begin
      index = head + n[1:0];
      if (settle_hit[index] && older_open) passed = 1'b1;
      if (entry_defer_reg[index] && !settle_hit[index]) older_open = 1'b1;
    end
  end

  c_il_defer_two :
  cover property (@(posedge clk) disable iff (rst) $countones(entry_defer_reg) >= 2);

  c_il_defer_four :
  cover property (@(posedge clk) disable iff (rst) entry_defer_reg == 4'b1111);

  c_il_settle_out_of_order :
  cover property (@(posedge clk) disable iff (rst) passed);

endmodule

// -----------------------------------------------------------------------------
// DANP lookups at the frame end
// -----------------------------------------------------------------------------
module tm_cover_fwd_ring (
    input wire clk,
    input wire rst,
    input wire final_issue,
    input wire final_end_now
);

  c_danp_lookup_at_end :
  cover property (@(posedge clk) disable iff (rst) final_issue && final_end_now);

endmodule

bind tm_fwd_il tm_cover_fwd_il u_cover_fwd_il (
    .clk            (clk),
    .rst            (rst),
    .head           (head),
    .entry_defer_reg(entry_defer_reg),
    .settle_hit     (settle_hit)
);

bind tm_fwd_ring tm_cover_fwd_ring u_cover_fwd_ring (
    .clk          (clk),
    .rst          (rst),
    .final_issue  (final_issue),
    .final_end_now(final_end_now)
);
