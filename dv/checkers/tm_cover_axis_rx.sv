// =============================================================================
// tm_cover_axis_rx.sv : stream ingress adapter cover points
// =============================================================================

module tm_cover_axis_rx (
    input wire clk,
    input wire rst,
    input wire init_done,
    input wire cfg_enable,
    input wire sweep_start,
    input wire start_open,
    input wire drop,
    input wire token_held,
    input wire owed,
    input wire start_grant
);

  // ---------------------------------------------------------------------------
  // Request or grant of a first beat dropped, by cause
  // ---------------------------------------------------------------------------
  // A drop with the port enabled and no sweep is a first beat withdrawn by
  // its source, which at the host is also the multiplexer of a disabled port,
  // or a stray grant that came with no first beat offered.
  reg offered_reg;
  always @(posedge clk) offered_reg <= !rst && start_open;

  wire drop_by_source = drop && init_done && cfg_enable && !sweep_start;

  c_rx_drop_withdrawn :
  cover property (@(posedge clk) disable iff (rst) drop_by_source && offered_reg);

  c_rx_drop_stray :
  cover property (@(posedge clk) disable iff (rst) drop_by_source && !offered_reg);

  c_rx_drop_disabled :
  cover property (@(posedge clk) disable iff (rst) drop && !cfg_enable && !sweep_start);

  c_rx_drop_sweep :
  cover property (@(posedge clk) disable iff (rst) drop && sweep_start);

  // the grant arrives in the cycle of the drop and is returned at once
  c_rx_drop_grant_arriving :
  cover property (@(posedge clk) disable iff (rst) drop && !token_held && start_grant && !owed);

endmodule

bind tm_axis_rx tm_cover_axis_rx u_cover (
    .clk        (clk),
    .rst        (rst),
    .init_done  (init_done),
    .cfg_enable (cfg_enable),
    .sweep_start(sweep_start),
    .start_open (start_open),
    .drop       (drop),
    .token_held (token_reg),
    .owed       (owing),
    .start_grant(start_grant)
);
