// =============================================================================
// tm_buffer_chk.sv : assertions for tm_buffer
// =============================================================================
`include "tm_defs.vh"

module tm_buffer_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  init_reg,
    input wire [`TM_CELL_W:0]   free_count_reg,
    input wire [`TM_CELL_W:0]   free_cells,
    input wire                  pop,
    input wire                  append,
    input wire [           3:0] fq_count,
    input wire [`TM_NPORT-1:0]  w_en,
    input wire [`TM_NPORT-1:0]  r_en,
    input wire [           2:0] slot
);

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  a_cells_bounded :
  assert property (@(posedge clk) disable iff (rst) free_cells <= `TM_NCELL)
  else $error("tm_buffer_chk: %0d free cells, more than exist", free_cells);

  a_sentinel_kept :
  assert property (@(posedge clk) disable iff (rst) init_reg |-> free_count_reg >= 1)
  else $error("tm_buffer_chk: free list emptied");

  a_pop_leaves_one :
  assert property (@(posedge clk) disable iff (rst) pop |-> free_count_reg >= 2)
  else $error("tm_buffer_chk: pop of the last free cell");

  a_pop_append_apart :
  assert property (@(posedge clk) disable iff (rst) !(pop && append))
  else $error("tm_buffer_chk: pop and append in one cycle");

  a_free_fifo :
  assert property (@(posedge clk) disable iff (rst) fq_count <= 4'd8)
  else $error("tm_buffer_chk: free request FIFO overflow");

  // ---------------------------------------------------------------------------
  // Slot schedule: each client only in its own slot
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < `TM_NPORT; p = p + 1) begin : g_slot
      a_write_slot :
      assert property (@(posedge clk) disable iff (rst) w_en[p] |-> slot == p)
      else $error("tm_buffer_chk: writer %0d outside its slot", p);
      a_read_slot :
      assert property (@(posedge clk) disable iff (rst) r_en[p] |-> slot == 4 + p)
      else $error("tm_buffer_chk: reader %0d outside its slot", p);
    end
  endgenerate

endmodule

bind tm_buffer tm_buffer_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .init_reg      (init_reg),
    .free_count_reg(free_count_reg),
    .free_cells    (free_cells),
    .pop           (pop),
    .append        (append),
    .fq_count      (fq_count),
    .w_en          (w_en),
    .r_en          (r_en),
    .slot          (slot_reg)
);
