// =============================================================================
// tm_queue.v : eight class queues of one egress
// =============================================================================
`include "tm_defs.vh"

module tm_queue (
    input wire clk,
    input wire rst,

    input wire                   enq_valid,
    input wire [`TM_CLASS_W-1:0] enq_class,
    input wire [ `TM_CELL_W-1:0] enq_head,

    input wire                   deq_valid,
    input wire [`TM_CLASS_W-1:0] deq_class,

    output wire [           `TM_NCLASS-1:0] q_nonempty,
    output wire [           `TM_NCLASS-1:0] q_head_valid,
    output wire [`TM_NCLASS*`TM_CELL_W-1:0] q_head,
    output wire                             q_empty,
    output wire                             q_busy
);

  localparam CW = `TM_CELL_W;
  localparam NC = `TM_NCLASS;

  reg [CW-1:0] head_reg[0:NC-1];
  reg [CW-1:0] tail_reg[0:NC-1];
  reg [CW:0] count_reg[0:NC-1];
  reg head_ok_reg[0:NC-1];

  // a dequeue whose next-pointer read waits for the RAM
  reg fetch_reg;
  reg [2:0] fetch_class_reg;
  reg [CW-1:0] fetch_addr_reg;
  reg fetched_reg;
  reg [2:0] fetched_class_reg;

  // ---------------------------------------------------------------------------
  // Next-frame RAM
  // ---------------------------------------------------------------------------
  wire [2:0] ec = enq_class;
  wire [2:0] dc = deq_class;
  wire          enq_write = enq_valid && (count_reg[ec] != 0) && !(deq_valid && dc == ec && count_reg[ec] == 1);
  wire deq_read = deq_valid && (count_reg[dc] > 1);
  wire ram_read = !enq_write && fetch_reg;
  wire [CW-1:0] next_rdata;

  tm_ram_sp #(
      .DEPTH(`TM_NCELL),
      .WIDTH(CW)
  ) u_next (
      .clk  (clk),
      .en   (enq_write || ram_read),
      .we   (enq_write),
      .addr (enq_write ? tail_reg[ec] : fetch_addr_reg),
      .wdata(enq_head),
      .rdata(next_rdata)
  );

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  integer k;
  always @(posedge clk) begin
    if (rst) begin
      fetch_reg   <= 1'b0;
      fetched_reg <= 1'b0;
      for (k = 0; k < NC; k = k + 1) begin
        count_reg[k]   <= {(CW + 1) {1'b0}};
        head_ok_reg[k] <= 1'b0;
      end
    end else begin
      fetched_reg       <= ram_read;
      fetched_class_reg <= fetch_class_reg;
      if (ram_read) fetch_reg <= 1'b0;
      if (fetched_reg) head_ok_reg[fetched_class_reg] <= 1'b1;
      if (fetched_reg) head_reg[fetched_class_reg] <= next_rdata;

      if (deq_valid) begin
        count_reg[dc]   <= count_reg[dc] - 1'b1;
        head_ok_reg[dc] <= 1'b0;
        if (deq_read) begin
          fetch_reg       <= 1'b1;
          fetch_class_reg <= dc;
          fetch_addr_reg  <= head_reg[dc];
        end
      end

      if (enq_valid) begin
        tail_reg[ec] <= enq_head;
        if (count_reg[ec] == 0 || (deq_valid && dc == ec && count_reg[ec] == 1)) begin
          head_reg[ec]    <= enq_head;
          head_ok_reg[ec] <= 1'b1;
        end
        if (deq_valid && dc == ec) count_reg[ec] <= count_reg[ec];
        else count_reg[ec] <= count_reg[ec] + 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_out
      // an enqueue into an empty queue is seen in its own cycle
      wire arrive = enq_valid && (enq_class == g) && (count_reg[g] == 0);
      assign q_nonempty[g]    = (count_reg[g] != 0) || arrive;
      assign q_head_valid[g]  = head_ok_reg[g] || arrive;
      assign q_head[g*CW+:CW] = arrive ? enq_head : head_reg[g];
    end
  endgenerate

  assign q_empty = (q_nonempty == {NC{1'b0}}) && !fetch_reg;
  assign q_busy  = fetch_reg || fetched_reg;

endmodule
