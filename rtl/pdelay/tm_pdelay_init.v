// =============================================================================
// tm_pdelay_init.v : peer-delay initiator, exchange state and events
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_init #(
    parameter [15:0] PORT_NUMBER = 16'd1
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 cfg_enable,
    input  wire [         31:0] cfg_interval,
    input  wire [          7:0] cfg_loss_limit,
    input  wire [         63:0] cfg_clock_id,
    input  wire                 cfg_restart,
    // received responses
    input  wire                 rx_valid,
    input  wire [          3:0] rx_type,
    input  wire                 rx_two_step,
    input  wire [         63:0] rx_corr,
    input  wire [         15:0] rx_seq,
    input  wire [         47:0] rx_stamp_sec,
    input  wire [         31:0] rx_stamp_ns,
    input  wire [         79:0] rx_requester,
    input  wire [`TM_RAW_W-1:0] rx_raw,
    // egress report
    input  wire                 ts_valid,
    input  wire [          7:0] ts_tag,
    input  wire [`TM_RAW_W-1:0] ts_raw,
    // frame builder
    output wire                 tx_go,
    output wire [         15:0] tx_seq,
    input  wire                 tx_ack,
    // arithmetic
    input  wire                 math_busy,
    output wire                 math_start,
    output wire                 math_enter,
    output wire                 math_discard,
    output wire                 math_restart,
    output wire                 ex_two_step,
    output wire [         63:0] ex_t1,
    output wire [         63:0] ex_t4,
    output wire [         63:0] ex_resp_corr,
    output wire [         63:0] ex_follow_corr,
    output wire [         47:0] ex_t2_sec,
    output wire [         31:0] ex_t2_ns,
    output wire [         47:0] ex_t3_sec,
    output wire [         31:0] ex_t3_ns,
    // events
    output wire                 ev_lost,
    output wire                 ev_double,
    output wire                 ev_restart
);

  // ---------------------------------------------------------------------------
  // Request timer
  // ---------------------------------------------------------------------------
  reg         enable_reg;
  reg  [31:0] timer_reg;
  reg         due_reg;
  reg  [15:0] next_seq_reg;

  wire        enable_rise = cfg_enable && !enable_reg;
  wire [31:0] timer_next = timer_reg + 32'd1;
  wire        timer_end = cfg_enable && !enable_rise && (timer_next >= cfg_interval);

  assign tx_seq = next_seq_reg;

  // ---------------------------------------------------------------------------
  // Exchange state
  // ---------------------------------------------------------------------------
  reg open_reg;
  reg [15:0] seq_reg;
  reg t1_valid_reg;
  reg resp_seen_reg;
  reg follow_seen_reg;
  reg double_reg;
  reg started_reg;
  reg two_step_reg;
  reg [63:0] t1_reg;
  reg [63:0] t4_reg;
  reg [63:0] resp_corr_reg;
  reg [63:0] follow_corr_reg;
  reg [47:0] t2_sec_reg;
  reg [31:0] t2_ns_reg;
  reg [47:0] t3_sec_reg;
  reg [31:0] t3_ns_reg;
  reg [7:0] failures_reg;

  wire ours = open_reg && (rx_seq == seq_reg) && (rx_requester == {cfg_clock_id, PORT_NUMBER});
  wire response = rx_valid && ours && (rx_type == `TM_PTP_PDELAY_RESP);
  wire follow = rx_valid && ours && (rx_type == `TM_PTP_PDELAY_FU);
  wire second = (response && resp_seen_reg) || (follow && follow_seen_reg);
  wire report = ts_valid && open_reg && !t1_valid_reg && (ts_tag == {1'b0, seq_reg[6:0]});

  wire        complete = open_reg && t1_valid_reg && resp_seen_reg &&
                         (!two_step_reg || follow_seen_reg) && !double_reg;

  // The arithmetic starts once the exchange is complete, and the next request
  // waits for it, so that its samples are ready to enter when it leaves.
  wire start_due = complete && !started_reg;
  assign tx_go = due_reg && cfg_enable && !math_busy && !start_due;

  // A restart pulse in the cycle of a request discards the exchange before it
  // and keeps the one the request opens.
  wire judge = tx_ack && open_reg && !cfg_restart;
  wire failed = judge && !complete;
  wire loss_restart = failed && (cfg_loss_limit != 8'd0) && (failures_reg + 8'd1 >= cfg_loss_limit);
  wire restart = enable_rise || cfg_restart || loss_restart;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg      <= 1'b0;
      timer_reg       <= 32'd0;
      due_reg         <= 1'b0;
      next_seq_reg    <= 16'd0;
      open_reg        <= 1'b0;
      seq_reg         <= 16'd0;
      t1_valid_reg    <= 1'b0;
      resp_seen_reg   <= 1'b0;
      follow_seen_reg <= 1'b0;
      double_reg      <= 1'b0;
      started_reg     <= 1'b0;
      failures_reg    <= 8'd0;
    end else begin
      enable_reg <= cfg_enable;

      // timer
      if (!cfg_enable || enable_rise || timer_end) timer_reg <= 32'd0;
      else timer_reg <= timer_next;
      if (!cfg_enable || enable_rise) due_reg <= 1'b0;
      else if (timer_end) due_reg <= 1'b1;
      else if (tx_ack) due_reg <= 1'b0;

      // responses
      if (response && !resp_seen_reg) resp_seen_reg <= 1'b1;
      if (follow && !follow_seen_reg) follow_seen_reg <= 1'b1;
      if (second) double_reg <= 1'b1;
      if (report) t1_valid_reg <= 1'b1;
      if (math_start) started_reg <= 1'b1;

      // request sent: judge the exchange before it, open a new one
      if (judge) begin
        if (failed) failures_reg <= loss_restart ? 8'd0 : failures_reg + 8'd1;
        else failures_reg <= 8'd0;
      end
      if (tx_ack) begin
        seq_reg         <= next_seq_reg;
        next_seq_reg    <= next_seq_reg + 16'd1;
        t1_valid_reg    <= 1'b0;
        resp_seen_reg   <= 1'b0;
        follow_seen_reg <= 1'b0;
        double_reg      <= 1'b0;
        started_reg     <= 1'b0;
      end

      // restart and disable end the open exchange
      if (enable_rise || cfg_restart) failures_reg <= 8'd0;
      if (tx_ack) open_reg <= 1'b1;
      else if (!cfg_enable || cfg_restart) open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (report) t1_reg <= ts_raw;
    if (response && !resp_seen_reg) begin
      two_step_reg  <= rx_two_step;
      t4_reg        <= rx_raw;
      resp_corr_reg <= rx_corr;
      t2_sec_reg    <= rx_stamp_sec;
      t2_ns_reg     <= rx_stamp_ns;
    end
    if (follow && !follow_seen_reg) begin
      follow_corr_reg <= rx_corr;
      t3_sec_reg      <= rx_stamp_sec;
      t3_ns_reg       <= rx_stamp_ns;
    end
  end

  assign math_start     = start_due && !math_busy && cfg_enable && !cfg_restart;
  assign math_enter     = judge && complete;
  assign math_discard   = !cfg_enable;
  assign math_restart   = restart;
  assign ex_two_step    = two_step_reg;
  assign ex_t1          = t1_reg;
  assign ex_t4          = t4_reg;
  assign ex_resp_corr   = resp_corr_reg;
  assign ex_follow_corr = follow_corr_reg;
  assign ex_t2_sec      = t2_sec_reg;
  assign ex_t2_ns       = t2_ns_reg;
  assign ex_t3_sec      = t3_sec_reg;
  assign ex_t3_ns       = t3_ns_reg;

  assign ev_lost        = failed && !double_reg;
  assign ev_double      = second && !double_reg;
  assign ev_restart     = restart;

endmodule
