// =============================================================================
// tm_cover_dup_table.sv : duplicate-table cover points
// =============================================================================
`include "tm_defs.vh"

module tm_cover_dup_table (
    input wire                   clk,
    input wire                   rst,
    input wire [   `TM_NREQ-1:0] lk_valid,
    input wire [`TM_NREQ*48-1:0] lk_src,
    input wire [`TM_NREQ*16-1:0] lk_seq,
    input wire                   s3_valid,
    input wire [            1:0] s3_kind,
    input wire [           15:0] s3_seq,
    input wire [           15:0] s3_top,
    input wire                   s3_found,
    input wire                   s3_ahead,
    input wire                   s3_inwin,
    input wire                   s3_stash,
    input wire                   s3_supp,
    input wire                   s3_update,
    input wire                   s3_stale,
    input wire [   `TM_NREQ-1:0] vd_valid,
    input wire [   `TM_VD_W-1:0] vd_code,
    input wire                   il_defer,
    input wire                   settle_valid,
    input wire [ `TM_PORT_W-1:0] settle_port,
    input wire                   settle_ok,
    input wire [   `TM_NREQ-1:0] ev_window_restart,
    input wire                   sweep_start,
    input wire [   `TM_NREQ-1:0] lk_busy,
    input wire                   old_stash,
    input wire [            3:0] old0,
    input wire [            3:0] old1,
    input wire                   ev_evict,
    input wire [`TM_IL_DEFER-1:0] il_open,
    input wire                   s3_final,
    input wire [   `TM_PORT_W-1:0] s3_port,
    input wire [`TM_IL_DEFER-1:0] il_send,
    input wire [`TM_IL_DEFER-1:0] il_load
);

  localparam [1:0] K_LOOKUP = 2'd0;
  localparam [1:0] K_SCRUB = 2'd3;

  wire        lookup = s3_valid && s3_kind == K_LOOKUP;
  wire        behind = s3_found && !s3_ahead;
  wire [15:0] back = s3_top - s3_seq;

  // copies of one frame from A and B requested together
  c_both_copies_same_cycle :
  cover property (@(posedge clk) disable iff (rst)
      lk_valid[0] && lk_valid[1] && lk_src[47:0] == lk_src[95:48] && lk_seq[15:0] == lk_seq[31:16]);

  // the window spans the wrap of the number and the lookup lands before it
  c_window_wrap :
  cover property (@(posedge clk) disable iff (rst) lookup && behind && s3_inwin && s3_seq > s3_top);

  // late copy 64 frames behind: oldest number of the window
  c_skew_64 :
  cover property (@(posedge clk) disable iff (rst) lookup && behind && s3_inwin && back == 16'd63);

  // late copy 65 frames behind: first number past the window
  c_skew_65 :
  cover property (@(posedge clk) disable iff (rst) lookup && behind && !s3_inwin && back == 16'd64);

  c_stash_use :
  cover property (@(posedge clk) disable iff (rst) s3_update && s3_stash);

  c_stash_evict :
  cover property (@(posedge clk) disable iff (rst) ev_evict);

  c_suppress_hit :
  cover property (@(posedge clk) disable iff (rst) lookup && s3_supp);

  c_stale_drop :
  cover property (@(posedge clk) disable iff (rst) lookup && s3_stale);

  // interlink verdicts and the two outcomes of its deferral
  c_il_new :
  cover property (@(posedge clk) disable iff (rst) vd_valid[`TM_PORT_IL] && vd_code == `TM_VD_NEW);

  c_il_dup :
  cover property (@(posedge clk) disable iff (rst) vd_valid[`TM_PORT_IL] && vd_code == `TM_VD_DUP);

  c_il_stale :
  cover property (@(posedge clk) disable iff (rst) vd_valid[`TM_PORT_IL] && vd_code == `TM_VD_STALE);

  c_il_defer :
  cover property (@(posedge clk) disable iff (rst) il_defer);

  c_il_settle_drop :
  cover property (@(posedge clk) disable iff (rst)
      settle_valid && settle_port == `TM_PORT_IL && settle_ok);

  c_il_settle_send :
  cover property (@(posedge clk) disable iff (rst)
      settle_valid && settle_port == `TM_PORT_IL && !settle_ok);

  // several interlink deferrals open at once, and one settled while an older
  // one is still open
  integer i;
  integer j;
  reg [2:0] open_count;
  reg       older_open;

  // order_reg[j][i]: deferral j was loaded before deferral i
  reg [`TM_IL_DEFER-1:0] order_reg[0:`TM_IL_DEFER-1];

  always @(*) begin
    open_count = 3'd0;
    older_open = 1'b0;
    for (i = 0; i < `TM_IL_DEFER; i = i + 1) open_count = open_count + {2'b00, il_open[i]};
    for (i = 0; i < `TM_IL_DEFER; i = i + 1) begin
      for (j = 0; j < `TM_IL_DEFER; j = j + 1) begin
        if (il_send[i] && il_open[j] && i != j && order_reg[j][i])
          older_open = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < `TM_IL_DEFER; i = i + 1) begin
      if (il_load[i]) begin
        for (j = 0; j < `TM_IL_DEFER; j = j + 1) begin
          order_reg[j][i] <= il_open[j] && j != i;
          order_reg[i][j] <= 1'b0;
        end
      end
    end
  end

  c_il_two_deferrals :
  cover property (@(posedge clk) disable iff (rst) open_count >= 3'd2);

  c_il_settle_out_of_order :
  cover property (@(posedge clk) disable iff (rst) older_open);

  // a final ring LOOKUP, and one that records its number
  c_final_lookup :
  cover property (@(posedge clk) disable iff (rst) lookup && s3_final && s3_port != `TM_PORT_IL);

  c_final_new_write :
  cover property (@(posedge clk) disable iff (rst)
      lookup && s3_final && s3_port != `TM_PORT_IL && s3_update);

  // window restarts by a ring COMMIT and by the interlink
  c_restart_ring :
  cover property (@(posedge clk) disable iff (rst) |ev_window_restart[1:0]);

  c_restart_il :
  cover property (@(posedge clk) disable iff (rst) ev_window_restart[`TM_PORT_IL]);

  // sweep restarted while a ring LOOKUP is waiting
  c_sweep_mid_traffic :
  cover property (@(posedge clk) disable iff (rst) sweep_start && |lk_busy);

  c_aging :
  cover property (@(posedge clk) disable iff (rst)
      s3_valid && s3_kind == K_SCRUB && (old_stash || old0 != 4'd0 || old1 != 4'd0));

endmodule

bind tm_dup_table tm_cover_dup_table u_cover (
    .clk      (clk),
    .rst      (rst),
    .lk_valid (lk_valid),
    .lk_src   (lk_src),
    .lk_seq   (lk_seq),
    .s3_valid (s3_valid_reg),
    .s3_kind  (s3_kind_reg),
    .s3_seq   (s3_seq_reg),
    .s3_top   (s3_ent_reg[E_TOP+:16]),
    .s3_found (s3_found_reg),
    .s3_ahead (s3_ahead_reg),
    .s3_inwin (s3_inwin_reg),
    .s3_stash (s3_stash_reg),
    .s3_supp  (s3_supp_reg),
    .s3_update(s3_update),
    .s3_stale (stale),
    .vd_valid (vd_valid),
    .vd_code  (vd_code_reg),
    .il_defer (il_defer),
    .settle_valid(settle_valid),
    .settle_port(settle_port),
    .settle_ok(settle_ok),
    .ev_window_restart(ev_window_restart),
    .sweep_start(sweep_start),
    .lk_busy  (lk_valid),
    .old_stash(old_st),
    .old0     (old0),
    .old1     (old1),
    .ev_evict (ev_evict),
    .il_open  (u_track.slot_wait_reg | u_track.slot_due_reg),
    .s3_final (s3_final_reg),
    .s3_port  (s3_port_reg),
    .il_send  (u_track.slot_send),
    .il_load  ({`TM_IL_DEFER{il_defer}} & (1 << u_track.load_slot))
);
