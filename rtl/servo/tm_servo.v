// =============================================================================
// tm_servo.v : PTP servo and time-source monitor
// =============================================================================
`include "tm_defs.vh"

module tm_servo (
    input wire clk,
    input wire rst,

    // unit register bus
    input  wire        reg_wr_valid,
    input  wire [15:0] reg_wr_addr,
    input  wire [31:0] reg_wr_data,
    input  wire [ 3:0] reg_wr_strb,
    input  wire        reg_rd_valid,
    input  wire [15:0] reg_rd_addr,
    output wire        reg_rd_hit,
    output wire [31:0] reg_rd_data,

    // receive streams of ring A (index 0) and ring B (index 1)
    input wire [             1:0] rx_valid,
    input wire [2*`TM_DATA_W-1:0] rx_data,
    input wire [2*`TM_KEEP_W-1:0] rx_keep,
    input wire [             1:0] rx_sof,
    input wire [             1:0] rx_eof,
    input wire [2*`TM_STAT_W-1:0] rx_status,
    input wire [2*`TM_TIME_W-1:0] rx_ts,

    // link delay and asymmetry of each ring port
    input wire [       2*32-1:0] pd_delay,
    input wire [2*`TM_LAT_W-1:0] asym,

    // nominal addend {ns[7:0], frac[31:0]}
    input wire [39:0] cfg_nominal_addend,

    // pps_in captures
    input wire                  pps_cap_valid,
    input wire [`TM_TIME_W-1:0] pps_cap_time,

    // to the PHC
    output wire        srv_active,
    output wire [39:0] srv_addend,
    output wire        srv_step_valid,
    output wire [31:0] srv_step_sec,
    output wire [31:0] srv_step_ns,

    // PPS gate code and state
    output wire [                  1:0] clock_state,
    output wire [`TM_SERVO_STATE_W-1:0] state,

    // counter and interrupt events
    output wire [13:0] ev_count,
    output wire        ev_reject,
    output wire        ev_state_change
);

  localparam PORTS = 2;

  // the nominal addend enters wide sums, so it is registered at the boundary
  reg [39:0] nominal_reg;

  always @(posedge clk) begin
    nominal_reg <= cfg_nominal_addend;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  wire                         cfg_enable;
  wire                         cfg_enable_a;
  wire                         cfg_enable_b;
  wire                         cfg_enable_pps;
  wire [                 63:0] cfg_gm_id;
  wire [                  7:0] cfg_domain;
  wire [                 21:0] cfg_kp;
  wire [                 21:0] cfg_ki;
  wire [                 29:0] cfg_step_threshold;
  wire [                 29:0] cfg_lock_threshold;
  wire [                 29:0] cfg_unlock_threshold;
  wire [                 29:0] cfg_vote_threshold;
  wire [                  7:0] cfg_lock_count;
  wire [                  7:0] cfg_miss_limit;
  wire [                 31:0] cfg_round_wait;
  wire [                 31:0] cfg_round_period;
  wire [                 31:0] cfg_holdover_limit;
  wire [                 31:0] cfg_pps_delay;
  wire [                 31:0] cfg_pps_age;

  wire                         publish;
  wire [                 10:0] report_status;
  wire [                 63:0] report_offset_a;
  wire [                 63:0] report_offset_b;
  wire [                 63:0] report_offset_pps;
  wire [                 63:0] report_offset_used;
  wire [                 39:0] integral;
  wire [                 39:0] report_integral;

  wire [`TM_SERVO_STATE_W-1:0] state_now;
  wire                         active;
  wire [                 39:0] addend;

  tm_servo_regs u_regs (
      .clk                 (clk),
      .rst                 (rst),
      .wr_valid            (reg_wr_valid),
      .wr_addr             (reg_wr_addr),
      .wr_data             (reg_wr_data),
      .wr_strb             (reg_wr_strb),
      .rd_valid            (reg_rd_valid),
      .rd_addr             (reg_rd_addr),
      .rd_hit              (reg_rd_hit),
      .rd_data             (reg_rd_data),
      .cfg_enable          (cfg_enable),
      .cfg_enable_a        (cfg_enable_a),
      .cfg_enable_b        (cfg_enable_b),
      .cfg_enable_pps      (cfg_enable_pps),
      .cfg_gm_id           (cfg_gm_id),
      .cfg_domain          (cfg_domain),
      .cfg_kp              (cfg_kp),
      .cfg_ki              (cfg_ki),
      .cfg_step_threshold  (cfg_step_threshold),
      .cfg_lock_threshold  (cfg_lock_threshold),
      .cfg_unlock_threshold(cfg_unlock_threshold),
      .cfg_vote_threshold  (cfg_vote_threshold),
      .cfg_lock_count      (cfg_lock_count),
      .cfg_miss_limit      (cfg_miss_limit),
      .cfg_round_wait      (cfg_round_wait),
      .cfg_round_period    (cfg_round_period),
      .cfg_holdover_limit  (cfg_holdover_limit),
      .cfg_pps_delay       (cfg_pps_delay),
      .cfg_pps_age         (cfg_pps_age),
      .state               (state_now),
      .addend_in_use       (active ? addend : nominal_reg),
      .publish             (publish),
      .report_status       (report_status),
      .report_offset_a     (report_offset_a),
      .report_offset_b     (report_offset_b),
      .report_offset_pps   (report_offset_pps),
      .report_offset_used  (report_offset_used),
      .report_integral     (report_integral)
  );

  // ===========================================================================
  // Receivers
  // ===========================================================================
  // A step flushes every stage once. PTP time shows the step 4 cycles after
  // the request, and a ring port's first beat reaches the servo 4 or 5 cycles
  // after its SFD was stamped (5 for a Start in lane 0), so a Sync whose first
  // beat comes up to 8 cycles after the request may carry the old time and is
  // dropped. A pps_in capture leaves the PHC the cycle after its stamp, so one
  // up to 4 cycles after the request is dropped.
  localparam [3:0] STAMP_WINDOW = 4'd8;
  localparam [3:0] PPS_WINDOW_END = 4'd5;

  wire       step_flush;
  reg  [3:0] window_reg;

  always @(posedge clk) begin
    if (rst) window_reg <= 4'd0;
    else if (step_flush) window_reg <= STAMP_WINDOW;
    else if (window_reg != 4'd0) window_reg <= window_reg - 4'd1;
  end

  wire flush = step_flush;
  wire stamp_old = step_flush || (window_reg != 4'd0);
  wire pps_old = step_flush || (window_reg >= PPS_WINDOW_END);
  wire [PORTS-1:0] source_enable = {cfg_enable && cfg_enable_b, cfg_enable && cfg_enable_a};
  wire [PORTS-1:0] rec_valid;
  wire [PORTS-1:0] rec_ready;
  wire [PORTS*`TM_TIME_W-1:0] rec_t2;
  wire [PORTS*48-1:0] rec_origin_sec;
  wire [PORTS*32-1:0] rec_origin_ns;
  wire [PORTS*64-1:0] rec_corr_sync;
  wire [PORTS*64-1:0] rec_corr_follow;
  wire [PORTS*16-1:0] rec_seq;
  wire [PORTS-1:0] ev_fu_missing;
  wire [PORTS-1:0] ev_fu_unmatched;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_rx
      tm_servo_rx u_rx (
          .clk            (clk),
          .rst            (rst),
          .cfg_enable     (source_enable[p]),
          .cfg_gm_id      (cfg_gm_id),
          .cfg_domain     (cfg_domain),
          .flush          (flush),
          .stamp_old      (stamp_old),
          .s_valid        (rx_valid[p]),
          .s_data         (rx_data[`TM_DATA_W*p+:`TM_DATA_W]),
          .s_keep         (rx_keep[`TM_KEEP_W*p+:`TM_KEEP_W]),
          .s_sof          (rx_sof[p]),
          .s_eof          (rx_eof[p]),
          .s_status       (rx_status[`TM_STAT_W*p+:`TM_STAT_W]),
          .s_ts           (rx_ts[`TM_TIME_W*p+:`TM_TIME_W]),
          .m_valid        (rec_valid[p]),
          .m_ready        (rec_ready[p]),
          .m_t2           (rec_t2[`TM_TIME_W*p+:`TM_TIME_W]),
          .m_origin_sec   (rec_origin_sec[48*p+:48]),
          .m_origin_ns    (rec_origin_ns[32*p+:32]),
          .m_corr_sync    (rec_corr_sync[64*p+:64]),
          .m_corr_follow  (rec_corr_follow[64*p+:64]),
          .m_seq          (rec_seq[16*p+:16]),
          .ev_fu_missing  (ev_fu_missing[p]),
          .ev_fu_unmatched(ev_fu_unmatched[p])
      );
    end
  endgenerate

  // ===========================================================================
  // Sample arithmetic
  // ===========================================================================
  wire        ring_valid;
  wire        ring_ready;
  wire        ring_port;
  wire [15:0] ring_seq;
  wire [32:0] ring_whole;
  wire [49:0] ring_phase;
  wire        pps_valid;
  wire [49:0] pps_phase;
  wire        ev_sample_a;
  wire        ev_sample_b;
  wire        ev_sample_pps;
  wire        ev_range;

  tm_servo_sample u_sample (
      .clk           (clk),
      .rst           (rst),
      .cfg_enable    (cfg_enable),
      .cfg_pps_enable(cfg_enable_pps),
      .cfg_pps_delay (cfg_pps_delay),
      .flush         (flush),
      .pps_old       (pps_old),
      .s_valid       (rec_valid),
      .s_ready       (rec_ready),
      .s_t2          (rec_t2),
      .s_origin_sec  (rec_origin_sec),
      .s_origin_ns   (rec_origin_ns),
      .s_corr_sync   (rec_corr_sync),
      .s_corr_follow (rec_corr_follow),
      .s_seq         (rec_seq),
      .pd_delay      (pd_delay),
      .asym          (asym),
      .pps_cap_valid (pps_cap_valid),
      .pps_cap_fine  (pps_cap_time[47:0]),
      .m_ring_valid  (ring_valid),
      .m_ring_ready  (ring_ready),
      .m_ring_port   (ring_port),
      .m_ring_seq    (ring_seq),
      .m_ring_whole  (ring_whole),
      .m_ring_phase  (ring_phase),
      .m_pps_valid   (pps_valid),
      .m_pps_phase   (pps_phase),
      .ev_sample_a   (ev_sample_a),
      .ev_sample_b   (ev_sample_b),
      .ev_sample_pps (ev_sample_pps),
      .ev_range      (ev_range)
  );

  // ===========================================================================
  // Rounds and vote
  // ===========================================================================
  wire        vote_ready;
  wire        round_close;
  wire        round_stale;
  wire [ 2:0] round_part;
  wire [32:0] round_whole_a;
  wire [49:0] round_phase_a;
  wire [32:0] round_whole_b;
  wire [49:0] round_phase_b;
  wire [49:0] round_phase_pps;

  tm_servo_round u_round (
      .clk           (clk),
      .rst           (rst),
      .cfg_enable    (cfg_enable),
      .cfg_enable_a  (cfg_enable_a),
      .cfg_enable_b  (cfg_enable_b),
      .cfg_enable_pps(cfg_enable_pps),
      .cfg_round_wait(cfg_round_wait),
      .cfg_pps_age   (cfg_pps_age),
      .flush         (flush),
      .s_ring_valid  (ring_valid),
      .s_ring_ready  (ring_ready),
      .s_ring_port   (ring_port),
      .s_ring_seq    (ring_seq),
      .s_ring_whole  (ring_whole),
      .s_ring_phase  (ring_phase),
      .s_pps_valid   (pps_valid),
      .s_pps_phase   (pps_phase),
      .vote_ready    (vote_ready),
      .m_close       (round_close),
      .m_stale       (round_stale),
      .m_part        (round_part),
      .m_whole_a     (round_whole_a),
      .m_phase_a     (round_phase_a),
      .m_whole_b     (round_whole_b),
      .m_phase_b     (round_phase_b),
      .m_phase_pps   (round_phase_pps)
  );

  wire        result_valid;
  wire        result_ready;
  wire        result_has_offset;
  wire [49:0] result_relative;
  wire [32:0] result_whole_ref;
  wire [ 2:0] result_part;
  wire [ 2:0] result_flagged;
  wire        result_no_majority;
  wire        result_not_voted;
  wire [32:0] result_whole_a;
  wire [49:0] result_phase_a;
  wire [32:0] result_whole_b;
  wire [49:0] result_phase_b;
  wire [49:0] result_phase_pps;
  wire        result_stale;
  wire [ 2:0] ev_reject_source;
  wire        ev_no_majority;
  wire        servo_idle;

  tm_servo_vote u_vote (
      .clk               (clk),
      .rst               (rst),
      .cfg_vote_threshold(cfg_vote_threshold),
      .cfg_enable        (cfg_enable),
      .cfg_enable_a      (cfg_enable_a),
      .cfg_enable_b      (cfg_enable_b),
      .flush             (flush),
      .clock_state       (clock_state),
      .servo_idle        (servo_idle),
      .s_close           (round_close),
      .s_stale           (round_stale),
      .s_part            (round_part),
      .s_whole_a         (round_whole_a),
      .s_phase_a         (round_phase_a),
      .s_whole_b         (round_whole_b),
      .s_phase_b         (round_phase_b),
      .s_phase_pps       (round_phase_pps),
      .s_ready           (vote_ready),
      .m_valid           (result_valid),
      .m_ready           (result_ready),
      .m_has_offset      (result_has_offset),
      .m_relative        (result_relative),
      .m_whole_ref       (result_whole_ref),
      .m_part            (result_part),
      .m_flagged         (result_flagged),
      .m_no_majority     (result_no_majority),
      .m_not_voted       (result_not_voted),
      .m_whole_a         (result_whole_a),
      .m_phase_a         (result_phase_a),
      .m_whole_b         (result_whole_b),
      .m_phase_b         (result_phase_b),
      .m_phase_pps       (result_phase_pps),
      .m_stale           (result_stale),
      .ev_reject         (ev_reject_source),
      .ev_no_majority    (ev_no_majority)
  );

  // ===========================================================================
  // Servo and clock state
  // ===========================================================================
  wire        integral_clear;
  wire        ev_offset;
  wire        offset_lock;
  wire        offset_unlock;
  wire        ev_step;
  wire [39:0] pi_addend;
  wire        step_valid;
  wire [31:0] step_sec;
  wire [31:0] step_ns;

  tm_servo_pi u_pi (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_enable          (cfg_enable),
      .cfg_kp              (cfg_kp),
      .cfg_ki              (cfg_ki),
      .cfg_step_threshold  (cfg_step_threshold),
      .cfg_lock_threshold  (cfg_lock_threshold),
      .cfg_unlock_threshold(cfg_unlock_threshold),
      .cfg_nominal         (nominal_reg),
      .integral_clear      (integral_clear),
      .s_valid             (result_valid),
      .s_ready             (result_ready),
      .s_has_offset        (result_has_offset),
      .s_relative          (result_relative),
      .s_whole_ref         (result_whole_ref),
      .s_part              (result_part),
      .s_flagged           (result_flagged),
      .s_no_majority       (result_no_majority),
      .s_not_voted         (result_not_voted),
      .s_whole_a           (result_whole_a),
      .s_phase_a           (result_phase_a),
      .s_whole_b           (result_whole_b),
      .s_phase_b           (result_phase_b),
      .s_phase_pps         (result_phase_pps),
      .s_stale             (result_stale),
      .step_valid          (step_valid),
      .step_sec            (step_sec),
      .step_ns             (step_ns),
      .flush               (step_flush),
      .ev_offset           (ev_offset),
      .offset_lock         (offset_lock),
      .offset_unlock       (offset_unlock),
      .ev_step             (ev_step),
      .pi_addend           (pi_addend),
      .integral            (integral),
      .publish             (publish),
      .report_status       (report_status),
      .report_offset_a     (report_offset_a),
      .report_offset_b     (report_offset_b),
      .report_offset_pps   (report_offset_pps),
      .report_offset_used  (report_offset_used),
      .report_integral     (report_integral)
  );

  // the servo is busy from taking a round to its report
  reg servo_busy_reg;

  always @(posedge clk) begin
    if (rst) servo_busy_reg <= 1'b0;
    else if (result_valid && result_ready) servo_busy_reg <= 1'b1;
    else if (publish) servo_busy_reg <= 1'b0;
  end

  assign servo_idle = !servo_busy_reg;

  wire ev_missed;
  wire state_change;

  tm_servo_state u_state (
      .clk               (clk),
      .rst               (rst),
      .cfg_enable        (cfg_enable),
      .cfg_lock_count    (cfg_lock_count),
      .cfg_miss_limit    (cfg_miss_limit),
      .cfg_round_period  (cfg_round_period),
      .cfg_holdover_limit(cfg_holdover_limit),
      .cfg_nominal       (nominal_reg),
      .ev_offset         (ev_offset),
      .offset_lock       (offset_lock),
      .offset_unlock     (offset_unlock),
      .ev_step           (ev_step),
      .pi_addend         (pi_addend),
      .integral          (integral),
      .srv_active        (active),
      .srv_addend        (addend),
      .state             (state_now),
      .clock_state       (clock_state),
      .integral_clear    (integral_clear),
      .ev_missed         (ev_missed),
      .ev_state_change   (state_change)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  reg [13:0] ev_count_reg;
  reg        ev_reject_reg;
  reg        ev_change_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_count_reg  <= 14'd0;
      ev_reject_reg <= 1'b0;
      ev_change_reg <= 1'b0;
    end else begin
      ev_count_reg <= {
        ev_range,
        ev_missed,
        ev_no_majority,
        ev_reject_source,
        ev_step,
        ev_fu_unmatched,
        ev_fu_missing,
        ev_sample_pps,
        ev_sample_b,
        ev_sample_a
      };
      ev_reject_reg <= (ev_reject_source != 3'b000) || ev_no_majority;
      ev_change_reg <= state_change;
    end
  end

  assign srv_active      = active;
  assign srv_addend      = addend;
  assign srv_step_valid  = step_valid && cfg_enable;
  assign srv_step_sec    = step_sec;
  assign srv_step_ns     = step_ns;
  assign state           = state_now;
  assign ev_count        = ev_count_reg;
  assign ev_reject       = ev_reject_reg;
  assign ev_state_change = ev_change_reg;

endmodule
