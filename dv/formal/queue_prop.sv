// =============================================================================
// queue_prop.sv : entry order of the class queues of tm_queue
// =============================================================================
// cut to 4 cells, so that the next-frame RAM stays small
`define TM_NCELL 4
`define TM_CELL_W 2
`include "tm_defs.vh"

module queue_prop (
    input wire clk,
    input wire rst,

    input wire                   enq_valid,
    input wire [`TM_CLASS_W-1:0] enq_class,
    input wire [ `TM_CELL_W-1:0] enq_head,
    input wire                   deq_valid,
    input wire [`TM_CLASS_W-1:0] deq_class
);

  localparam NCELL = `TM_NCELL;
  localparam CW = `TM_CELL_W;
  localparam NC = `TM_NCLASS;

  wire [   NC-1:0] q_nonempty;
  wire [   NC-1:0] q_head_valid;
  wire [NC*CW-1:0] q_head;
  wire             q_empty;
  wire             q_busy;

  tm_queue dut (
      .clk         (clk),
      .rst         (rst),
      .enq_valid   (enq_valid),
      .enq_class   (enq_class),
      .enq_head    (enq_head),
      .deq_valid   (deq_valid),
      .deq_class   (deq_class),
      .q_nonempty  (q_nonempty),
      .q_head_valid(q_head_valid),
      .q_head      (q_head),
      .q_empty     (q_empty),
      .q_busy      (q_busy)
  );

  // ---------------------------------------------------------------------------
  // Reference: for each cell whether it is queued, its class and its place
  // in the class (0 at the head)
  // ---------------------------------------------------------------------------
  reg             started_reg = 1'b0;
  reg [NCELL-1:0] queued_reg;
  reg [      2:0] class_reg [0:NCELL-1];
  reg [   CW-1:0] place_reg [0:NCELL-1];
  reg [NCELL-1:0] gone_reg  [0:2];

  // cells dequeued while the queue still reads their next pointer
  reg  [NCELL-1:0] reading_reg;
  wire [NCELL-1:0] recent = gone_reg[0] | gone_reg[1] | gone_reg[2] | reading_reg;

  // per class: cell count, head cell and the cell at each place
  reg  [     CW:0] count    [0:NC-1];
  reg  [   CW-1:0] at_place [0:NC-1][0:NCELL-1];
  integer c;
  integer x;
  integer k;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      count[c] = {(CW + 1) {1'b0}};
      for (k = 0; k < NCELL; k = k + 1) at_place[c][k] = {CW{1'b0}};
    end
    for (x = 0; x < NCELL; x = x + 1) begin
      if (queued_reg[x]) begin
        count[class_reg[x]] = count[class_reg[x]] + 1'b1;
        at_place[class_reg[x]][place_reg[x]] = x[CW-1:0];
      end
    end
  end

  wire [CW-1:0] head_of [0:NC-1];
  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_head
      assign head_of[g] = q_head[g*CW+:CW];
    end
  endgenerate
  wire [CW-1:0] deq_head = head_of[deq_class];

  always @(posedge clk) begin
    started_reg <= 1'b1;
    gone_reg[0] <= deq_valid ? ({{(NCELL - 1) {1'b0}}, 1'b1} << deq_head) : {NCELL{1'b0}};
    gone_reg[1] <= gone_reg[0];
    gone_reg[2] <= gone_reg[1];
    if (rst) begin
      queued_reg  <= {NCELL{1'b0}};
      reading_reg <= {NCELL{1'b0}};
    end else begin
      if (deq_valid) reading_reg <= {{(NCELL - 1) {1'b0}}, 1'b1} << deq_head;
      else if (!q_busy) reading_reg <= {NCELL{1'b0}};
      for (x = 0; x < NCELL; x = x + 1) begin
        // a dequeue moves every cell of its class one place ahead
        if (deq_valid && queued_reg[x] && class_reg[x] == deq_class) begin
          if (place_reg[x] == {CW{1'b0}}) queued_reg[x] <= 1'b0;
          else place_reg[x] <= place_reg[x] - 1'b1;
        end
        // an enqueue joins behind the last cell of its class
        if (enq_valid && enq_head == x) begin
          queued_reg[x] <= 1'b1;
          class_reg[x]  <= enq_class;
          place_reg[x]  <= count[enq_class][CW-1:0] - ((deq_valid && deq_class == enq_class) ? 1'b1 : 1'b0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment: admission and the egress scheduler
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started_reg) assume (rst);
    // a head cell is queued at most once per egress, and a dequeued cell comes
    // back only after its frame was read and freed, which takes far longer
    // than the three cycles, or the read of its next pointer, assumed here
    if (enq_valid) assume (!queued_reg[enq_head] && !recent[enq_head] &&
                           !(deq_valid && deq_head == enq_head));
    // the scheduler dequeues a head it prefetched a cycle or more before,
    // never while a fetch runs
    if (deq_valid) assume (q_head_valid[deq_class] && !q_busy && count[deq_class] != 0);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire          busy = dut.fetch_reg || dut.fetched_reg;
  wire [   2:0] busy_class = dut.fetch_reg ? dut.fetch_class_reg : dut.fetched_class_reg;
  wire [CW-1:0] fetch_next = dut.u_next.g_array.mem[dut.fetch_addr_reg];
  wire [CW-1:0] fetched_next = dut.u_next.g_array.rdata_reg;

  always @(posedge clk) begin
    if (!rst && started_reg) begin
      for (c = 0; c < NC; c = c + 1) begin
        // a class is non-empty exactly while a cell of it is queued
        assert (q_nonempty[c] == (count[c] != 0 || (enq_valid && enq_class == c)));
        // a valid head is the cell that entered its class first
        if (q_head_valid[c] && count[c] != 0) assert (head_of[c] == at_place[c][0]);
      end
      // a dequeue takes the cell that entered its class first
      if (deq_valid) assert (deq_head == at_place[deq_class][0]);

      // list state behind the queue outputs, for the induction
      for (c = 0; c < NC; c = c + 1) begin
        assert (dut.count_reg[c] == count[c]);
        if (count[c] != 0) assert (dut.tail_reg[c] == at_place[c][count[c][CW-1:0] - 1'b1]);
        if (dut.head_ok_reg[c]) assert (count[c] != 0 && dut.head_reg[c] == at_place[c][0]);
        if (count[c] != 0 && !(busy && busy_class == c)) assert (dut.head_ok_reg[c]);
        if (busy && busy_class == c) assert (!dut.head_ok_reg[c]);
      end
      assert (!(dut.fetch_reg && dut.fetched_reg));
      if (dut.fetch_reg) begin
        assert (count[dut.fetch_class_reg] != 0 && reading_reg[dut.fetch_addr_reg]);
        assert (!queued_reg[dut.fetch_addr_reg]);
        assert (fetch_next == at_place[dut.fetch_class_reg][0]);
      end
      if (dut.fetched_reg) begin
        assert (count[dut.fetched_class_reg] != 0);
        assert (fetched_next == at_place[dut.fetched_class_reg][0]);
      end
      for (x = 0; x < NCELL; x = x + 1) begin
        if (queued_reg[x]) begin
          assert ({1'b0, place_reg[x]} < count[class_reg[x]]);
          assert (at_place[class_reg[x]][place_reg[x]] == x);
          if ({1'b0, place_reg[x]} + 1'b1 < count[class_reg[x]])
            assert (dut.u_next.g_array.mem[x] == at_place[class_reg[x]][place_reg[x] + 1'b1]);
        end
      end
    end
  end

endmodule
