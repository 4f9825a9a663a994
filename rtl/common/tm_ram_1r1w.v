// =============================================================================
// tm_ram_1r1w.v : one-read one-write RAM wrapper, old data on collision
// =============================================================================

module tm_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef TM_ASAP7_MACROS
  // A narrow array of 4,096 bits or more is packed, several entries to a
  // register file row, and written through the row's bit mask.
  localparam USE_PACK = (WIDTH == 1 || WIDTH == 2 || WIDTH == 4 || WIDTH == 8 || WIDTH == 16) &&
                        (DEPTH * WIDTH >= 4096);
  localparam USE_MACRO = (DEPTH * WIDTH > 4096) && !USE_PACK;
`else
  localparam USE_PACK = 0;
  localparam USE_MACRO = 0;
`endif

  // ---------------------------------------------------------------------------
  // Register file choice
  // ---------------------------------------------------------------------------
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_W = COLS * MACRO_WIDTH;

  // packed layout: entries per 64-bit row and rows of the array
  localparam PER_ROW = (WIDTH <= 32) ? 64 / WIDTH : 1;
  localparam SLOT_W = (PER_ROW > 1) ? $clog2(PER_ROW) : 1;
  localparam PACK_ROWS = (DEPTH + PER_ROW - 1) / PER_ROW;
  localparam PACK_DEPTH = (PACK_ROWS <= 64) ? 64 : 128;
  localparam PACK_ADDR_W = $clog2(PACK_DEPTH);
  localparam PACK_TILES = (PACK_ROWS + PACK_DEPTH - 1) / PACK_DEPTH;
  localparam TILE_W = (PACK_TILES > 1) ? $clog2(PACK_TILES) : 1;

  generate
    if (USE_PACK) begin : g_packed

      // -----------------------------------------------------------------------
      // Packed register file tiles
      // -----------------------------------------------------------------------
      wire [     SLOT_W-1:0] wr_slot = wr_addr[SLOT_W-1:0];
      wire [     SLOT_W-1:0] rd_slot = rd_addr[SLOT_W-1:0];
      wire [PACK_ADDR_W-1:0] wr_line = wr_addr[SLOT_W+:PACK_ADDR_W];
      wire [PACK_ADDR_W-1:0] rd_line = rd_addr[SLOT_W+:PACK_ADDR_W];
      wire [     TILE_W-1:0] wr_tile;
      wire [     TILE_W-1:0] rd_tile;
      reg  [     TILE_W-1:0] rd_tile_reg;
      reg  [     SLOT_W-1:0] rd_slot_reg;
      wire [           63:0] wr_wide = {PER_ROW{wr_data}};
      wire [           63:0] wr_mask = {{(64 - WIDTH) {1'b0}}, {WIDTH{1'b1}}} << (wr_slot * WIDTH);
      wire [PACK_TILES*64-1:0] rd_tiles;

      if (PACK_TILES > 1) begin : g_tiles
        assign wr_tile = wr_addr[SLOT_W+PACK_ADDR_W+:TILE_W];
        assign rd_tile = rd_addr[SLOT_W+PACK_ADDR_W+:TILE_W];
      end else begin : g_one_tile
        assign wr_tile = 1'b0;
        assign rd_tile = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_tile_reg <= rd_tile;
          rd_slot_reg <= rd_slot;
        end
      end

      genvar t;
      for (t = 0; t < PACK_TILES; t = t + 1) begin : g_tile
        wire tile_wr_en = wr_en && (wr_tile == t);
        wire tile_rd_en = rd_en && (rd_tile == t);
        wire [63:0] rd;
        if (PACK_DEPTH == 64) begin : g_m
          fakeregfile_64x64 u_rf (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (rd_line),
              .rdata_out(rd),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (wr_line),
              .wdata_in (wr_wide),
              .wmask_in (wr_mask)
          );
        end else begin : g_m
          fakeregfile_128x64 u_rf (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (rd_line),
              .rdata_out(rd),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (wr_line),
              .wdata_in (wr_wide),
              .wmask_in (wr_mask)
          );
        end
        assign rd_tiles[t*64+:64] = rd;
      end

      wire [63:0] rd_line_data = rd_tiles[rd_tile_reg*64+:64];
      assign rd_data = rd_line_data[rd_slot_reg*WIDTH+:WIDTH];

    end else if (!USE_MACRO) begin : g_array

      // -----------------------------------------------------------------------
      // Behavioral array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (rd_en) rd_data_reg <= mem[rd_addr];
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macro

      // -----------------------------------------------------------------------
      // Register file tiles
      // -----------------------------------------------------------------------
      wire [      WIDE_W-1:0] wr_data_wide;
      wire [MACRO_ADDR_W-1:0] wr_macro_addr;
      wire [MACRO_ADDR_W-1:0] rd_macro_addr;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      reg  [       ROW_W-1:0] rd_row_reg;
      wire [ ROWS*WIDE_W-1:0] rd_rows;

      assign wr_data_wide[WIDTH-1:0] = wr_data;
      if (WIDE_W > WIDTH) begin : g_pad
        assign wr_data_wide[WIDE_W-1:WIDTH] = {(WIDE_W - WIDTH) {1'b0}};
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row        = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row        = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
        assign wr_macro_addr = wr_addr;
        assign rd_macro_addr = rd_addr;
        assign wr_row        = 1'b0;
        assign rd_row        = 1'b0;
      end else begin : g_short
        assign wr_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row        = 1'b0;
        assign rd_row        = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) rd_row_reg <= rd_row;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == r);
        wire row_rd_en = rd_en && (rd_row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] rd;
          if (MACRO_DEPTH == 64) begin : g_m
            fakeregfile_64x64 u_rf (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_macro_addr),
                .rdata_out(rd),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_m
            fakeregfile_128x64 u_rf (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_macro_addr),
                .rdata_out(rd),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          assign rd_rows[r*WIDE_W+c*MACRO_WIDTH+:MACRO_WIDTH] = rd;
        end
      end

      wire [WIDE_W-1:0] rd_sel = rd_rows[rd_row_reg*WIDE_W+:WIDE_W];
      assign rd_data = rd_sel[WIDTH-1:0];

    end
  endgenerate

endmodule
