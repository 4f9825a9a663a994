// =============================================================================
// tm_servo_sample.v : ring and PPS sample arithmetic
// =============================================================================
`include "tm_defs.vh"

module tm_servo_sample (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire        cfg_pps_enable,
    input wire [31:0] cfg_pps_delay,
    input wire        flush,
    input wire        pps_old,

    // sample records of ring A (index 0) and ring B (index 1)
    input  wire [             1:0] s_valid,
    output wire [             1:0] s_ready,
    input  wire [2*`TM_TIME_W-1:0] s_t2,
    input  wire [        2*48-1:0] s_origin_sec,
    input  wire [        2*32-1:0] s_origin_ns,
    input  wire [        2*64-1:0] s_corr_sync,
    input  wire [        2*64-1:0] s_corr_follow,
    input  wire [        2*16-1:0] s_seq,

    // link delay (2^-8 ns) and asymmetry (2^-16 ns) of each ring port
    input wire [2*32-1:0] pd_delay,
    input wire [2*32-1:0] asym,

    // pps_in captures, nanoseconds and fraction
    input wire        pps_cap_valid,
    input wire [47:0] pps_cap_fine,

    // ring sample: whole seconds W and phase, O = W x 10^9 x 2^16 + phase
    output wire        m_ring_valid,
    input  wire        m_ring_ready,
    output wire        m_ring_port,
    output wire [15:0] m_ring_seq,
    output wire [32:0] m_ring_whole,
    output wire [49:0] m_ring_phase,

    // PPS sample phase
    output wire        m_pps_valid,
    output wire [49:0] m_pps_phase,

    output wire ev_sample_a,
    output wire ev_sample_b,
    output wire ev_sample_pps,
    output wire ev_range
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // A second and half a second in 2^-16 ns have zero low 16 bits, so every
  // step against them works on the nanosecond part alone.
  localparam [65:0] SECOND = 66'd65_536_000_000_000;
  localparam [34:0] SECOND_NS = 35'd1_000_000_000;
  localparam [34:0] HALF_SECOND_NS = 35'd500_000_000;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SUM = 4'd1;
  localparam [3:0] ST_CORR = 4'd2;
  localparam [3:0] ST_CHECK = 4'd3;
  localparam [3:0] ST_REM = 4'd4;
  localparam [3:0] ST_NORM = 4'd5;
  localparam [3:0] ST_SECONDS = 4'd6;
  localparam [3:0] ST_PHASE = 4'd7;
  localparam [3:0] ST_OUT = 4'd8;

  // ===========================================================================
  // Port pick
  // ===========================================================================
  reg  [3:0] state_reg;
  reg        settle_reg;
  reg        last_port_reg;

  wire       idle = (state_reg == ST_IDLE) && cfg_enable && !flush;
  wire       pick_b = s_valid[1] && (!s_valid[0] || !last_port_reg);
  wire       pick = idle && (s_valid != 2'b00);
  wire       port = pick_b;

  assign s_ready = {pick && pick_b, pick && !pick_b};

  // ===========================================================================
  // Ring sample datapath
  // ===========================================================================
  reg                   port_reg;
  reg  [          15:0] seq_reg;
  reg  [          47:0] t2_sec_reg;
  reg  [          31:0] t2_ns_reg;
  reg  [          15:0] t2_frac_reg;
  reg  [          47:0] origin_sec_reg;
  reg  [          31:0] origin_ns_reg;
  reg  [          63:0] corr_sync_reg;
  reg  [          63:0] corr_follow_reg;
  reg  [          31:0] delay_reg;
  reg  [          31:0] asym_reg;

  reg  [          40:0] link_reg;
  reg  [          32:0] ns_diff_reg;
  reg  [           3:0] carry_reg;
  reg  [          34:0] rem_ns_reg;
  reg  [          15:0] rem_frac_reg;
  reg  [          32:0] whole_reg;
  reg  [          49:0] phase_reg;
  reg                   range_reg;

  wire [`TM_TIME_W-1:0] t2_pick = s_t2[`TM_TIME_W*port+:`TM_TIME_W];

  // C = cS + cF + D + A and the first remainder t2 - T - C below whole seconds,
  // each wide add in two cycles
  wire [          64:0] corr_sum;
  wire [          65:0] corr_total;
  wire [          50:0] rem_first;
  wire [          49:0] sec_diff;
  wire [          49:0] sec_total;

  tm_servo_add #(
      .WIDTH(65)
  ) u_corr_sum (
      .clk     (clk),
      .a       ({corr_sync_reg[63], corr_sync_reg}),
      .b       ({corr_follow_reg[63], corr_follow_reg}),
      .invert  (1'b0),
      .carry_in(1'b0),
      .sum     (corr_sum)
  );

  tm_servo_add #(
      .WIDTH(66)
  ) u_corr_total (
      .clk     (clk),
      .a       ({corr_sum[64], corr_sum}),
      .b       ({{25{link_reg[40]}}, link_reg}),
      .invert  (1'b0),
      .carry_in(1'b0),
      .sum     (corr_total)
  );

  tm_servo_add #(
      .WIDTH(51)
  ) u_rem_first (
      .clk     (clk),
      .a       ({{2{ns_diff_reg[32]}}, ns_diff_reg, t2_frac_reg}),
      .b       (corr_total[50:0]),
      .invert  (1'b1),
      .carry_in(1'b1),
      .sum     (rem_first)
  );

  tm_servo_add #(
      .WIDTH(50)
  ) u_sec_diff (
      .clk     (clk),
      .a       ({2'b00, t2_sec_reg}),
      .b       ({2'b00, origin_sec_reg}),
      .invert  (1'b1),
      .carry_in(1'b1),
      .sum     (sec_diff)
  );

  // the seconds take the normalization's carries afterwards, in their own add
  tm_servo_add #(
      .WIDTH(50)
  ) u_sec_total (
      .clk     (clk),
      .a       (sec_diff),
      .b       ({{46{carry_reg[3]}}, carry_reg}),
      .invert  (1'b0),
      .carry_in(1'b0),
      .sum     (sec_total)
  );

  wire [40:0] link = {{1{delay_reg[31]}}, delay_reg, 8'd0} + {{9{asym_reg[31]}}, asym_reg};
  wire [32:0] ns_diff = {1'b0, t2_ns_reg} - {1'b0, origin_ns_reg};
  wire corr_out = ($signed(
      corr_total
  ) >= $signed(
      SECOND
  )) || ($signed(
      corr_total
  ) <= -$signed(
      SECOND
  ));

  // one normalization step a cycle, at most six for any field values
  wire [34:0] rem_less = rem_ns_reg - SECOND_NS;
  wire [34:0] rem_more = rem_ns_reg + SECOND_NS;
  wire rem_low = rem_ns_reg[34];
  wire rem_high = !rem_less[34];

  // phase is the signed distance to the nearest whole second
  wire late_half = (rem_ns_reg >= HALF_SECOND_NS);
  wire sec_out = (sec_total[49:31] != {19{1'b0}}) && (sec_total[49:31] != {19{1'b1}});

  // each wide add takes the two cycles of its state
  wire settled = settle_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      settle_reg    <= 1'b0;
      last_port_reg <= 1'b0;
      range_reg     <= 1'b0;
    end else begin
      range_reg  <= 1'b0;
      settle_reg <= 1'b0;
      if (flush || !cfg_enable) begin
        state_reg <= ST_IDLE;
      end else begin
        case (state_reg)
          ST_IDLE: if (pick) state_reg <= ST_SUM;
          ST_SUM, ST_CORR, ST_SECONDS: begin
            settle_reg <= !settled;
            if (settled) state_reg <= state_reg + 4'd1;
          end
          ST_CHECK: begin
            settle_reg <= !settled;
            if (settled) begin
              state_reg <= corr_out ? ST_IDLE : ST_REM;
              range_reg <= corr_out;
            end
          end
          ST_REM:  state_reg <= ST_NORM;
          ST_NORM: if (!rem_low && !rem_high) state_reg <= ST_SECONDS;
          ST_PHASE: begin
            state_reg <= sec_out ? ST_IDLE : ST_OUT;
            range_reg <= sec_out;
          end
          ST_OUT:  if (m_ring_ready) state_reg <= ST_IDLE;
          default: state_reg <= ST_IDLE;
        endcase
      end
      if (pick) last_port_reg <= port;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      port_reg        <= port;
      seq_reg         <= s_seq[16*port+:16];
      t2_sec_reg      <= t2_pick[`TM_TIME_SEC];
      t2_ns_reg       <= t2_pick[`TM_TIME_NS];
      t2_frac_reg     <= t2_pick[`TM_TIME_FRAC];
      origin_sec_reg  <= s_origin_sec[48*port+:48];
      origin_ns_reg   <= s_origin_ns[32*port+:32];
      corr_sync_reg   <= s_corr_sync[64*port+:64];
      corr_follow_reg <= s_corr_follow[64*port+:64];
      delay_reg       <= pd_delay[32*port+:32];
      asym_reg        <= asym[32*port+:32];
    end
    case (state_reg)
      ST_SUM: begin
        link_reg    <= link;
        ns_diff_reg <= ns_diff;
      end
      ST_REM: begin
        rem_ns_reg   <= rem_first[50:16];
        rem_frac_reg <= rem_first[15:0];
        carry_reg    <= 4'd0;
      end
      ST_NORM: begin
        if (rem_low) begin
          rem_ns_reg <= rem_more;
          carry_reg  <= carry_reg - 4'd1;
        end else if (rem_high) begin
          rem_ns_reg <= rem_less;
          carry_reg  <= carry_reg + 4'd1;
        end
      end
      ST_PHASE: begin
        whole_reg <= late_half ? sec_total[32:0] + 33'd1 : sec_total[32:0];
        phase_reg <= {late_half ? rem_less[33:0] : rem_ns_reg[33:0], rem_frac_reg};
      end
      default: ;
    endcase
  end

  wire out_take = (state_reg == ST_OUT) && m_ring_ready && cfg_enable && !flush;

  assign m_ring_valid = (state_reg == ST_OUT) && cfg_enable && !flush;
  assign m_ring_port  = port_reg;
  assign m_ring_seq   = seq_reg;
  assign m_ring_whole = whole_reg;
  assign m_ring_phase = phase_reg;
  assign ev_sample_a  = out_take && !port_reg;
  assign ev_sample_b  = out_take && port_reg;
  assign ev_range     = range_reg;

  // ===========================================================================
  // PPS phase
  // ===========================================================================
  reg         pps_stage1_reg;
  reg         pps_stage2_reg;
  reg         pps_out_reg;
  reg         pps_late_reg;
  reg  [31:0] pps_ns_reg;
  reg  [15:0] pps_frac_reg;
  reg  [33:0] pps_wrapped_reg;
  reg  [33:0] pps_phase_ns_reg;

  wire        pps_take = pps_cap_valid && cfg_enable && cfg_pps_enable && !pps_old;

  always @(posedge clk) begin
    if (rst) begin
      pps_stage1_reg <= 1'b0;
      pps_stage2_reg <= 1'b0;
      pps_out_reg    <= 1'b0;
    end else begin
      pps_stage1_reg <= pps_take;
      pps_stage2_reg <= pps_stage1_reg && !flush;
      pps_out_reg    <= pps_stage2_reg && !flush;
    end
  end

  always @(posedge clk) begin
    if (pps_take) begin
      pps_ns_reg   <= pps_cap_fine[47:16];
      pps_frac_reg <= pps_cap_fine[15:0];
      pps_late_reg <= (pps_cap_fine[47:16] >= HALF_SECOND_NS[31:0]);
    end
    pps_wrapped_reg  <= {2'b00, pps_ns_reg} - (pps_late_reg ? SECOND_NS[33:0] : 34'd0);
    pps_phase_ns_reg <= pps_wrapped_reg - {{2{cfg_pps_delay[31]}}, cfg_pps_delay};
  end

  assign m_pps_valid   = pps_out_reg;
  assign m_pps_phase   = {pps_phase_ns_reg, pps_frac_reg};
  assign ev_sample_pps = pps_out_reg;

endmodule
