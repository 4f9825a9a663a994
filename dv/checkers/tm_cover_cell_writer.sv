// =============================================================================
// tm_cover_cell_writer.sv : ingress cell writer cover points
// =============================================================================

module tm_cover_cell_writer #(
    parameter RING = 1
) (
    input wire clk,
    input wire rst,
    input wire new_rec,
    input wire new_empty
);

  // a ring frame starts with the reserve of its ingress used up
  c_ring_reserve_used_up :
  cover property (@(posedge clk) disable iff (rst) RING && new_rec && new_empty);

endmodule

bind tm_cell_writer tm_cover_cell_writer #(
    .RING(RING)
) u_cover (
    .clk      (clk),
    .rst      (rst),
    .new_rec  (new_rec),
    .new_empty(new_empty)
);
