// =============================================================================
// tm_buffer.v : cell RAM, link RAM and free list
// =============================================================================
`include "tm_defs.vh"

module tm_buffer (
    input wire clk,
    input wire rst,

    output wire                init_done,
    output wire [         2:0] slot,
    output wire [`TM_CELL_W:0] free_cells,

    // writers, each in its own slot
    input wire [           `TM_NPORT-1:0] w_en,
    input wire [`TM_NPORT*`TM_CELL_W-1:0] w_addr,
    input wire [       `TM_NPORT*512-1:0] w_data,
    input wire [           `TM_NPORT-1:0] w_link,
    input wire [`TM_NPORT*`TM_CELL_W-1:0] w_next,

    // readers, each in its own slot, data one cycle later
    input  wire [           `TM_NPORT-1:0] r_en,
    input  wire [`TM_NPORT*`TM_CELL_W-1:0] r_addr,
    output wire [                   511:0] r_data,
    output wire [          `TM_CELL_W-1:0] r_next,

    // spare cells handed to the writers
    output wire [           `TM_NPORT-1:0] spare_valid,
    output wire [`TM_NPORT*`TM_CELL_W-1:0] spare_cell,
    input  wire [           `TM_NPORT-1:0] spare_take,

    // frames returned to the free list
    input  wire [                 `TM_NPORT:0] fr_valid,
    input  wire [(`TM_NPORT+1)*`TM_CELL_W-1:0] fr_head,
    input  wire [(`TM_NPORT+1)*`TM_CELL_W-1:0] fr_tail,
    input  wire [         (`TM_NPORT+1)*7-1:0] fr_ncells,
    output wire [                 `TM_NPORT:0] fr_ready,
    output wire                                free_idle
);

  localparam CW = `TM_CELL_W;
  localparam NCELL = `TM_NCELL;
  localparam NREQ = `TM_NPORT + 1;
  localparam FREE_DEPTH = 8;
  localparam [CW-1:0] LAST_CELL = {CW{1'b1}};
  localparam [CW:0] ALL_CELLS = NCELL;

  // ---------------------------------------------------------------------------
  // Initialization and slot counter
  // ---------------------------------------------------------------------------
  reg          init_reg;
  reg [CW-1:0] init_addr_reg;
  reg [   2:0] slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_reg      <= 1'b0;
      init_addr_reg <= {CW{1'b0}};
      slot_reg      <= 3'd0;
    end else if (!init_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_CELL) init_reg <= 1'b1;
    end else begin
      slot_reg <= slot_reg + 1'b1;
    end
  end

  assign init_done = init_reg;
  assign slot      = slot_reg;

  wire             write_slot = init_reg && !slot_reg[2];
  wire [      1:0] slot_port = slot_reg[1:0];

  // ---------------------------------------------------------------------------
  // Cell RAM: banks of 256 cells
  // ---------------------------------------------------------------------------
  localparam NBANK = (NCELL > 256) ? NCELL / 256 : 1;
  localparam BANK_W = (CW > 8) ? CW - 8 : 1;
  localparam ROW_W = (CW > 8) ? 8 : CW;

  reg                  cell_en;
  reg                  cell_we;
  reg  [       CW-1:0] cell_addr;
  reg  [        511:0] cell_wdata;
  reg  [   BANK_W-1:0] bank_reg;
  wire [   BANK_W-1:0] cell_bank;
  wire [NBANK*512-1:0] bank_rdata;

  always @(*) begin
    cell_en    = 1'b0;
    cell_we    = 1'b0;
    cell_addr  = w_addr[slot_port*CW+:CW];
    cell_wdata = w_data[slot_port*512+:512];
    if (write_slot) begin
      cell_en = w_en[slot_port];
      cell_we = 1'b1;
    end else if (init_reg) begin
      cell_en   = r_en[slot_port];
      cell_addr = r_addr[slot_port*CW+:CW];
    end
  end

  generate
    if (CW > 8) begin : g_banked
      assign cell_bank = cell_addr[CW-1:8];
    end else begin : g_one_bank
      assign cell_bank = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (cell_en) bank_reg <= cell_bank;
  end

  genvar b;
  generate
    for (b = 0; b < NBANK; b = b + 1) begin : g_bank
      tm_ram_sp #(
          .DEPTH(NCELL / NBANK),
          .WIDTH(512)
      ) u_cells (
          .clk  (clk),
          .en   (cell_en && (cell_bank == b)),
          .we   (cell_we),
          .addr (cell_addr[ROW_W-1:0]),
          .wdata(cell_wdata),
          .rdata(bank_rdata[b*512+:512])
      );
    end
  endgenerate

  assign r_data = bank_rdata[bank_reg*512+:512];

  // ---------------------------------------------------------------------------
  // Free requests
  // ---------------------------------------------------------------------------
  reg     [  CW-1:0] fq_head                                        [0:FREE_DEPTH-1];
  reg     [  CW-1:0] fq_tail                                        [0:FREE_DEPTH-1];
  reg     [     6:0] fq_ncells                                      [0:FREE_DEPTH-1];
  reg     [     3:0] fq_wr_reg;
  reg     [     3:0] fq_rd_reg;
  reg     [     2:0] fq_rr_reg;
  wire    [     3:0] fq_count = fq_wr_reg - fq_rd_reg;
  wire               fq_full = (fq_count == FREE_DEPTH);
  wire               fq_empty = (fq_count == 0);

  reg     [NREQ-1:0] fq_grant;
  wire    [     7:0] fr_valid_ext = {{(8 - NREQ) {1'b0}}, fr_valid};
  reg     [     3:0] fq_pick;
  // one-hot rows, so no write index can pass the end of the grant vector
  wire    [    63:0] fq_one = 64'h8040_2010_0804_0201;
  integer            i;
  always @(*) begin
    fq_grant = {NREQ{1'b0}};
    for (i = NREQ - 1; i >= 0; i = i - 1) begin
      fq_pick = {1'b0, fq_rr_reg} + i[3:0];
      if (fq_pick >= NREQ) fq_pick = fq_pick - NREQ;
      if (fr_valid_ext[fq_pick[2:0]]) begin
        fq_grant = {NREQ{1'b0}};
        fq_grant = fq_one[fq_pick[2:0]*8+:NREQ];
      end
    end
    if (fq_full || !init_reg) fq_grant = {NREQ{1'b0}};
  end

  assign fr_ready  = fq_grant;
  assign free_idle = fq_empty;

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  // One cell always stays in the list, so the tail is always valid and an
  // append is always a single link write.
  reg [CW-1:0] free_head_reg;
  reg [CW-1:0] free_tail_reg;
  reg [CW:0] free_count_reg;
  reg pop_prev_reg;
  wire [CW-1:0] link1_rdata;
  wire [CW-1:0] free_head_now = pop_prev_reg ? link1_rdata : free_head_reg;

  // spare FIFOs, two cells per writer
  reg [CW-1:0] spare0_reg[0:`TM_NPORT-1];
  reg [CW-1:0] spare1_reg[0:`TM_NPORT-1];
  reg [1:0] spare_count_reg[0:`TM_NPORT-1];

  // append in a writer slot whose writer leaves the link port idle
  wire append = write_slot && !fq_empty && !(w_en[slot_port] && w_link[slot_port]);

  // pop in a reader slot, for the slot's writer first
  reg pop;
  reg [1:0] pop_port;
  integer k;
  always @(*) begin
    pop      = 1'b0;
    pop_port = slot_port;
    if (init_reg && slot_reg[2] && free_count_reg >= 2) begin
      for (k = `TM_NPORT - 1; k >= 0; k = k - 1) begin
        if (spare_count_reg[k] < 2) begin
          pop      = 1'b1;
          pop_port = k[1:0];
        end
      end
      if (spare_count_reg[slot_port] < 2) pop_port = slot_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Link RAM, two copies
  // ---------------------------------------------------------------------------
  // Copy 0 follows the cell RAM schedule. Copy 1 takes the same writes and
  // serves the pops, so pops never compete with readers.
  reg           link_we;
  reg  [CW-1:0] link_waddr;
  reg  [CW-1:0] link_wdata;
  wire [CW-1:0] link0_rdata;

  always @(*) begin
    link_we    = 1'b0;
    link_waddr = w_addr[slot_port*CW+:CW];
    link_wdata = w_next[slot_port*CW+:CW];
    if (!init_reg) begin
      link_we    = 1'b1;
      link_waddr = init_addr_reg;
      link_wdata = init_addr_reg + 1'b1;
    end else if (write_slot && w_en[slot_port] && w_link[slot_port]) begin
      link_we = 1'b1;
    end else if (append) begin
      link_we    = 1'b1;
      link_waddr = free_tail_reg;
      link_wdata = fq_head[fq_rd_reg[2:0]];
    end
  end

  tm_ram_sp #(
      .DEPTH(NCELL),
      .WIDTH(CW)
  ) u_link0 (
      .clk  (clk),
      .en   (link_we || (init_reg && slot_reg[2] && r_en[slot_port])),
      .we   (link_we),
      .addr (link_we ? link_waddr : r_addr[slot_port*CW+:CW]),
      .wdata(link_wdata),
      .rdata(link0_rdata)
  );

  tm_ram_sp #(
      .DEPTH(NCELL),
      .WIDTH(CW)
  ) u_link1 (
      .clk  (clk),
      .en   (link_we || pop),
      .we   (link_we),
      .addr (link_we ? link_waddr : free_head_now),
      .wdata(link_wdata),
      .rdata(link1_rdata)
  );

  assign r_next = link0_rdata;

  // ---------------------------------------------------------------------------
  // Free list state
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      free_head_reg  <= {CW{1'b0}};
      free_tail_reg  <= LAST_CELL;
      free_count_reg <= {(CW + 1) {1'b0}};
      pop_prev_reg   <= 1'b0;
      fq_wr_reg      <= 4'd0;
      fq_rd_reg      <= 4'd0;
      fq_rr_reg      <= 3'd0;
    end else begin
      if (!init_reg && init_addr_reg == LAST_CELL) free_count_reg <= ALL_CELLS;

      pop_prev_reg <= pop;
      if (pop_prev_reg) free_head_reg <= link1_rdata;

      if (append) begin
        free_tail_reg <= fq_tail[fq_rd_reg[2:0]];
        fq_rd_reg     <= fq_rd_reg + 1'b1;
      end
      if (init_reg)
        free_count_reg <= free_count_reg + (append ? {{(CW - 6) {1'b0}}, fq_ncells[fq_rd_reg[2:0]]} :
                                            {(CW + 1) {1'b0}}) - {{CW{1'b0}}, pop};

      if (|fq_grant) begin
        fq_wr_reg <= fq_wr_reg + 1'b1;
        fq_rr_reg <= (fq_rr_reg == NREQ - 1) ? 3'd0 : fq_rr_reg + 1'b1;
      end
    end
  end

  integer n;
  always @(posedge clk) begin
    for (n = 0; n < NREQ; n = n + 1) begin
      if (fq_grant[n]) begin
        fq_head[fq_wr_reg[2:0]]   <= fr_head[n*CW+:CW];
        fq_tail[fq_wr_reg[2:0]]   <= fr_tail[n*CW+:CW];
        fq_ncells[fq_wr_reg[2:0]] <= fr_ncells[n*7+:7];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spare FIFOs
  // ---------------------------------------------------------------------------
  reg [CW+1:0] spare_total;
  integer s;
  always @(posedge clk) begin
    for (s = 0; s < `TM_NPORT; s = s + 1) begin
      if (rst) begin
        spare_count_reg[s] <= 2'd0;
      end else begin
        case ({
          pop && pop_port == s[1:0], spare_take[s] && spare_count_reg[s] != 0
        })
          2'b10: begin
            if (spare_count_reg[s] == 0) spare0_reg[s] <= free_head_now;
            else spare1_reg[s] <= free_head_now;
            spare_count_reg[s] <= spare_count_reg[s] + 1'b1;
          end
          2'b01: begin
            spare0_reg[s]      <= spare1_reg[s];
            spare_count_reg[s] <= spare_count_reg[s] - 1'b1;
          end
          2'b11: begin
            if (spare_count_reg[s] == 1) spare0_reg[s] <= free_head_now;
            else begin
              spare0_reg[s] <= spare1_reg[s];
              spare1_reg[s] <= free_head_now;
            end
          end
          default: ;
        endcase
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < `TM_NPORT; g = g + 1) begin : g_spare
      assign spare_valid[g]       = (spare_count_reg[g] != 0);
      assign spare_cell[g*CW+:CW] = spare0_reg[g];
    end
  endgenerate

  always @(*) begin
    spare_total = {(CW + 2) {1'b0}};
    for (s = 0; s < `TM_NPORT; s = s + 1) spare_total = spare_total + {{CW{1'b0}}, spare_count_reg[s]};
  end

  assign free_cells = free_count_reg + spare_total[CW:0];

endmodule
