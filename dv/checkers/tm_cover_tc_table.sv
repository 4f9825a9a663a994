// =============================================================================
// tm_cover_tc_table.sv : residence table cover points
// =============================================================================
`include "tm_defs.vh"

module tm_cover_tc_table (
    input wire                     clk,
    input wire                     rst,
    input wire                     look_valid,
    input wire [`TM_TC_ENTRIES-1:0] hit_vec,
    input wire                     mark_valid,
    input wire                     rd_valid,
    input wire                     rd_taken,
    input wire                     replace,
    input wire [`TM_TC_ENTRIES-1:0] expire
);

  // ---------------------------------------------------------------------------
  // Lookup and read by the Follow_Up
  // ---------------------------------------------------------------------------
  c_tc_table_hit :
  cover property (@(posedge clk) disable iff (rst) look_valid && hit_vec != 0);

  // the lookup sees the mark of a Sync ending in the same cycle
  c_tc_table_hit_at_mark :
  cover property (@(posedge clk) disable iff (rst) look_valid && hit_vec != 0 && mark_valid);

  c_tc_table_take :
  cover property (@(posedge clk) disable iff (rst) rd_valid && rd_taken);

  // ---------------------------------------------------------------------------
  // Replacement and aging
  // ---------------------------------------------------------------------------
  c_tc_table_replace :
  cover property (@(posedge clk) disable iff (rst) replace);

  c_tc_table_aging :
  cover property (@(posedge clk) disable iff (rst) expire != 0);

endmodule

bind tm_tc_table tm_cover_tc_table u_cover (
    .clk       (clk),
    .rst       (rst),
    .look_valid(look_valid),
    .hit_vec   (hit_vec),
    .mark_valid(mark_valid),
    .rd_valid  (rd_valid),
    .rd_taken  (state_now[rd_idx] == ST_TAKEN),
    .replace   (replace),
    .expire    (expire)
);
