// =============================================================================
// phc_pps_prop.sv : PPS edges at counted seconds only
// =============================================================================
`include "tm_defs.vh"

module phc_pps_prop (
    input wire clk,
    input wire rst,

    input wire [39:0] cfg_addend,
    input wire        set_valid,
    input wire [47:0] set_sec,
    input wire [31:0] set_ns,
    input wire        step_valid,
    input wire [31:0] step_sec,
    input wire [31:0] step_ns,
    input wire [ 1:0] cfg_clock_state,
    input wire        cfg_pps_enable,
    input wire [27:0] cfg_pps_width
);

  localparam [31:0] NS_PER_SEC = 32'd1_000_000_000;

  wire [`TM_TIME_W-1:0] time_bus;
  wire                  pps_out;

  tm_phc dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_addend     (cfg_addend),
      .set_valid      (set_valid),
      .set_sec        (set_sec),
      .set_ns         (set_ns),
      .step_valid     (step_valid),
      .step_sec       (step_sec),
      .step_ns        (step_ns),
      .time_bus       (time_bus),
      .raw_bus        (),
      .cfg_clock_state(cfg_clock_state),
      .cfg_pps_enable (cfg_pps_enable),
      .cfg_pps_width  (cfg_pps_width),
      .pps_out        (pps_out),
      .cap_in         (3'd0),
      .cap_pop        (3'd0),
      .cap_count      (),
      .cap_head       (),
      .ev_cap_overflow(),
      .srv_active     (1'b0),
      .srv_addend     (40'd0),
      .srv_step_valid (1'b0),
      .srv_step_sec   (32'd0),
      .srv_step_ns    (32'd0),
      .pps_cap_valid  (),
      .pps_cap_time   ()
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, set and step values as the registers take them
  // ---------------------------------------------------------------------------
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg)
      assume (rst);
      else assume (!rst);
    assume (set_ns < NS_PER_SEC);
    assume (step_ns < NS_PER_SEC);
  end

  // ---------------------------------------------------------------------------
  // Reference: a second reached by counting, and the pulse it starts
  // ---------------------------------------------------------------------------
  // A set or step takes effect on the bus four cycles after its request, and
  // the gate of cycle c - 1 decides an edge in cycle c.
  reg [3:0] jump_reg;
  reg [47:0] sec_prev_reg;
  reg armed_reg;
  reg gate_prev_reg;
  reg [27:0] width_prev_reg;
  reg pulse_reg;
  reg [27:0] left_reg;
  reg pps_prev_reg;

  wire [47:0] sec = time_bus[`TM_TIME_SEC];
  wire counted = armed_reg && (sec != sec_prev_reg) && !jump_reg[3];
  wire start = counted && gate_prev_reg;
  wire pulse = start || (pulse_reg && left_reg != 28'd0);
  wire gate = cfg_pps_enable && (cfg_clock_state == 2'd1 || cfg_clock_state == 2'd2) && (cfg_pps_width != 28'd0);

  always @(posedge clk) begin
    sec_prev_reg   <= sec;
    gate_prev_reg  <= gate;
    width_prev_reg <= cfg_pps_width;
    pps_prev_reg   <= pps_out;
    if (rst) begin
      jump_reg  <= 4'd0;
      armed_reg <= 1'b0;
      pulse_reg <= 1'b0;
      left_reg  <= 28'd0;
    end else begin
      jump_reg  <= {jump_reg[2:0], set_valid || step_valid};
      armed_reg <= 1'b1;
      pulse_reg <= pulse;
      if (start) left_reg <= width_prev_reg - 28'd1;
      else if (pulse) left_reg <= left_reg - 28'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire rose = pps_out && !pps_prev_reg;
  always @(posedge clk) begin
    if (armed_reg && !rst) begin
      // an edge only at a second reached by counting with the gate open
      if (rose) assert (start);

      // every such second raises the pulse, or restarts one in progress
      if (start) assert (pps_out);

      // the pulse lasts PPS_WIDTH cycles from its last start
      assert (pps_out == pulse);
    end
  end

endmodule
