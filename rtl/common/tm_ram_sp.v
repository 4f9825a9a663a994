// =============================================================================
// tm_ram_sp.v : single-port RAM wrapper, read-first
// =============================================================================

module tm_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef TM_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam KIND_256X256 = 0;
  localparam KIND_2048X39 = 1;
  localparam KIND_128X64 = 2;
  localparam KIND_64X256 = 3;

  localparam KIND = (WIDTH <= 39 && DEPTH > 128) ? KIND_2048X39 :
                    (DEPTH <= 64)                ? KIND_64X256 :
                    (DEPTH <= 128 && WIDTH <= 64) ? KIND_128X64 : KIND_256X256;

  localparam MACRO_DEPTH = (KIND == KIND_2048X39) ? 2048 :
                           (KIND == KIND_64X256)  ? 64 :
                           (KIND == KIND_128X64)  ? 128 : 256;
  localparam MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 : (KIND == KIND_128X64) ? 64 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_W = COLS * MACRO_WIDTH;

  generate
    if (!USE_MACRO) begin : g_array

      // -----------------------------------------------------------------------
      // Behavioral array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          rdata_reg <= mem[addr];
          if (we) mem[addr] <= wdata;
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macro

      // -----------------------------------------------------------------------
      // Macro tiles
      // -----------------------------------------------------------------------
      wire [      WIDE_W-1:0] wdata_wide;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row;
      reg  [       ROW_W-1:0] row_reg;
      wire [ ROWS*WIDE_W-1:0] rd_rows;

      assign wdata_wide[WIDTH-1:0] = wdata;
      if (WIDE_W > WIDTH) begin : g_pad
        assign wdata_wide[WIDE_W-1:WIDTH] = {(WIDE_W - WIDTH) {1'b0}};
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row        = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
        assign macro_addr = addr;
        assign row        = 1'b0;
      end else begin : g_short
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row        = 1'b0;
      end

      // row of the last read picks the output
      always @(posedge clk) begin
        if (en) row_reg <= row;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en = en && (row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] wd = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] rd;
          if (KIND == KIND_2048X39) begin : g_m
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else if (KIND == KIND_64X256) begin : g_m
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else if (KIND == KIND_128X64) begin : g_m
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else begin : g_m
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          assign rd_rows[r*WIDE_W+c*MACRO_WIDTH+:MACRO_WIDTH] = rd;
        end
      end

      wire [WIDE_W-1:0] rd_sel = rd_rows[row_reg*WIDE_W+:WIDE_W];
      assign rdata = rd_sel[WIDTH-1:0];

    end
  endgenerate

endmodule
