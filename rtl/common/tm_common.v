// =============================================================================
// tm_common.v : wrappers at the RAM shapes the block uses
// =============================================================================

module tm_common (
    input wire clk,
    input wire rst,
    input wire cell_en,
    input wire cell_we,
    input wire [7:0] cell_addr,
    input wire [511:0] cell_wdata,
    output wire [511:0] cell_rdata,
    input wire link_en,
    input wire link_we,
    input wire [10:0] link_addr,
    input wire [38:0] link_wdata,
    output wire [38:0] link_rdata,
    input wire dup_en,
    input wire dup_we,
    input wire [7:0] dup_addr,
    input wire [819:0] dup_wdata,
    output wire [819:0] dup_rdata,
    input wire deep_en,
    input wire deep_we,
    input wire [11:0] deep_addr,
    input wire [19:0] deep_wdata,
    output wire [19:0] deep_rdata,
    input wire small_en,
    input wire small_we,
    input wire [5:0] small_addr,
    input wire [31:0] small_wdata,
    output wire [31:0] small_rdata,
    input wire rf_wr_en,
    input wire [7:0] rf_wr_addr,
    input wire [71:0] rf_wr_data,
    input wire rf_rd_en,
    input wire [7:0] rf_rd_addr,
    output wire [71:0] rf_rd_data,
    input wire small_rf_wr_en,
    input wire [4:0] small_rf_wr_addr,
    input wire [31:0] small_rf_wr_data,
    input wire small_rf_rd_en,
    input wire [4:0] small_rf_rd_addr,
    output wire [31:0] small_rf_rd_data,
    input wire narrow_rf_wr_en,
    input wire [10:0] narrow_rf_wr_addr,
    input wire [1:0] narrow_rf_wr_data,
    input wire narrow_rf_rd_en,
    input wire [10:0] narrow_rf_rd_addr,
    output wire [1:0] narrow_rf_rd_data,
    input wire [2:0] sync_d,
    output wire [2:0] sync_q
);

  tm_ram_sp #(
      .DEPTH(256),
      .WIDTH(512)
  ) u_cell (
      .clk  (clk),
      .en   (cell_en),
      .we   (cell_we),
      .addr (cell_addr),
      .wdata(cell_wdata),
      .rdata(cell_rdata)
  );

  tm_ram_sp #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_link (
      .clk  (clk),
      .en   (link_en),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  tm_ram_sp #(
      .DEPTH(256),
      .WIDTH(820)
  ) u_dup (
      .clk  (clk),
      .en   (dup_en),
      .we   (dup_we),
      .addr (dup_addr),
      .wdata(dup_wdata),
      .rdata(dup_rdata)
  );

  tm_ram_sp #(
      .DEPTH(4096),
      .WIDTH(20)
  ) u_deep (
      .clk  (clk),
      .en   (deep_en),
      .we   (deep_we),
      .addr (deep_addr),
      .wdata(deep_wdata),
      .rdata(deep_rdata)
  );

  tm_ram_sp #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_small (
      .clk  (clk),
      .en   (small_en),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .rdata(small_rdata)
  );

  tm_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(72)
  ) u_rf (
      .clk    (clk),
      .wr_en  (rf_wr_en),
      .wr_addr(rf_wr_addr),
      .wr_data(rf_wr_data),
      .rd_en  (rf_rd_en),
      .rd_addr(rf_rd_addr),
      .rd_data(rf_rd_data)
  );

  tm_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(32)
  ) u_small_rf (
      .clk    (clk),
      .wr_en  (small_rf_wr_en),
      .wr_addr(small_rf_wr_addr),
      .wr_data(small_rf_wr_data),
      .rd_en  (small_rf_rd_en),
      .rd_addr(small_rf_rd_addr),
      .rd_data(small_rf_rd_data)
  );

  tm_ram_1r1w #(
      .DEPTH(2048),
      .WIDTH(2)
  ) u_narrow_rf (
      .clk    (clk),
      .wr_en  (narrow_rf_wr_en),
      .wr_addr(narrow_rf_wr_addr),
      .wr_data(narrow_rf_wr_data),
      .rd_en  (narrow_rf_rd_en),
      .rd_addr(narrow_rf_rd_addr),
      .rd_data(narrow_rf_rd_data)
  );

  tm_sync_2ff #(
      .WIDTH(3)
  ) u_sync (
      .clk(clk),
      .rst(rst),
      .d  (sync_d),
      .q  (sync_q)
  );

endmodule
