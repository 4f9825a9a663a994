// =============================================================================
// tm_phc_chk.sv : PHC time bus, PPS and capture FIFO invariants
// =============================================================================
`include "tm_defs.vh"

module tm_phc_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  set_valid,
    input wire                  step_valid,
    input wire [`TM_TIME_W-1:0] time_bus,
    input wire                  pps_out,
    input wire [           2:0] cap_pop,
    input wire [       3*3-1:0] cap_count,
    input wire [           2:0] ev_cap_overflow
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

  // cycles since reset, so that $past never reaches into it
  reg [2:0] settled_reg;
  always @(posedge clk) begin
    if (rst) settled_reg <= 3'd0;
    else if (settled_reg != 3'd7) settled_reg <= settled_reg + 3'd1;
  end
  wire settled = armed && (settled_reg == 3'd7);

  ap_ns_below_one_second :
  assert property (@(posedge clk) disable iff (!armed) time_bus[`TM_TIME_NS] < 32'd1_000_000_000)
  else $error("tm_phc: time_bus nanoseconds %0d not below 10^9", time_bus[`TM_TIME_NS]);

  // ---------------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------------
  // a rising edge shows a new second on the bus, and the request that moved
  // the counter to it, four cycles back, was neither a set nor a step
  ap_pps_at_counted_second :
  assert property (@(posedge clk) disable iff (rst || !settled) $rose(
      pps_out
  ) |-> (time_bus[`TM_TIME_SEC] != $past(
      time_bus[`TM_TIME_SEC]
  )) && !$past(
      set_valid, 4
  ) && !$past(
      step_valid, 4
  ))
  else
    $error(
        "tm_phc: pps_out rose at %0d.%09d, not a counted second",
        time_bus[`TM_TIME_SEC],
        time_bus[`TM_TIME_NS]
    );

  ap_pps_low_after_reset :
  assert property (@(posedge clk) disable iff (!armed) rst |=> !pps_out)
  else $error("tm_phc: pps_out high after a reset cycle");

  // ---------------------------------------------------------------------------
  // Capture FIFOs
  // ---------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_input
      wire [2:0] count = cap_count[3*i+:3];

      // The $past form of these checks failed on Verilator 5.052 while the
      // count held still, so the previous count and pop are kept in registers
      reg  [2:0] count_prev_reg;
      reg        pop_prev_reg;
      always @(posedge clk) begin
        count_prev_reg <= count;
        pop_prev_reg   <= cap_pop[i];
      end

      ap_count_bound :
      assert property (@(posedge clk) disable iff (rst || !armed) count <= 3'd4)
      else $error("tm_phc: capture FIFO %0d holds %0d entries", i, count);

      ap_count_step :
      assert property (@(posedge clk) disable iff (rst || !settled)
          (count == count_prev_reg) || (count == count_prev_reg + 3'd1) || (count + 3'd1 == count_prev_reg))
      else $error("tm_phc: capture FIFO %0d count jumped", i);

      ap_pop_empty :
      assert property (@(posedge clk) disable iff (rst || !settled) (count_prev_reg == 3'd0) |-> (count <= 3'd1))
      else $error("tm_phc: capture FIFO %0d popped while empty", i);

      ap_overflow_when_full :
      assert property (@(posedge clk) disable iff (rst || !settled)
          ev_cap_overflow[i] |-> (count_prev_reg == 3'd4) && !pop_prev_reg)
      else $error("tm_phc: capture FIFO %0d lost an edge while not full", i);
    end
  endgenerate

endmodule

bind tm_phc tm_phc_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .set_valid      (set_valid),
    .step_valid     (step_valid),
    .time_bus       (time_bus),
    .pps_out        (pps_out),
    .cap_pop        (cap_pop),
    .cap_count      (cap_count),
    .ev_cap_overflow(ev_cap_overflow)
);
