// =============================================================================
// tm_phc_chk.sv : PHC time bus invariants
// =============================================================================
`include "tm_defs.vh"

module tm_phc_chk (
    input wire                  clk,
    input wire                  rst,
    input wire [`TM_TIME_W-1:0] time_bus,
    input wire                  pps_out
);

  // checks start after the first reset, because the buses are random before it
  reg reset_seen;
  reg armed;
  initial begin
    reset_seen = 1'b0;
    armed = 1'b0;
  end
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    armed <= reset_seen;
  end

  ap_ns_below_one_second :
  assert property (@(posedge clk) disable iff (!armed) time_bus[`TM_TIME_NS] < 32'd1_000_000_000)
  else $error("tm_phc: time_bus nanoseconds %0d not below 10^9", time_bus[`TM_TIME_NS]);

  ap_pps_low :
  assert property (@(posedge clk) disable iff (rst || !armed) !pps_out)
  else $error("tm_phc: pps_out driven in release 1");

endmodule

bind tm_phc tm_phc_chk u_chk (
    .clk     (clk),
    .rst     (rst),
    .time_bus(time_bus),
    .pps_out (pps_out)
);
