// =============================================================================
// sup_sweep_prop.sv : every node-table set visited within its period
// =============================================================================
`include "tm_defs.vh"

module sup_sweep_prop #(
    parameter PERIOD    = 24,
    parameter LATENCY   = 19,
    parameter GAP_RING  = 21,
    parameter GAP_LEARN = 15,
    parameter GAP_HOST  = 21,
    parameter GAP_WALK  = 21
) (
    input wire clk,
    input wire rst,

    input wire [`TM_MODE_W-1:0] cfg_mode,
    input wire [          47:0] cfg_own_mac,
    input wire                  cfg_tx_enable,
    input wire                  cfg_table_enable,
    input wire [          14:0] cfg_forget,
    input wire [          14:0] cfg_break,
    input wire [          15:0] now,

    input wire        rx_a_take,
    input wire        rx_a_own,
    input wire [47:0] rx_a_mac,
    input wire        rx_b_take,
    input wire        rx_b_own,
    input wire [47:0] rx_b_mac,
    input wire        learn_valid,
    input wire [47:0] learn_mac,
    input wire        host_read,
    input wire [ 7:0] host_index,
    input wire        walk_req,
    input wire [ 7:0] walk_index
);

  // ---------------------------------------------------------------------------
  // Sweep timer: a tick every PERIOD cycles, as SUP_SWEEP gives it
  // ---------------------------------------------------------------------------
  reg  [15:0] phase_reg;
  wire        sweep_tick = (phase_reg == PERIOD - 1);

  always @(posedge clk) begin
    if (rst || sweep_tick) phase_reg <= 16'd0;
    else phase_reg <= phase_reg + 16'd1;
  end

  tm_sup_table dut (
      .clk             (clk),
      .rst             (rst),
      .sweep_start     (1'b0),
      .cfg_mode        (cfg_mode),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_il_enable   (1'b1),
      .cfg_tx_enable   (cfg_tx_enable),
      .cfg_table_enable(cfg_table_enable),
      .cfg_forget      (cfg_forget),
      .cfg_break       (cfg_break),
      .now             (now),
      .sweep_tick      (sweep_tick),
      .rx_a_take       (rx_a_take),
      .rx_a_own        (rx_a_own),
      .rx_a_mac        (rx_a_mac),
      .rx_b_take       (rx_b_take),
      .rx_b_own        (rx_b_own),
      .rx_b_mac        (rx_b_mac),
      .learn_valid     (learn_valid),
      .learn_mac       (learn_mac),
      .host_read       (host_read),
      .host_index      (host_index),
      .node_latched    (),
      .node_valid      (),
      .node_proxy      (),
      .node_one_path   (),
      .node_mac        (),
      .node_seen_a     (),
      .node_seen_b     (),
      .walk_req        (walk_req),
      .walk_index      (walk_index),
      .walk_done       (),
      .walk_done_index (),
      .walk_proxy      (),
      .walk_mac        (),
      .init_done       (),
      .node_count      (),
      .own_one_path    (),
      .ev_node_full    (),
      .ev_learn_drop   (),
      .ev_ring_break   ()
  );

  // ---------------------------------------------------------------------------
  // Environment: request rates of the other requesters
  // ---------------------------------------------------------------------------
  // Supervision frames end at most once in 21 cycles on a port, interlink
  // frames once in 15, and host and walker reads come at most once in their
  // gaps. The walker holds its request until its read is done, three cycles
  // after the grant.
  reg [7:0] since_a_reg;
  reg [7:0] since_b_reg;
  reg [7:0] since_learn_reg;
  reg [7:0] since_host_reg;
  reg [7:0] since_walk_reg;
  reg       started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) begin
      since_a_reg     <= 8'hFF;
      since_b_reg     <= 8'hFF;
      since_learn_reg <= 8'hFF;
      since_host_reg  <= 8'hFF;
      since_walk_reg  <= 8'hFF;
    end else begin
      since_a_reg     <= rx_a_take ? 8'd1 : (since_a_reg == 8'hFF) ? 8'hFF : since_a_reg + 8'd1;
      since_b_reg     <= rx_b_take ? 8'd1 : (since_b_reg == 8'hFF) ? 8'hFF : since_b_reg + 8'd1;
      since_learn_reg <= learn_valid ? 8'd1 : (since_learn_reg == 8'hFF) ? 8'hFF : since_learn_reg + 8'd1;
      since_host_reg  <= host_read ? 8'd1 : (since_host_reg == 8'hFF) ? 8'hFF : since_host_reg + 8'd1;
      since_walk_reg  <= dut.grant_walk ? 8'd1 : (since_walk_reg == 8'hFF) ? 8'hFF : since_walk_reg + 8'd1;
    end
  end

  always @(*) begin
    if (!started_reg) assume (rst);
    else assume (!rst);
    if (rx_a_take) assume (since_a_reg >= GAP_RING);
    if (rx_b_take) assume (since_b_reg >= GAP_RING);
    if (learn_valid) assume (since_learn_reg >= GAP_LEARN);
    if (host_read) assume (since_host_reg >= GAP_HOST);
    if (walk_req) assume (since_walk_reg <= 3 || since_walk_reg >= GAP_WALK);
  end

  // ---------------------------------------------------------------------------
  // Reference: visits owed to ticks, the wait of the oldest, the next set
  // ---------------------------------------------------------------------------
  // Ticks in the initialization are dropped with the table's own requests.
  reg  [ 1:0] owed_reg;
  reg  [15:0] wait_reg;
  reg  [ 5:0] next_set_reg;

  wire        visit = dut.grant_sweep;

  always @(posedge clk) begin
    if (rst || dut.init_reg) begin
      owed_reg     <= 2'd0;
      wait_reg     <= 16'd0;
      next_set_reg <= 6'd0;
    end else begin
      owed_reg <= owed_reg + {1'b0, sweep_tick} - {1'b0, visit};
      if (visit || owed_reg == 2'd0) wait_reg <= 16'd0;
      else wait_reg <= wait_reg + 16'd1;
      if (visit) next_set_reg <= next_set_reg + 6'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (started_reg && !rst) begin
      // every tick gets its own visit, within LATENCY cycles and before the
      // next tick, and the visits take the sets in order
      assert (owed_reg <= 2'd1);
      if (visit) assert (owed_reg == 2'd1);
      assert (wait_reg < LATENCY);
      if (visit) assert (dut.sweep_set_reg == next_set_reg);
    end
  end

endmodule
