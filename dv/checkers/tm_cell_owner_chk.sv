// =============================================================================
// tm_cell_owner_chk.sv : cell ownership shadow of tm_buffer
// =============================================================================
`include "tm_defs.vh"

module tm_cell_owner_chk (
    input wire clk,
    input wire rst,
    input wire init_done,

    input wire [           `TM_NPORT-1:0] w_en,
    input wire [`TM_NPORT*`TM_CELL_W-1:0] w_addr,
    input wire [           `TM_NPORT-1:0] w_link,
    input wire [`TM_NPORT*`TM_CELL_W-1:0] w_next,
    input wire [                     2:0] slot,

    input wire [           `TM_NPORT-1:0] spare_valid,
    input wire [`TM_NPORT*`TM_CELL_W-1:0] spare_cell,
    input wire [           `TM_NPORT-1:0] spare_take,

    input wire [                 `TM_NPORT:0] fr_valid,
    input wire [                 `TM_NPORT:0] fr_ready,
    input wire [(`TM_NPORT+1)*`TM_CELL_W-1:0] fr_head,
    input wire [(`TM_NPORT+1)*`TM_CELL_W-1:0] fr_tail,
    input wire [         (`TM_NPORT+1)*7-1:0] fr_ncells,

    input wire [`TM_CELL_W:0] free_cells
);

  localparam NCELL = `TM_NCELL;
  localparam CW = `TM_CELL_W;
  localparam NP = `TM_NPORT;

  // ---------------------------------------------------------------------------
  // Shadow: a cell is owned from the take of its spare until its frame is
  // returned, and free otherwise (free list, spare FIFOs, free requests)
  // ---------------------------------------------------------------------------
  reg          owned   [0:NCELL-1];
  reg [CW-1:0] link    [0:NCELL-1];
  integer      owned_count;
  integer      i;
  integer      p;
  integer      n;
  reg [CW-1:0] walk_cell;
  reg          twice;
  reg          unowned;
  reg          off_chain;
  reg          twice_reg;
  reg          unowned_reg;
  reg          off_chain_reg;
  reg          checked_reg;

  always @(posedge clk) begin
    if (rst || !init_done) begin
      for (i = 0; i < NCELL; i = i + 1) owned[i] = 1'b0;
      owned_count   = 0;
      twice_reg     <= 1'b0;
      unowned_reg   <= 1'b0;
      off_chain_reg <= 1'b0;
      checked_reg   <= 1'b0;
    end else begin
      // chain links as the writers write them
      if (!slot[2] && w_en[slot[1:0]] && w_link[slot[1:0]])
        link[w_addr[slot[1:0]*CW+:CW]] = w_next[slot[1:0]*CW+:CW];

      // a frame returned: every cell of its chain must be owned
      unowned   = 1'b0;
      off_chain = 1'b0;
      for (p = 0; p <= NP; p = p + 1) begin
        if (fr_valid[p] && fr_ready[p] && fr_ncells[p*7+:7] != 7'd0) begin
          walk_cell = fr_head[p*CW+:CW];
          for (n = 0; n < fr_ncells[p*7+:7]; n = n + 1) begin
            if (!owned[walk_cell]) unowned = 1'b1;
            owned[walk_cell] = 1'b0;
            owned_count = owned_count - 1;
            if (n + 1 < fr_ncells[p*7+:7]) walk_cell = link[walk_cell];
          end
          if (walk_cell != fr_tail[p*CW+:CW]) off_chain = 1'b1;
        end
      end

      // a spare taken by a writer must be free, and no two writers take one cell
      twice = 1'b0;
      for (p = 0; p < NP; p = p + 1) begin
        if (spare_take[p] && spare_valid[p]) begin
          walk_cell = spare_cell[p*CW+:CW];
          if (owned[walk_cell]) twice = 1'b1;
          owned[walk_cell] = 1'b1;
          owned_count = owned_count + 1;
        end
      end

      twice_reg     <= twice;
      unowned_reg   <= unowned;
      off_chain_reg <= off_chain;
      checked_reg   <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_take_free :
  assert property (@(posedge clk) disable iff (rst) !twice_reg)
  else $error("tm_cell_owner_chk: a writer took a cell that a writer or a frame holds");

  a_free_once :
  assert property (@(posedge clk) disable iff (rst) !unowned_reg)
  else $error("tm_cell_owner_chk: a returned frame holds a cell that was free");

  a_chain_to_tail :
  assert property (@(posedge clk) disable iff (rst) !off_chain_reg)
  else $error("tm_cell_owner_chk: a returned chain does not end at its tail");

  // held cells and the free count add up to the buffer, less the frames
  // waiting in the free FIFO, which are counted free here already
  a_cells_add_up :
  assert property (@(posedge clk) disable iff (rst)
      checked_reg |-> owned_count >= 0 && free_cells + owned_count <= NCELL)
  else $error("tm_cell_owner_chk: %0d free and %0d held of %0d cells", free_cells, owned_count, NCELL);

endmodule

bind tm_buffer tm_cell_owner_chk u_owner_chk (
    .clk        (clk),
    .rst        (rst),
    .init_done  (init_done),
    .w_en       (w_en),
    .w_addr     (w_addr),
    .w_link     (w_link),
    .w_next     (w_next),
    .slot       (slot),
    .spare_valid(spare_valid),
    .spare_cell (spare_cell),
    .spare_take (spare_take),
    .fr_valid   (fr_valid),
    .fr_ready   (fr_ready),
    .fr_head    (fr_head),
    .fr_tail    (fr_tail),
    .fr_ncells  (fr_ncells),
    .free_cells (free_cells)
);
