// =============================================================================
// tm_phc_capture.v : event and PPS input timestamp FIFOs
// =============================================================================
`include "tm_defs.vh"

module tm_phc_capture (
    input wire clk,
    input wire rst,

    // asynchronous inputs {pps_in, event_in[1], event_in[0]}
    input wire [2:0] cap_in,

    // PTP time of the current cycle
    input wire [`TM_TIME_W-1:0] time_bus,

    // per input i: pop, entries and head entry
    input  wire [             2:0] cap_pop,
    output wire [         3*3-1:0] cap_count,
    output wire [3*`TM_TIME_W-1:0] cap_head,
    output wire [             2:0] ev_cap_overflow,

    // the pps_in capture entering its FIFO, with its time
    output wire                  pps_cap_valid,
    output wire [`TM_TIME_W-1:0] pps_cap_time
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam INPUTS = 3;
  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // ===========================================================================
  // Synchronizer and edge detect
  // ===========================================================================
  wire [INPUTS-1:0] level;
  reg  [INPUTS-1:0] level_prev_reg;
  reg  [       1:0] warm_reg;

  tm_sync_2ff #(
      .WIDTH(INPUTS)
  ) u_sync (
      .clk(clk),
      .rst(rst),
      .d  (cap_in),
      .q  (level)
  );

  // The synchronizer reads zero for two cycles after reset, so an input held
  // high through reset would look like an edge. Edges are ignored until the
  // synchronizer and the previous-level register hold real samples.
  wire              warm = (warm_reg == 2'd3);
  wire [INPUTS-1:0] rise = level & ~level_prev_reg & {INPUTS{warm}};

  always @(posedge clk) begin
    if (rst) begin
      level_prev_reg <= {INPUTS{1'b0}};
      warm_reg       <= 2'd0;
    end else begin
      level_prev_reg <= level;
      if (!warm) warm_reg <= warm_reg + 2'd1;
    end
  end

  // The edge is seen one cycle after the clock edge that first sampled the
  // input high, and takes the time of the cycle that edge opened.
  reg [`TM_TIME_W-1:0] time_d1_reg;

  always @(posedge clk) begin
    if (rst) time_d1_reg <= {`TM_TIME_W{1'b0}};
    else time_d1_reg <= time_bus;
  end

  // ===========================================================================
  // FIFOs
  // ===========================================================================
  genvar i;
  generate
    for (i = 0; i < INPUTS; i = i + 1) begin : g_input
      reg  [`TM_TIME_W-1:0] mem_reg                                           [0:DEPTH-1];
      reg  [     PTR_W-1:0] wr_ptr_reg;
      reg  [     PTR_W-1:0] rd_ptr_reg;
      reg  [   COUNT_W-1:0] count_reg;
      reg                   overflow_reg;

      // a pop in the same cycle makes room for the capture
      wire                  pop = cap_pop[i] & (count_reg != {COUNT_W{1'b0}});
      wire                  push = rise[i] & ((count_reg != FULL) | pop);
      wire                  lost = rise[i] & ~push;

      always @(posedge clk) begin
        if (push) mem_reg[wr_ptr_reg] <= time_d1_reg;
      end

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg   <= {PTR_W{1'b0}};
          rd_ptr_reg   <= {PTR_W{1'b0}};
          count_reg    <= {COUNT_W{1'b0}};
          overflow_reg <= 1'b0;
        end else begin
          if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
          if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
          count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
          overflow_reg <= lost;
        end
      end

      assign cap_count[COUNT_W*i+:COUNT_W]      = count_reg;
      assign cap_head[`TM_TIME_W*i+:`TM_TIME_W] = mem_reg[rd_ptr_reg];
      assign ev_cap_overflow[i]                 = overflow_reg;
    end
  endgenerate

  // the pps_in capture as it enters its FIFO
  assign pps_cap_valid = g_input[2].push;
  assign pps_cap_time  = time_d1_reg;

endmodule
