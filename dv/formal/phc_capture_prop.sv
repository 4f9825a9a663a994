// =============================================================================
// phc_capture_prop.sv : capture FIFOs against a reference queue
// =============================================================================
`include "tm_defs.vh"

module phc_capture_prop (
    input wire clk,
    input wire rst,

    input wire [           2:0] cap_in,
    input wire [`TM_TIME_W-1:0] time_bus,
    input wire [           2:0] cap_pop
);

  localparam TW = `TM_TIME_W;

  wire [ 3*3-1:0] cap_count;
  wire [3*TW-1:0] cap_head;
  wire [     2:0] ev_cap_overflow;

  tm_phc_capture dut (
      .clk            (clk),
      .rst            (rst),
      .cap_in         (cap_in),
      .time_bus       (time_bus),
      .cap_pop        (cap_pop),
      .cap_count      (cap_count),
      .cap_head       (cap_head),
      .ev_cap_overflow(ev_cap_overflow)
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, every input high and low two cycles or more
  // ---------------------------------------------------------------------------
  reg       started_reg = 1'b0;
  reg [2:0] in_d1_reg;
  reg [2:0] in_d2_reg;
  reg [2:0] in_d3_reg;
  reg [2:0] after_reset_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    in_d1_reg   <= cap_in;
    in_d2_reg   <= in_d1_reg;
    in_d3_reg   <= in_d2_reg;
    if (rst) after_reset_reg <= 3'd0;
    else if (after_reset_reg != 3'd7) after_reset_reg <= after_reset_reg + 3'd1;
  end

  integer i;
  always @(*) begin
    if (!started_reg)
      assume (rst);
      else assume (!rst);
    for (i = 0; i < 3; i = i + 1)
    if (in_d1_reg[i] != in_d2_reg[i]) assume (cap_in[i] == in_d1_reg[i]);
  end

  // ---------------------------------------------------------------------------
  // Reference: an input first sampled high at the clock edge that opens cycle
  // c captures the time of cycle c. Edges sampled in the first three cycles
  // after reset are ignored, as the synchronizer still reads zero.
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_input
      reg  [TW-1:0] ref_reg                                                               [0:3];
      reg  [   2:0] count_reg;
      reg           lost_reg;

      wire          edge_now = in_d1_reg[g] && !in_d2_reg[g] && (after_reset_reg >= 3'd2);
      reg           edge_reg;
      reg  [TW-1:0] edge_time_reg;
      wire          pop = cap_pop[g] && (count_reg != 3'd0);
      wire          push = edge_reg && (count_reg != 3'd4 || pop);
      wire [   2:0] count_pop = count_reg - {2'd0, pop};

      always @(posedge clk) begin
        edge_reg      <= !rst && edge_now;
        edge_time_reg <= time_bus;
        if (rst) begin
          count_reg <= 3'd0;
          lost_reg  <= 1'b0;
        end else begin
          count_reg <= count_pop + {2'd0, push};
          lost_reg  <= edge_reg && !push;
          if (pop) begin
            ref_reg[0] <= ref_reg[1];
            ref_reg[1] <= ref_reg[2];
            ref_reg[2] <= ref_reg[3];
          end
          if (push) ref_reg[count_pop[1:0]] <= edge_time_reg;
        end
      end

      // -----------------------------------------------------------------------
      // Properties: the count within the depth and equal to the reference,
      // the head the oldest time held, a loss flagged exactly when full
      // -----------------------------------------------------------------------
      wire [2:0] count = cap_count[3*g+:3];
      reg  [1:0] slot;
      always @(posedge clk) begin
        if (started_reg && !rst) begin
          assert (count <= 3'd4);
          assert (count == count_reg);
          if (count != 3'd0) assert (cap_head[TW*g+:TW] == ref_reg[0]);
          assert (ev_cap_overflow[g] == lost_reg);

          // induction strengthening: pointers, memory and edge pipeline
          assert (dut.g_input[g].wr_ptr_reg - dut.g_input[g].rd_ptr_reg == count_reg[1:0]);
          for (i = 0; i < 4; i = i + 1) begin
            slot = dut.g_input[g].rd_ptr_reg + i[1:0];
            if (i < count_reg) assert (dut.g_input[g].mem_reg[slot] == ref_reg[i]);
          end
          if (after_reset_reg >= 3'd1) assert (dut.time_d1_reg == edge_time_reg);
          if (after_reset_reg >= 3'd3) begin
            assert (dut.u_sync.meta_reg[g] == in_d1_reg[g]);
            assert (dut.u_sync.sync_reg[g] == in_d2_reg[g]);
            assert (dut.level_prev_reg[g] == in_d3_reg[g]);
          end
          assert (dut.rise[g] == edge_reg);
        end
      end
    end
  endgenerate

endmodule
