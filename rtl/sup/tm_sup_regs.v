// =============================================================================
// tm_sup_regs.v : supervision registers and time base
// =============================================================================
`include "tm_defs.vh"

module tm_sup_regs (
    input wire clk,
    input wire rst,

    // unit register bus, addresses with the byte offset cleared
    input  wire        reg_wr_valid,
    input  wire [15:0] reg_wr_addr,
    input  wire [31:0] reg_wr_data,
    input  wire [ 3:0] reg_wr_strb,
    input  wire        reg_rd_valid,
    input  wire [15:0] reg_rd_addr,
    output wire        reg_rd_hit,
    output wire [31:0] reg_rd_data,

    // configuration
    output wire        cfg_tx_enable,
    output wire        cfg_table_enable,
    output wire        cfg_proxy_enable,
    output wire [ 7:0] cfg_dest_byte,
    output wire [31:0] cfg_interval,
    output wire [14:0] cfg_forget,
    output wire [14:0] cfg_break,

    // time base
    output wire [15:0] now,
    output wire        sweep_tick,

    // host read window
    output wire        host_read,
    output wire [ 7:0] host_index,
    input  wire        node_latched,
    input  wire        node_valid,
    input  wire        node_proxy,
    input  wire        node_one_path,
    input  wire [47:0] node_mac,
    input  wire [15:0] node_seen_a,
    input  wire [15:0] node_seen_b,

    // status
    input wire [ 8:0] node_count,
    input wire        own_one_path,
    input wire [15:0] seq
);

  // ===========================================================================
  // Register offsets and reset values
  // ===========================================================================
  localparam [15:0] ADDR_SUP_CTRL = 16'h0900;
  localparam [15:0] ADDR_SUP_INTERVAL = 16'h0904;
  localparam [15:0] ADDR_SUP_UNIT = 16'h0908;
  localparam [15:0] ADDR_SUP_FORGET = 16'h090C;
  localparam [15:0] ADDR_SUP_BREAK = 16'h0910;
  localparam [15:0] ADDR_SUP_SWEEP = 16'h0914;
  localparam [15:0] ADDR_NODE_INDEX = 16'h0918;
  localparam [15:0] ADDR_NODE_INFO = 16'h091C;
  localparam [15:0] ADDR_NODE_MAC_LO = 16'h0920;
  localparam [15:0] ADDR_NODE_SEEN = 16'h0924;
  localparam [15:0] ADDR_NODE_COUNT = 16'h0928;
  localparam [15:0] ADDR_SUP_STATUS = 16'h092C;
  localparam [15:0] ADDR_SUP_TIME = 16'h0930;
  localparam [15:0] ADDR_SUP_SEQ = 16'h0934;
  localparam [9:0] REGION_SUP = 10'h024;  // 0900 to 093F, [15:6]
  localparam [3:0] LAST_WORD = 4'd13;

  localparam [31:0] INTERVAL_RESET = 32'h2540_BE40;
  localparam [23:0] UNIT_RESET = 24'h09_8968;
  localparam [14:0] FORGET_RESET = 15'h7530;
  localparam [14:0] BREAK_RESET = 15'h0BB8;
  localparam [23:0] SWEEP_RESET = 24'h01_0000;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  wire [31:0] strb_mask = {{8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}};
  wire [15:0] wa = reg_wr_addr;
  wire [31:0] wd = reg_wr_data;

  `include "tm_reg_write.vh"

  reg  [ 2:0] ctrl_bits_reg;
  reg  [ 7:0] dest_reg;
  reg  [31:0] interval_reg;
  reg  [23:0] unit_reg;
  reg  [14:0] forget_reg;
  reg  [14:0] break_reg;
  reg  [23:0] sweep_reg;
  reg  [ 7:0] index_reg;

  wire        index_write = wr_hit(reg_wr_valid, wa, ADDR_NODE_INDEX);
  wire [ 7:0] index_new = `TM_WRITE(index_reg, 7, 0);

  always @(posedge clk) begin
    if (rst) begin
      ctrl_bits_reg <= 3'd0;
      dest_reg      <= 8'd0;
      interval_reg  <= INTERVAL_RESET;
      unit_reg      <= UNIT_RESET;
      forget_reg    <= FORGET_RESET;
      break_reg     <= BREAK_RESET;
      sweep_reg     <= SWEEP_RESET;
      index_reg     <= 8'd0;
    end else begin
      if (wr_hit(reg_wr_valid, wa, ADDR_SUP_CTRL)) begin
        ctrl_bits_reg <= `TM_WRITE(ctrl_bits_reg, 2, 0);
        dest_reg      <= `TM_WRITE(dest_reg, 15, 8);
      end
      if (wr_hit(reg_wr_valid, wa, ADDR_SUP_INTERVAL)) interval_reg <= `TM_WRITE(interval_reg, 31, 0);
      if (wr_hit(reg_wr_valid, wa, ADDR_SUP_UNIT)) unit_reg <= `TM_WRITE(unit_reg, 23, 0);
      if (wr_hit(reg_wr_valid, wa, ADDR_SUP_FORGET)) forget_reg <= `TM_WRITE(forget_reg, 14, 0);
      if (wr_hit(reg_wr_valid, wa, ADDR_SUP_BREAK)) break_reg <= `TM_WRITE(break_reg, 14, 0);
      if (wr_hit(reg_wr_valid, wa, ADDR_SUP_SWEEP)) sweep_reg <= `TM_WRITE(sweep_reg, 23, 0);
      if (index_write) index_reg <= index_new;
    end
  end

  `undef TM_WRITE

  // ===========================================================================
  // Time unit and sweep timer
  // ===========================================================================
  reg  [23:0] unit_limit_reg;
  reg  [23:0] unit_count_reg;
  reg  [15:0] time_reg;
  reg  [23:0] sweep_limit_reg;
  reg  [23:0] sweep_count_reg;
  reg         sweep_tick_reg;

  wire        unit_end = (unit_count_reg >= unit_limit_reg);
  wire        sweep_end = (sweep_count_reg >= sweep_limit_reg);

  always @(posedge clk) begin
    if (rst) begin
      unit_limit_reg  <= UNIT_RESET - 24'd1;
      unit_count_reg  <= 24'd0;
      time_reg        <= 16'd0;
      sweep_limit_reg <= SWEEP_RESET - 24'd1;
      sweep_count_reg <= 24'd0;
      sweep_tick_reg  <= 1'b0;
    end else begin
      unit_limit_reg  <= (unit_reg == 24'd0) ? 24'd0 : unit_reg - 24'd1;
      sweep_limit_reg <= (sweep_reg == 24'd0) ? 24'd0 : sweep_reg - 24'd1;
      unit_count_reg  <= unit_end ? 24'd0 : unit_count_reg + 24'd1;
      sweep_count_reg <= sweep_end ? 24'd0 : sweep_count_reg + 24'd1;
      sweep_tick_reg  <= sweep_end;
      if (unit_end) time_reg <= time_reg + 16'd1;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  // The word is chosen by address bits 5:2 alone, in parallel with the region
  // compare, to keep the same-cycle read short.
  reg  [31:0] word;
  wire        in_region = (reg_rd_addr[15:6] == REGION_SUP) & (reg_rd_addr[5:2] <= LAST_WORD) &
                          (reg_rd_addr[1:0] == 2'b00);

  always @(*) begin
    case (reg_rd_addr[5:2])
      ADDR_SUP_CTRL[5:2]:     word = {16'd0, dest_reg, 5'd0, ctrl_bits_reg};
      ADDR_SUP_INTERVAL[5:2]: word = interval_reg;
      ADDR_SUP_UNIT[5:2]:     word = {8'd0, unit_reg};
      ADDR_SUP_FORGET[5:2]:   word = {17'd0, forget_reg};
      ADDR_SUP_BREAK[5:2]:    word = {17'd0, break_reg};
      ADDR_SUP_SWEEP[5:2]:    word = {8'd0, sweep_reg};
      ADDR_NODE_INDEX[5:2]:   word = {24'd0, index_reg};
      ADDR_NODE_INFO[5:2]:
      word = {node_latched, 12'd0, node_one_path, node_proxy, node_valid, node_mac[47:32]};
      ADDR_NODE_MAC_LO[5:2]:  word = node_mac[31:0];
      ADDR_NODE_SEEN[5:2]:    word = {node_seen_b, node_seen_a};
      ADDR_NODE_COUNT[5:2]:   word = {23'd0, node_count};
      ADDR_SUP_STATUS[5:2]:   word = {31'd0, own_one_path};
      ADDR_SUP_TIME[5:2]:     word = {16'd0, time_reg};
      ADDR_SUP_SEQ[5:2]:      word = {16'd0, seq};
      default:                word = 32'd0;
    endcase
  end

  assign reg_rd_hit       = reg_rd_valid & in_region;
  assign reg_rd_data      = in_region ? word : 32'd0;
  assign cfg_tx_enable    = ctrl_bits_reg[0];
  assign cfg_table_enable = ctrl_bits_reg[1];
  assign cfg_proxy_enable = ctrl_bits_reg[2];
  assign cfg_dest_byte    = dest_reg;
  assign cfg_interval     = interval_reg;
  assign cfg_forget       = forget_reg;
  assign cfg_break        = break_reg;
  assign now              = time_reg;
  assign sweep_tick       = sweep_tick_reg;
  assign host_read        = index_write;
  assign host_index       = index_new;

endmodule
