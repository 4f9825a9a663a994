// =============================================================================
// tm_fwd_seq.v : node sequence counter and MARK queue
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_seq (
    input wire clk,
    input wire rst,

    // number taken at the first ring egress commit
    input  wire        seq_take,
    input  wire [47:0] seq_take_src,
    output wire [15:0] seq_next,

    // MARK requests to the duplicate table
    output wire        mk_valid,
    input  wire        mk_ready,
    output wire [47:0] mk_src,
    output wire [15:0] mk_seq
);

  localparam DEPTH = 4;
  localparam PTR_W = 3;

  reg [15:0] counter_reg;
  reg [63:0] queue_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;

  wire empty = head_reg == tail_reg;
  wire pop = !empty && mk_ready;

  assign seq_next = counter_reg;
  assign mk_valid = !empty;
  assign mk_src   = queue_reg[head_reg[PTR_W-2:0]][63:16];
  assign mk_seq   = queue_reg[head_reg[PTR_W-2:0]][15:0];

  always @(posedge clk) begin
    if (rst) begin
      counter_reg <= 16'd0;
      head_reg    <= {PTR_W{1'b0}};
      tail_reg    <= {PTR_W{1'b0}};
    end else begin
      if (seq_take) begin
        counter_reg <= counter_reg + 16'd1;
        tail_reg    <= tail_reg + 3'd1;
      end
      if (pop) head_reg <= head_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (seq_take) queue_reg[tail_reg[PTR_W-2:0]] <= {seq_take_src, counter_reg};
  end

endmodule
