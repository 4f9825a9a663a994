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
    input wire [           1:0] cfg_clock_state,
    input wire                  cfg_pps_enable,
    input wire [          27:0] cfg_pps_width,
    input wire [           2:0] cap_in,
    input wire [           2:0] cap_pop,
    input wire [3*`TM_TIME_W-1:0] cap_head,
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

  // The seconds stage adds a step to a copy taken one cycle ahead, which
  // holds only while a step follows a set or a step by at least two cycles.
  // The register block's write path spaces host commands so, and the host
  // cannot set or step while the servo owns the clock.
  ap_steps_apart :
  assert property (@(posedge clk) disable iff (rst || !armed)
      (step_valid || set_valid) |=> !step_valid)
  else $error("tm_phc: a step in the cycle after a set or a step");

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

  // Reference pulse: a second reached by counting with the gate of the cycle
  // before open starts PPS_WIDTH cycles high, as the formal proof states it.
  reg  [ 3:0] jump_reg;
  reg         warm_reg;
  reg  [47:0] sec_prev_reg;
  reg         gate_prev_reg;
  reg  [27:0] width_prev_reg;
  reg         pulse_reg;
  reg  [27:0] left_reg;

  wire [47:0] sec = time_bus[`TM_TIME_SEC];
  wire        counted = warm_reg && (sec != sec_prev_reg) && !jump_reg[3];
  wire        pps_begin = counted && gate_prev_reg;
  wire        pulse = pps_begin || (pulse_reg && left_reg != 28'd0);
  wire        gate = cfg_pps_enable && (cfg_clock_state == 2'd1 || cfg_clock_state == 2'd2) &&
                     (cfg_pps_width != 28'd0);

  always @(posedge clk) begin
    sec_prev_reg   <= sec;
    gate_prev_reg  <= gate;
    width_prev_reg <= cfg_pps_width;
    if (rst) begin
      jump_reg  <= 4'd0;
      warm_reg  <= 1'b0;
      pulse_reg <= 1'b0;
      left_reg  <= 28'd0;
    end else begin
      jump_reg  <= {jump_reg[2:0], set_valid || step_valid};
      warm_reg  <= 1'b1;
      pulse_reg <= pulse;
      if (pps_begin) left_reg <= width_prev_reg - 28'd1;
      else if (pulse) left_reg <= left_reg - 28'd1;
    end
  end

  ap_pps_edge_gated :
  assert property (@(posedge clk) disable iff (rst || !settled) $rose(pps_out) |-> pps_begin)
  else $error("tm_phc: pps_out rose at %0d.%09d with the gate closed or no counted second",
              time_bus[`TM_TIME_SEC], time_bus[`TM_TIME_NS]);

  ap_pps_every_second :
  assert property (@(posedge clk) disable iff (rst || !settled) pps_begin |-> pps_out)
  else $error("tm_phc: no pulse at the counted second %0d", time_bus[`TM_TIME_SEC]);

  ap_pps_width :
  assert property (@(posedge clk) disable iff (rst || !settled) pps_out == pulse)
  else $error("tm_phc: pps_out %0d where the reference pulse is %0d", pps_out, pulse);

  ap_pps_low_after_reset :
  assert property (@(posedge clk) disable iff (!armed) rst |=> !pps_out)
  else $error("tm_phc: pps_out high after a reset cycle");

  // ---------------------------------------------------------------------------
  // Capture FIFOs
  // ---------------------------------------------------------------------------
  // Reference queues: an input first sampled high at the clock edge that
  // opens cycle c captures the time of cycle c, once three cycles have passed
  // since reset, as the formal proof states it.
  reg [2:0] in_d1_reg;
  reg [2:0] in_d2_reg;
  reg [2:0] after_reset_reg;
  always @(posedge clk) begin
    in_d1_reg <= cap_in;
    in_d2_reg <= in_d1_reg;
    if (rst) after_reset_reg <= 3'd0;
    else if (after_reset_reg != 3'd7) after_reset_reg <= after_reset_reg + 3'd1;
  end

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

      reg [`TM_TIME_W-1:0] ref_reg[0:3];
      reg [2:0] ref_count_reg;
      reg ref_lost_reg;
      reg edge_reg;
      reg [`TM_TIME_W-1:0] edge_time_reg;
      wire edge_now = in_d1_reg[i] && !in_d2_reg[i] && (after_reset_reg >= 3'd2);
      wire ref_pop = cap_pop[i] && (ref_count_reg != 3'd0);
      wire ref_push = edge_reg && (ref_count_reg != 3'd4 || ref_pop);
      wire [2:0] count_pop = ref_count_reg - {2'd0, ref_pop};

      always @(posedge clk) begin
        edge_reg      <= !rst && edge_now;
        edge_time_reg <= time_bus;
        if (rst) begin
          ref_count_reg <= 3'd0;
          ref_lost_reg  <= 1'b0;
        end else begin
          ref_count_reg <= count_pop + {2'd0, ref_push};
          ref_lost_reg  <= edge_reg && !ref_push;
          if (ref_pop) begin
            ref_reg[0] <= ref_reg[1];
            ref_reg[1] <= ref_reg[2];
            ref_reg[2] <= ref_reg[3];
          end
          if (ref_push) ref_reg[count_pop[1:0]] <= edge_time_reg;
        end
      end

      ap_count_ref :
      assert property (@(posedge clk) disable iff (rst || !armed) count == ref_count_reg)
      else $error("tm_phc: capture FIFO %0d holds %0d entries, reference %0d", i, count, ref_count_reg);

      ap_head_oldest :
      assert property (@(posedge clk) disable iff (rst || !armed)
                       count != 3'd0 |-> cap_head[i*`TM_TIME_W+:`TM_TIME_W] == ref_reg[0])
      else $error("tm_phc: capture FIFO %0d head is not the oldest time held", i);

      ap_overflow_ref :
      assert property (@(posedge clk) disable iff (rst || !armed) ev_cap_overflow[i] == ref_lost_reg)
      else $error("tm_phc: capture FIFO %0d overflow flag differs from the reference", i);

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
    .set_valid      (host_set),
    .step_valid     (step_take),
    .time_bus       (time_bus),
    .pps_out        (pps_out),
    .cfg_clock_state(cfg_clock_state),
    .cfg_pps_enable (cfg_pps_enable),
    .cfg_pps_width  (cfg_pps_width),
    .cap_in         (cap_in),
    .cap_pop        (cap_pop),
    .cap_head       (cap_head),
    .cap_count      (cap_count),
    .ev_cap_overflow(ev_cap_overflow)
);
