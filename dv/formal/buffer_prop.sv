// =============================================================================
// buffer_prop.sv : cell conservation of the free list, 64 cells
// =============================================================================
`define TM_NCELL 64
`define TM_CELL_W 6
`include "tm_defs.vh"

module buffer_prop (
    input wire clk,
    input wire rst,

    // writers: spare takes and link writes, each in its own slot
    input wire [`TM_NPORT-1:0] spare_take,
    input wire [`TM_NPORT-1:0] w_en,
    input wire [`TM_NPORT-1:0] w_link,
    input wire [`TM_NPORT*6-1:0] w_addr,
    input wire [`TM_NPORT*6-1:0] w_next,

    // frames returned by the writers and the egress releases
    input wire [  `TM_NPORT:0] fr_valid,
    input wire [(`TM_NPORT+1)*6-1:0] fr_head,
    input wire [(`TM_NPORT+1)*6-1:0] fr_tail,
    input wire [(`TM_NPORT+1)*7-1:0] fr_ncells
);

  localparam NCELL = `TM_NCELL;
  localparam CW = `TM_CELL_W;
  localparam NP = `TM_NPORT;
  localparam NR = `TM_NPORT + 1;

  // cell states in the shadow
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] HELD = 2'd1;
  localparam [1:0] BACK = 2'd2;

  wire             init_done;
  wire [      2:0] slot;
  wire [     CW:0] free_cells;
  wire [   NP-1:0] spare_valid;
  wire [NP*CW-1:0] spare_cell;
  wire [     NR-1:0] fr_ready;

  tm_buffer dut (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_done),
      .slot       (slot),
      .free_cells (free_cells),
      .w_en       (w_en),
      .w_addr     (w_addr),
      .w_data     ({NP * 512{1'b0}}),
      .w_link     (w_link),
      .w_next     (w_next),
      .r_en       ({NP{1'b0}}),
      .r_addr     ({NP * CW{1'b0}}),
      .r_data     (),
      .r_next     (),
      .spare_valid(spare_valid),
      .spare_cell (spare_cell),
      .spare_take (spare_take),
      .fr_valid   (fr_valid),
      .fr_head    (fr_head),
      .fr_tail    (fr_tail),
      .fr_ncells  (fr_ncells),
      .fr_ready   (fr_ready),
      .free_idle  ()
  );

  // ---------------------------------------------------------------------------
  // Shadow: every cell free (free list, spare or free FIFO not yet counted),
  // held by a writer or a frame, or on its way back in the free FIFO
  // ---------------------------------------------------------------------------
  reg          started_reg = 1'b0;
  reg [   1:0] state_reg   [0:NCELL-1];
  reg [   2:0] back_tag_reg[0:NCELL-1];
  reg [CW-1:0] link_reg    [0:NCELL-1];
  reg [NCELL-1:0] linked_reg;
  reg [   2:0] back_wp_reg;
  reg [   2:0] back_rp_reg;
  reg [  NR-1:0] fr_hold_reg;
  reg [NR*CW-1:0] fr_head_reg;
  reg [NR*CW-1:0] fr_tail_reg;
  reg [  NR*7-1:0] fr_ncells_reg;

  wire [CW-1:0] take_cell [0:NP-1];
  wire [CW-1:0] head_of   [0:NR-1];
  wire [CW-1:0] tail_of   [0:NR-1];
  wire [   6:0] count_of  [0:NR-1];
  wire [CW-1:0] addr_of   [0:NP-1];
  wire [CW-1:0] next_of   [0:NP-1];
  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_writer
      assign take_cell[g] = spare_cell[g*CW+:CW];
      assign addr_of[g]   = w_addr[g*CW+:CW];
      assign next_of[g]   = w_next[g*CW+:CW];
    end
    for (g = 0; g < NR; g = g + 1) begin : g_return
      assign head_of[g]  = fr_head[g*CW+:CW];
      assign tail_of[g]  = fr_tail[g*CW+:CW];
      assign count_of[g] = fr_ncells[g*7+:7];
    end
  endgenerate

  wire [NP-1:0] take = spare_take & spare_valid & {NP{init_done}};
  wire [NR-1:0] back = fr_valid & fr_ready;

  integer p;
  integer q;
  integer c;

  // cells held and cells on their way back, counted as they move
  reg [6:0] held_reg;
  reg [6:0] back_count_reg;
  reg [6:0] taken;
  reg [6:0] returned;
  always @(*) begin
    taken    = 7'd0;
    returned = 7'd0;
    for (p = 0; p < NP; p = p + 1) if (take[p]) taken = taken + 1'b1;
    for (q = 0; q < NR; q = q + 1) if (back[q]) returned = returned + count_of[q];
  end

  always @(posedge clk) begin
    started_reg   <= 1'b1;
    fr_hold_reg   <= fr_valid & ~fr_ready;
    fr_head_reg   <= fr_head;
    fr_tail_reg   <= fr_tail;
    fr_ncells_reg <= fr_ncells;
    if (rst) begin
      for (c = 0; c < NCELL; c = c + 1) state_reg[c] <= FREE;
      linked_reg     <= {NCELL{1'b0}};
      back_wp_reg    <= 3'd0;
      back_rp_reg    <= 3'd0;
      held_reg       <= 7'd0;
      back_count_reg <= 7'd0;
    end else begin
      held_reg       <= held_reg + taken - returned;
      back_count_reg <= back_count_reg + returned - (dut.append ? dut.fq_ncells[dut.fq_rd_reg[2:0]] : 7'd0);
      for (p = 0; p < NP; p = p + 1) begin
        if (take[p]) begin
          state_reg[take_cell[p]]  <= HELD;
          linked_reg[take_cell[p]] <= 1'b0;
        end
        if (w_en[p] && w_link[p] && slot == p) begin
          link_reg[addr_of[p]]   <= next_of[p];
          linked_reg[addr_of[p]] <= 1'b1;
        end
      end
      // a returned frame's cells go back in the order the FIFO took them
      for (q = 0; q < NR; q = q + 1) begin
        if (back[q]) begin
          state_reg[head_of[q]]    <= BACK;
          state_reg[tail_of[q]]    <= BACK;
          back_tag_reg[head_of[q]] <= back_wp_reg;
          back_tag_reg[tail_of[q]] <= back_wp_reg;
        end
      end
      if (back != {NR{1'b0}}) back_wp_reg <= back_wp_reg + 1'b1;
      if (dut.append) begin
        back_rp_reg <= back_rp_reg + 1'b1;
        for (c = 0; c < NCELL; c = c + 1)
          if (state_reg[c] == BACK && back_tag_reg[c] == back_rp_reg) state_reg[c] <= FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment: the writers and the egress releases
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started_reg) assume (rst);
    for (p = 0; p < NP; p = p + 1) begin
      // a writer writes in its own slot, and links only cells it holds
      if (w_en[p]) assume (slot == p && init_done);
      if (w_link[p]) assume (w_en[p] && state_reg[addr_of[p]] == HELD && state_reg[next_of[p]] == HELD);
    end
`ifdef BUFFER_ONE_WRITER
    // writer 0 takes spares and returns frames, as do the egress releases,
    // and the other writers stay idle with their spares full, which lets the
    // run reach the second spare of writer 0
    for (q = 1; q < NP; q = q + 1) assume (!fr_valid[q] && !spare_take[q] && !w_en[q]);
`else
    // writer 0 and the egress releases return frames, the other writers
    // only take spares
    for (q = 1; q < NP; q = q + 1) assume (!fr_valid[q]);
`endif
    for (q = 0; q < NR; q = q + 1) begin
      // a return is held with its fields until taken
      if (started_reg && fr_hold_reg[q] && !rst) begin
        assume (fr_valid[q]);
        assume (head_of[q] == fr_head_reg[q*CW+:CW] && tail_of[q] == fr_tail_reg[q*CW+:CW]);
        assume (count_of[q] == fr_ncells_reg[q*7+:7]);
      end
      // frames of one or two held cells, linked head to tail
      if (fr_valid[q]) begin
        assume (state_reg[head_of[q]] == HELD && state_reg[tail_of[q]] == HELD);
        assume (count_of[q] == 7'd1 || count_of[q] == 7'd2);
        if (count_of[q] == 7'd1) assume (tail_of[q] == head_of[q]);
        else assume (tail_of[q] != head_of[q] && linked_reg[head_of[q]] && link_reg[head_of[q]] == tail_of[q]);
        for (p = 0; p < NP; p = p + 1)
          if (w_en[p] && w_link[p]) assume (addr_of[p] != head_of[q] && addr_of[p] != tail_of[q]);
      end
      // two returns never share a cell
      for (p = 0; p < NR; p = p + 1) begin
        if (p != q && fr_valid[q] && fr_valid[p])
          assume (head_of[q] != head_of[p] && head_of[q] != tail_of[p] &&
                  tail_of[q] != head_of[p] && tail_of[q] != tail_of[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst && started_reg && init_done) begin
      for (p = 0; p < NP; p = p + 1) begin
        // a spare handed to a writer is free, and no two writers get one cell
        if (take[p]) assert (state_reg[take_cell[p]] == FREE);
        for (q = 0; q < NP; q = q + 1)
          if (p != q && take[p] && take[q]) assert (take_cell[p] != take_cell[q]);
      end
      // the free count and the held and returning cells make up the buffer
      assert ({1'b0, free_cells} + held_reg + back_count_reg == NCELL);
    end
  end

endmodule
