// =============================================================================
// tm_host_counters_chk.sv : assertions for the counter register file
// =============================================================================

module tm_host_counters_chk #(
    parameter SLOTS = 128
) (
    input wire       clk,
    input wire       rst,
    input wire       rd_valid,
    input wire [7:0] pend_reg[0:SLOTS-1]
);

  // a host read never takes two slots in a row, so every counter is folded in time
  a_host_every_other_slot :
  assert property (@(posedge clk) disable iff (rst) rd_valid |=> !rd_valid);

  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      a_pending_below_max :
      assert property (@(posedge clk) disable iff (rst) pend_reg[i] != 8'hFF);
    end
  endgenerate

endmodule

bind tm_host_counters tm_host_counters_chk #(
    .SLOTS(SLOTS)
) u_chk (
    .clk     (clk),
    .rst     (rst),
    .rd_valid(rd_valid),
    .pend_reg(pend_reg)
);
