// =============================================================================
// tm_cover_egress_tc.sv : orphan Follow_Up cover point
// =============================================================================

module tm_cover_egress_tc (
    input wire clk,
    input wire rst,
    input wire ev_orphan
);

  c_tc_orphan_drop :
  cover property (@(posedge clk) disable iff (rst) ev_orphan);

endmodule

bind tm_egress_tc tm_cover_egress_tc u_cover (
    .clk      (clk),
    .rst      (rst),
    .ev_orphan(ev_orphan)
);
