// =============================================================================
// tm_servo_round.v : round collection and PPS sample age
// =============================================================================
`include "tm_defs.vh"

module tm_servo_round (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire        cfg_enable_a,
    input wire        cfg_enable_b,
    input wire        cfg_enable_pps,
    input wire [31:0] cfg_round_wait,
    input wire [31:0] cfg_pps_age,
    input wire        flush,

    // samples
    input  wire        s_ring_valid,
    output wire        s_ring_ready,
    input  wire        s_ring_port,
    input  wire [15:0] s_ring_seq,
    input  wire [32:0] s_ring_whole,
    input  wire [49:0] s_ring_phase,
    input  wire        s_pps_valid,
    input  wire [49:0] s_pps_phase,

    // closed rounds in close order, each handed over while the vote is idle
    input  wire        vote_ready,
    output wire        m_close,
    output wire        m_stale,
    output wire [ 2:0] m_part,
    output wire [32:0] m_whole_a,
    output wire [49:0] m_phase_a,
    output wire [32:0] m_whole_b,
    output wire [49:0] m_phase_b,
    output wire [49:0] m_phase_pps
);

  // ===========================================================================
  // PPS sample and its age
  // ===========================================================================
  reg         pps_valid_reg;
  reg  [31:0] pps_age_reg;
  reg  [49:0] pps_phase_reg;

  wire        pps_fresh = cfg_enable_pps && pps_valid_reg && (pps_age_reg <= cfg_pps_age);

  always @(posedge clk) begin
    if (rst) begin
      pps_valid_reg <= 1'b0;
      pps_age_reg   <= 32'd0;
    end else if (flush || !cfg_enable) begin
      pps_valid_reg <= 1'b0;
      pps_age_reg   <= 32'd0;
    end else if (s_pps_valid) begin
      pps_valid_reg <= 1'b1;
      pps_age_reg   <= 32'd0;
    end else if (pps_age_reg != 32'hFFFF_FFFF) begin
      pps_age_reg <= pps_age_reg + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (s_pps_valid) pps_phase_reg <= s_pps_phase;
  end

  // ===========================================================================
  // Open round
  // ===========================================================================
  reg         open_reg;
  reg  [15:0] open_seq_reg;
  reg  [31:0] wait_reg;
  reg         have_a_reg;
  reg         have_b_reg;
  reg  [32:0] whole_a_reg;
  reg  [49:0] phase_a_reg;
  reg  [32:0] whole_b_reg;
  reg  [49:0] phase_b_reg;
  reg         pps_due_reg;

  wire        room;

  wire        ready = room && cfg_enable && !flush;
  wire        ring_off = !cfg_enable_a && !cfg_enable_b;
  wire        timeout = open_reg && (wait_reg >= cfg_round_wait);

  // A sample is taken only while the queue has room for a round, so a sample
  // that closes the open round never waits inside this block.
  wire        take = s_ring_valid && ready;
  wire        same_round = open_reg && (s_ring_seq == open_seq_reg);
  wire        other_here = s_ring_port ? have_a_reg : have_b_reg;
  wire        completes = take && same_round && other_here;
  wire        displaces = take && open_reg && !same_round;
  wire        opens = take && (!open_reg || displaces);

  // a round whose other ring port is not enabled closes in the cycle after it opens
  wire        full = open_reg && (have_a_reg || !cfg_enable_a) && (have_b_reg || !cfg_enable_b);

  wire        close_ring = ready && (completes || displaces || timeout || full);
  wire        close_pps = ready && ring_off && pps_due_reg && !open_reg;
  wire        close = close_ring || close_pps;

  // closing contents: the open round, with the completing sample added
  wire        add_a = completes && !s_ring_port;
  wire        add_b = completes && s_ring_port;
  wire        part_a = close_pps ? 1'b0 : (have_a_reg || add_a);
  wire        part_b = close_pps ? 1'b0 : (have_b_reg || add_b);
  wire        part_pps = close_pps || pps_fresh;

  always @(posedge clk) begin
    if (rst) begin
      open_reg    <= 1'b0;
      wait_reg    <= 32'd0;
      have_a_reg  <= 1'b0;
      have_b_reg  <= 1'b0;
      pps_due_reg <= 1'b0;
    end else if (flush || !cfg_enable) begin
      open_reg    <= 1'b0;
      have_a_reg  <= 1'b0;
      have_b_reg  <= 1'b0;
      pps_due_reg <= 1'b0;
    end else begin
      if (s_pps_valid && ring_off) pps_due_reg <= 1'b1;
      else if (close_pps) pps_due_reg <= 1'b0;

      if (wait_reg != 32'hFFFF_FFFF) wait_reg <= wait_reg + 32'd1;

      if (opens) begin
        open_reg   <= 1'b1;
        wait_reg   <= 32'd1;
        have_a_reg <= !s_ring_port;
        have_b_reg <= s_ring_port;
      end else if (close_ring) begin
        open_reg   <= 1'b0;
        have_a_reg <= 1'b0;
        have_b_reg <= 1'b0;
      end else if (take) begin
        have_a_reg <= have_a_reg || !s_ring_port;
        have_b_reg <= have_b_reg || s_ring_port;
      end
    end
  end

  // a port's first sample of the round is kept, a repeat of it is ignored
  wire keep_a = take && !s_ring_port && (opens || !have_a_reg);
  wire keep_b = take && s_ring_port && (opens || !have_b_reg);

  always @(posedge clk) begin
    if (opens) open_seq_reg <= s_ring_seq;
    if (keep_a) begin
      whole_a_reg <= s_ring_whole;
      phase_a_reg <= s_ring_phase;
    end
    if (keep_b) begin
      whole_b_reg <= s_ring_whole;
      phase_b_reg <= s_ring_phase;
    end
  end

  // ===========================================================================
  // Closed rounds
  // ===========================================================================
  // Rounds can close faster than the servo takes them, so they queue here in
  // close order. The queue shifts toward entry 0, which the vote reads. A
  // round held across a disable is marked stale, and a step empties the queue
  // because its rounds were sampled before the step.
  localparam DEPTH = 4;
  localparam ROUND_W = 3 + 33 + 50 + 33 + 50 + 50;

  reg  [ROUND_W-1:0] queue_reg[0:DEPTH-1];
  reg  [  DEPTH-1:0] queue_valid_reg;
  reg  [  DEPTH-1:0] queue_stale_reg;

  wire [ROUND_W-1:0] closing = {
    part_pps,
    part_b,
    part_a,
    add_a ? s_ring_whole : whole_a_reg,
    add_a ? s_ring_phase : phase_a_reg,
    add_b ? s_ring_whole : whole_b_reg,
    add_b ? s_ring_phase : phase_b_reg,
    pps_phase_reg
  };

  wire pop = queue_valid_reg[0] && vote_ready;

  assign room = !queue_valid_reg[DEPTH-1];

  // each entry's neighbours, entry 0 seeing a valid one below it
  wire [DEPTH-1:0] valid_above = {1'b0, queue_valid_reg[DEPTH-1:1]};
  wire [DEPTH-1:0] valid_below = {queue_valid_reg[DEPTH-2:0], 1'b1};
  wire [DEPTH-1:0] stale_above = {1'b0, queue_stale_reg[DEPTH-1:1]};

  // after a pop the entries move down one and a close goes above the last
  wire [DEPTH-1:0] shift_in = pop ? valid_above : {DEPTH{1'b0}};
  wire [DEPTH-1:0] close_here = pop ? (queue_valid_reg & ~valid_above) : (~queue_valid_reg & valid_below);
  wire [DEPTH-1:0] keep = pop ? {DEPTH{1'b0}} : queue_valid_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      queue_valid_reg <= {DEPTH{1'b0}};
      queue_stale_reg <= {DEPTH{1'b0}};
    end else begin
      queue_valid_reg <= shift_in | keep | (close_here & {DEPTH{close}});
      queue_stale_reg <= ((shift_in & stale_above) | (keep & queue_stale_reg)) | {DEPTH{!cfg_enable}};
    end
  end

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire [ROUND_W-1:0] above;

      if (e == DEPTH - 1) begin : g_last
        assign above = closing;
      end else begin : g_inner
        assign above = queue_reg[e+1];
      end

      always @(posedge clk) begin
        if (shift_in[e]) queue_reg[e] <= above;
        else if (close_here[e]) queue_reg[e] <= closing;
      end
    end
  endgenerate

  assign s_ring_ready = take;
  assign m_close      = pop;
  assign m_stale      = queue_stale_reg[0];
  assign {m_part, m_whole_a, m_phase_a, m_whole_b, m_phase_b, m_phase_pps} = queue_reg[0];

endmodule
