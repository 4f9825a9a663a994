// =============================================================================
// tm_phc.v : PTP hardware clock counter and time bus
// =============================================================================
`include "tm_defs.vh"

module tm_phc (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [          39:0] cfg_addend,
    input  wire                  set_valid,
    input  wire [          47:0] set_sec,
    input  wire [          31:0] set_ns,
    input  wire                  step_valid,
    input  wire [          31:0] step_sec,
    input  wire [          31:0] step_ns,
    output wire [`TM_TIME_W-1:0] time_bus,
    output wire [ `TM_RAW_W-1:0] raw_bus,

    // PPS output and its gate
    input  wire [ 1:0] cfg_clock_state,
    input  wire        cfg_pps_enable,
    input  wire [27:0] cfg_pps_width,
    output wire        pps_out,

    // capture inputs {pps_in, event_in[1], event_in[0]} and their FIFOs
    input  wire [             2:0] cap_in,
    input  wire [             2:0] cap_pop,
    output wire [         3*3-1:0] cap_count,
    output wire [3*`TM_TIME_W-1:0] cap_head,
    output wire [             2:0] ev_cap_overflow,

    // servo: addend and step while active, and the pps_in captures it samples
    input  wire                  srv_active,
    input  wire [          39:0] srv_addend,
    input  wire                  srv_step_valid,
    input  wire [          31:0] srv_step_sec,
    input  wire [          31:0] srv_step_ns,
    output wire                  pps_cap_valid,
    output wire [`TM_TIME_W-1:0] pps_cap_time
);

  localparam [32:0] NS_PER_SEC = 33'd1_000_000_000;
  localparam [32:0] NS_PER_TWO_SEC = 33'd2_000_000_000;
  localparam [1:0] STATE_LOCKED = 2'd1;
  localparam [1:0] STATE_HOLDOVER = 2'd2;

  // The counter is skewed: the fraction is one cycle ahead of the nanoseconds
  // and two ahead of the seconds, so that no stage carries across more than one
  // adder. The bus stage below realigns the three fields.

  // ---------------------------------------------------------------------------
  // Request staging
  // ---------------------------------------------------------------------------
  // The addend source is chosen one cycle ahead into a register, so the
  // fraction adder still sees a flop at its input and the counter path gains
  // no mux. A host addend write therefore applies one cycle later than the
  // register's own update.
  reg [39:0] addend_reg;

  always @(posedge clk) begin
    addend_reg <= srv_active ? srv_addend : cfg_addend;
  end

  // host and servo requests, each only while it owns the clock
  wire        host_set = set_valid && !srv_active;
  wire        host_step = step_valid && !srv_active;
  wire        servo_step = srv_step_valid && srv_active;
  wire        step_take = (host_step || servo_step) && !host_set;
  wire [31:0] step_sec_sel = ({32{host_step}} & step_sec) | ({32{servo_step}} & srv_step_sec);
  wire [ 7:0] addend_ns = addend_reg[39:32];
  wire [31:0] addend_frac = addend_reg[31:0];

  // The host and servo increments are formed separately, each also less one
  // and two seconds, and srv_active picks one at the end. The addend less the
  // seconds comes from the register alone, so a step operand passes a single
  // adder. Synthesis can merge the two owners' adders again behind an operand
  // select, which the path can afford once the seconds are taken out early.
  wire [31:0] host_step_ns = (step_valid && !set_valid) ? step_ns : 32'd0;
  wire [31:0] servo_step_ns = srv_step_valid ? srv_step_ns : 32'd0;

  // addend less one and two seconds
  wire [32:0] addend_base = {25'd0, addend_ns};
  wire [32:0] addend_m1 = addend_base - NS_PER_SEC;
  wire [32:0] addend_m2 = addend_base - NS_PER_TWO_SEC;

  // increments of each owner
  wire [31:0] host_add = {24'd0, addend_ns} + host_step_ns;
  wire [31:0] servo_add = {24'd0, addend_ns} + servo_step_ns;
  wire [32:0] host_add_m1 = addend_m1 + {1'b0, host_step_ns};
  wire [32:0] host_add_m2 = addend_m2 + {1'b0, host_step_ns};
  wire [32:0] servo_add_m1 = addend_m1 + {1'b0, servo_step_ns};
  wire [32:0] servo_add_m2 = addend_m2 + {1'b0, servo_step_ns};

  // owner select
  wire [31:0] ns_add_next = srv_active ? servo_add : host_add;
  wire [32:0] ns_add_m1_next = srv_active ? servo_add_m1 : host_add_m1;
  wire [32:0] ns_add_m2_next = srv_active ? servo_add_m2 : host_add_m2;

  reg  [31:0] ns_add_reg;
  reg  [32:0] ns_add_m1_reg;
  reg  [32:0] ns_add_m2_reg;
  reg  [ 7:0] raw_add_reg;
  reg  [47:0] sec_step_d1_reg;
  reg         step_d1_reg;
  reg         step_d2_reg;
  reg         set_d1_reg;
  reg         set_d2_reg;
  reg  [31:0] set_ns_d1_reg;
  reg  [47:0] set_sec_d1_reg;
  reg  [47:0] set_sec_d2_reg;

  always @(posedge clk) begin
    if (rst) begin
      ns_add_reg      <= 32'd0;
      ns_add_m1_reg   <= 33'd0 - NS_PER_SEC;
      ns_add_m2_reg   <= 33'd0 - NS_PER_TWO_SEC;
      raw_add_reg     <= 8'd0;
      sec_step_d1_reg <= 48'd0;
      step_d1_reg     <= 1'b0;
      step_d2_reg     <= 1'b0;
      set_d1_reg      <= 1'b0;
      set_d2_reg      <= 1'b0;
      set_ns_d1_reg   <= 32'd0;
      set_sec_d1_reg  <= 48'd0;
      set_sec_d2_reg  <= 48'd0;
    end else begin
      ns_add_reg <= ns_add_next;
      ns_add_m1_reg <= ns_add_m1_next;
      ns_add_m2_reg <= ns_add_m2_next;
      raw_add_reg <= addend_ns;
      sec_step_d1_reg <= step_take ? {{16{step_sec_sel[31]}}, step_sec_sel} : 48'd0;
      step_d1_reg <= step_take;
      step_d2_reg <= step_d1_reg;
      set_d1_reg <= host_set;
      set_d2_reg <= set_d1_reg;
      set_ns_d1_reg <= set_ns;
      set_sec_d1_reg <= set_sec;
      set_sec_d2_reg <= set_sec_d1_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Fraction stage
  // ---------------------------------------------------------------------------
  reg  [31:0] frac_reg;
  reg         carry_reg;
  reg  [31:0] raw_frac_reg;
  reg         raw_carry_reg;

  wire [32:0] frac_sum = {1'b0, frac_reg} + {1'b0, addend_frac};
  wire [32:0] raw_frac_sum = {1'b0, raw_frac_reg} + {1'b0, addend_frac};

  always @(posedge clk) begin
    if (rst) begin
      frac_reg      <= 32'd0;
      carry_reg     <= 1'b0;
      raw_frac_reg  <= 32'd0;
      raw_carry_reg <= 1'b0;
    end else begin
      frac_reg      <= host_set ? 32'd0 : frac_sum[31:0];
      carry_reg     <= host_set ? 1'b0 : frac_sum[32];
      raw_frac_reg  <= raw_frac_sum[31:0];
      raw_carry_reg <= raw_frac_sum[32];
    end
  end

  // ---------------------------------------------------------------------------
  // Nanosecond stage
  // ---------------------------------------------------------------------------
  reg  [31:0] ns_reg;
  reg  [ 1:0] wraps_reg;
  reg  [47:0] raw_ns_reg;

  wire [31:0] ns_sum0 = ns_reg + ns_add_reg + {31'd0, carry_reg};
  wire [32:0] ns_sum1 = {1'b0, ns_reg} + ns_add_m1_reg + {32'd0, carry_reg};
  wire [32:0] ns_sum2 = {1'b0, ns_reg} + ns_add_m2_reg + {32'd0, carry_reg};

  reg  [31:0] ns_next;
  reg  [ 1:0] wraps_next;

  always @(*) begin
    if (!ns_sum2[32]) begin
      ns_next    = ns_sum2[31:0];
      wraps_next = 2'd2;
    end else if (!ns_sum1[32]) begin
      ns_next    = ns_sum1[31:0];
      wraps_next = 2'd1;
    end else begin
      ns_next    = ns_sum0[31:0];
      wraps_next = 2'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ns_reg     <= 32'd0;
      wraps_reg  <= 2'd0;
      raw_ns_reg <= 48'd0;
    end else begin
      ns_reg     <= set_d1_reg ? set_ns_d1_reg : ns_next;
      wraps_reg  <= set_d1_reg ? 2'd0 : wraps_next;
      raw_ns_reg <= raw_ns_reg + {40'd0, raw_add_reg} + {47'd0, raw_carry_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage
  // ---------------------------------------------------------------------------
  reg [47:0] sec_reg;

  // A step's seconds are added to a copy of the seconds one cycle ahead, so
  // the loop itself only adds the second wraps (0 to 2 a cycle, up to 4 in a
  // step cycle). The full 48-bit add of the step has a cycle of its own and
  // the loop keeps the short carry of an increment, which is the block's
  // thinnest path. The copy is right only when neither a set nor another step
  // reaches the stage in the cycle before the step, so requests must come at
  // least two cycles apart, which the checker asserts.
  reg  [47:0] sec_base_reg;
  reg  [ 1:0] wraps_prev_reg;

  wire [24:0] base_lo_sum = {1'b0, sec_reg[23:0]} + {1'b0, sec_step_d1_reg[23:0]};
  wire [23:0] base_hi_sum0 = sec_reg[47:24] + sec_step_d1_reg[47:24];
  wire [23:0] base_hi_sum1 = sec_reg[47:24] + sec_step_d1_reg[47:24] + 24'd1;
  wire [47:0] base_next = {base_lo_sum[24] ? base_hi_sum1 : base_hi_sum0, base_lo_sum[23:0]};

  always @(posedge clk) begin
    if (rst) begin
      sec_base_reg   <= 48'd0;
      wraps_prev_reg <= 2'd0;
    end else begin
      sec_base_reg   <= base_next;
      wraps_prev_reg <= wraps_reg;
    end
  end

  wire [47:0] sec_from = step_d2_reg ? sec_base_reg : sec_reg;
  wire [ 2:0] sec_inc = {1'b0, wraps_reg} + (step_d2_reg ? {1'b0, wraps_prev_reg} : 3'd0);

  always @(posedge clk) begin
    if (rst) begin
      sec_reg <= 48'd0;
    end else begin
      sec_reg <= set_d2_reg ? set_sec_d2_reg : sec_from + {45'd0, sec_inc};
    end
  end

  // ---------------------------------------------------------------------------
  // Field alignment and published buses
  // ---------------------------------------------------------------------------
  reg [15:0] frac_d1_reg;
  reg [15:0] frac_d2_reg;
  reg [31:0] ns_d1_reg;
  reg [15:0] raw_frac_d1_reg;
  reg [15:0] raw_frac_d2_reg;
  reg [47:0] raw_ns_d1_reg;
  reg [`TM_TIME_W-1:0] time_reg;
  reg [`TM_RAW_W-1:0] raw_reg;

  always @(posedge clk) begin
    if (rst) begin
      frac_d1_reg     <= 16'd0;
      frac_d2_reg     <= 16'd0;
      ns_d1_reg       <= 32'd0;
      raw_frac_d1_reg <= 16'd0;
      raw_frac_d2_reg <= 16'd0;
      raw_ns_d1_reg   <= 48'd0;
      time_reg        <= {`TM_TIME_W{1'b0}};
      raw_reg         <= {`TM_RAW_W{1'b0}};
    end else begin
      frac_d1_reg     <= frac_reg[31:16];
      frac_d2_reg     <= frac_d1_reg;
      ns_d1_reg       <= ns_reg;
      raw_frac_d1_reg <= raw_frac_reg[31:16];
      raw_frac_d2_reg <= raw_frac_d1_reg;
      raw_ns_d1_reg   <= raw_ns_reg;
      time_reg        <= {sec_reg, ns_d1_reg, frac_d2_reg};
      raw_reg         <= {raw_ns_d1_reg, raw_frac_d2_reg};
    end
  end

  assign time_bus = time_reg;
  assign raw_bus  = raw_reg;

  // ---------------------------------------------------------------------------
  // PPS output
  // ---------------------------------------------------------------------------
  // A second reached by counting is known at the nanosecond stage, three
  // cycles before the bus shows it. The tick is delayed two cycles so the
  // output register rises in the cycle the bus shows the new second.
  reg tick_reg;
  reg tick_d1_reg;
  reg pps_reg;
  reg [27:0] pps_left_reg;

  wire tick_next = (wraps_next != 2'd0) & ~step_d1_reg & ~set_d1_reg;
  wire       pps_gate = cfg_pps_enable &
      ((cfg_clock_state == STATE_LOCKED) | (cfg_clock_state == STATE_HOLDOVER));
  wire pps_start = tick_d1_reg & pps_gate & (cfg_pps_width != 28'd0);

  always @(posedge clk) begin
    if (rst) begin
      tick_reg     <= 1'b0;
      tick_d1_reg  <= 1'b0;
      pps_reg      <= 1'b0;
      pps_left_reg <= 28'd0;
    end else begin
      tick_reg    <= tick_next;
      tick_d1_reg <= tick_reg;
      if (pps_start) begin
        pps_reg      <= 1'b1;
        pps_left_reg <= cfg_pps_width - 28'd1;
      end else if (pps_reg) begin
        if (pps_left_reg == 28'd0) pps_reg <= 1'b0;
        else pps_left_reg <= pps_left_reg - 28'd1;
      end
    end
  end

  assign pps_out = pps_reg;

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  tm_phc_capture u_capture (
      .clk            (clk),
      .rst            (rst),
      .cap_in         (cap_in),
      .time_bus       (time_reg),
      .cap_pop        (cap_pop),
      .cap_count      (cap_count),
      .cap_head       (cap_head),
      .ev_cap_overflow(ev_cap_overflow),
      .pps_cap_valid  (pps_cap_valid),
      .pps_cap_time   (pps_cap_time)
  );

endmodule
