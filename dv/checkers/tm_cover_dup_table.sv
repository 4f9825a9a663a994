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
    input wire                   ent_local,
    input wire                   old_stash,
    input wire [            3:0] old0,
    input wire [            3:0] old1,
    input wire                   ev_evict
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

  c_local_stale_drop :
  cover property (@(posedge clk) disable iff (rst) lookup && behind && !s3_inwin && ent_local);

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
    .ent_local(ent_local),
    .old_stash(old_st),
    .old0     (old0),
    .old1     (old1),
    .ev_evict (ev_evict)
);
