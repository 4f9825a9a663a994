// =============================================================================
// tm_queue_chk.sv : entry order of the class queues
// =============================================================================
`include "tm_defs.vh"

module tm_queue_chk (
    input wire clk,
    input wire rst,

    input wire                   enq_valid,
    input wire [`TM_CLASS_W-1:0] enq_class,
    input wire [ `TM_CELL_W-1:0] enq_head,
    input wire                   deq_valid,
    input wire [`TM_CLASS_W-1:0] deq_class,

    input wire [           `TM_NCLASS-1:0] q_nonempty,
    input wire [           `TM_NCLASS-1:0] q_head_valid,
    input wire [`TM_NCLASS*`TM_CELL_W-1:0] q_head
);

  localparam NC = `TM_NCLASS;
  localparam CW = `TM_CELL_W;

  // ---------------------------------------------------------------------------
  // Reference lists in entry order, one per class
  // ---------------------------------------------------------------------------
  reg [CW-1:0] ref_next [0:`TM_NCELL-1];
  reg [CW-1:0] ref_head [0:NC-1];
  reg [CW-1:0] ref_tail [0:NC-1];
  integer      ref_count[0:NC-1];

  reg          wrong_reg;
  reg          empty_reg;
  reg [   2:0] class_reg;
  reg [CW-1:0] seen_reg;
  reg [CW-1:0] want_reg;

  wire [CW-1:0] deq_head = q_head[deq_class*CW+:CW];
  integer c;

  always @(posedge clk) begin
    wrong_reg <= 1'b0;
    empty_reg <= 1'b0;
    if (rst) begin
      for (c = 0; c < NC; c = c + 1) ref_count[c] = 0;
    end else begin
      if (deq_valid) begin
        if (ref_count[deq_class] == 0) begin
          empty_reg <= 1'b1;
          class_reg <= deq_class;
        end else begin
          if (deq_head != ref_head[deq_class]) begin
            wrong_reg <= 1'b1;
            class_reg <= deq_class;
            seen_reg  <= deq_head;
            want_reg  <= ref_head[deq_class];
          end
          ref_head[deq_class]  = ref_next[ref_head[deq_class]];
          ref_count[deq_class] = ref_count[deq_class] - 1;
        end
      end
      if (enq_valid) begin
        if (ref_count[enq_class] == 0) ref_head[enq_class] = enq_head;
        else ref_next[ref_tail[enq_class]] = enq_head;
        ref_tail[enq_class]  = enq_head;
        ref_count[enq_class] = ref_count[enq_class] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_deq_in_order :
  assert property (@(posedge clk) disable iff (rst) !wrong_reg)
  else $error("tm_queue_chk: class %0d dequeued cell %0d, %0d entered first", class_reg, seen_reg, want_reg);

  a_deq_not_empty :
  assert property (@(posedge clk) disable iff (rst) !empty_reg)
  else $error("tm_queue_chk: dequeue of empty class %0d", class_reg);

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_class
      wire arrive = enq_valid && enq_class == g;
      a_nonempty :
      assert property (@(posedge clk) disable iff (rst)
          q_nonempty[g] == (ref_count[g] != 0 || arrive))
      else $error("tm_queue_chk: class %0d non-empty flag against %0d queued", g, ref_count[g]);

      a_head :
      assert property (@(posedge clk) disable iff (rst)
          q_head_valid[g] && ref_count[g] != 0 |-> q_head[g*CW+:CW] == ref_head[g])
      else $error("tm_queue_chk: class %0d head %0d, %0d entered first", g, q_head[g*CW+:CW], ref_head[g]);
    end
  endgenerate

endmodule

bind tm_queue tm_queue_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .enq_valid   (enq_valid),
    .enq_class   (enq_class),
    .enq_head    (enq_head),
    .deq_valid   (deq_valid),
    .deq_class   (deq_class),
    .q_nonempty  (q_nonempty),
    .q_head_valid(q_head_valid),
    .q_head      (q_head)
);
