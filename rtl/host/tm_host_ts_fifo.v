// =============================================================================
// tm_host_ts_fifo.v : transmit timestamp FIFO for host frames
// =============================================================================
`include "tm_defs.vh"

module tm_host_ts_fifo (
    input wire clk,
    input wire rst,

    // egress timestamps of ring ports A and B, {request, tag}
    input wire [             1:0] ts_valid,
    input wire [         2*9-1:0] ts_tag,
    input wire [2*`TM_TIME_W-1:0] ts_time,

    // head entry and pop
    input  wire                  pop,
    output wire [           4:0] count,
    output wire [           7:0] head_tag,
    output wire [`TM_PORT_W-1:0] head_port,
    output wire [`TM_TIME_W-1:0] head_time,

    // an entry was lost to a full FIFO
    output wire overflow
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = 5;
  localparam TAG_W = 8;
  localparam ENTRY_W = TAG_W + `TM_PORT_W + `TM_TIME_W;

  // ===========================================================================
  // Requests
  // ===========================================================================
  wire want_a = ts_valid[0] & ts_tag[TAG_W];
  wire want_b = ts_valid[1] & ts_tag[9+TAG_W];
  wire [ENTRY_W-1:0] entry_a = {ts_tag[TAG_W-1:0], `TM_PORT_A, ts_time[`TM_TIME_W-1:0]};
  wire [ENTRY_W-1:0] entry_b = {ts_tag[9+:TAG_W], `TM_PORT_B, ts_time[`TM_TIME_W+:`TM_TIME_W]};

  reg [ENTRY_W-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg overflow_reg;

  // a pop in the same cycle frees its slot for a new entry; A is taken first
  wire do_pop = pop & (count_reg != {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] space = DEPTH[COUNT_W-1:0] - count_reg + {{(COUNT_W - 1) {1'b0}}, do_pop};
  wire take_a = want_a & (space != 0);
  wire take_b = want_b & (space > {{(COUNT_W - 1) {1'b0}}, take_a});
  wire [PTR_W-1:0] slot_b = take_a ? wr_ptr_reg + 1'b1 : wr_ptr_reg;
  wire [1:0] pushes = {1'b0, take_a} + {1'b0, take_b};

  // ===========================================================================
  // Storage
  // ===========================================================================
  always @(posedge clk) begin
    if (take_a) mem_reg[wr_ptr_reg] <= entry_a;
    if (take_b) mem_reg[slot_b] <= entry_b;
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg   <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      count_reg    <= {COUNT_W{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 2) {1'b0}}, pushes};
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, do_pop};
      count_reg <= count_reg + {{(COUNT_W - 2) {1'b0}}, pushes} - {{(COUNT_W - 1) {1'b0}}, do_pop};
      overflow_reg <= (want_a & ~take_a) | (want_b & ~take_b);
    end
  end

  // ===========================================================================
  // Head entry, zero while empty
  // ===========================================================================
  wire [ENTRY_W-1:0] head = (count_reg != {COUNT_W{1'b0}}) ? mem_reg[rd_ptr_reg] : {ENTRY_W{1'b0}};

  assign count     = count_reg;
  assign head_tag  = head[ENTRY_W-1-:TAG_W];
  assign head_port = head[`TM_TIME_W+:`TM_PORT_W];
  assign head_time = head[`TM_TIME_W-1:0];
  assign overflow  = overflow_reg;

endmodule
