// =============================================================================
// tm_cover_phc.sv : PPS gate and event capture cover points
// =============================================================================

module tm_cover_phc (
    input wire       clk,
    input wire       rst,
    input wire       tick,
    input wire       pps_gate,
    input wire       pps_start,
    input wire       pps_high,
    input wire       pps_last,
    input wire [2:0] cap_rise,
    input wire [2:0] ev_cap_overflow
);

  // ---------------------------------------------------------------------------
  // PPS gate
  // ---------------------------------------------------------------------------
  c_pps_second_gated :
  cover property (@(posedge clk) disable iff (rst) tick && !pps_gate);

  // a pulse running when the gate closed completes its width
  c_pps_completes_gated :
  cover property (@(posedge clk) disable iff (rst) pps_high && pps_last && !pps_start && !pps_gate);

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  c_capture_overflow :
  cover property (@(posedge clk) disable iff (rst) ev_cap_overflow != 3'd0);

  c_capture_both_events :
  cover property (@(posedge clk) disable iff (rst) cap_rise[0] && cap_rise[1]);

endmodule

bind tm_phc tm_cover_phc u_cover (
    .clk            (clk),
    .rst            (rst),
    .tick           (tick_d1_reg),
    .pps_gate       (pps_gate),
    .pps_start      (pps_start),
    .pps_high       (pps_reg),
    .pps_last       (pps_left_reg == 28'd0),
    .cap_rise       (u_capture.rise),
    .ev_cap_overflow(ev_cap_overflow)
);
