// =============================================================================
// tm_cover_mac_rx.sv : receive MAC cover points
// =============================================================================

module tm_cover_mac_rx (
    input wire clk,
    input wire rst,
    input wire ev_runt,
    input wire ev_oversize
);

  c_runt :
  cover property (@(posedge clk) disable iff (rst) ev_runt);

  c_oversize :
  cover property (@(posedge clk) disable iff (rst) ev_oversize);

endmodule

bind tm_mac_rx tm_cover_mac_rx u_cover (
    .clk        (clk),
    .rst        (rst),
    .ev_runt    (ev_runt),
    .ev_oversize(ev_oversize)
);
