// =============================================================================
// tm_sup_tx.v : supervision interval, proxy walker and frame builder
// =============================================================================
`include "tm_defs.vh"

module tm_sup_tx (
    input wire clk,
    input wire rst,

    // configuration
    input wire                   cfg_tx_enable,
    input wire                   cfg_proxy_enable,
    input wire [ `TM_MODE_W-1:0] cfg_mode,
    input wire [            7:0] cfg_dest_byte,
    input wire [           31:0] cfg_interval,
    input wire [           47:0] cfg_own_mac,
    input wire [`TM_CLASS_W-1:0] cfg_sup_class,
    input wire                   flush,

    // proxy entry reads through the table
    output wire        walk_req,
    output wire [ 7:0] walk_index,
    input  wire        walk_done,
    input  wire [ 7:0] walk_done_index,
    input  wire        walk_proxy,
    input  wire [47:0] walk_mac,

    // supervision frames
    output wire [`TM_DATA_W-1:0] m_sup_tdata,
    output wire [`TM_KEEP_W-1:0] m_sup_tkeep,
    output wire                  m_sup_tlast,
    output wire [ `TM_HTX_W-1:0] m_sup_tuser,
    output wire                  m_sup_tvalid,
    input  wire                  m_sup_tready,

    output wire [15:0] seq,
    output wire        ev_tx
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [3:0] LAST_OWN = 4'd6;
  localparam [3:0] LAST_PROXY = 4'd8;
  localparam [7:0] LAST_ENTRY = 8'd255;

  localparam [7:0] TLV_HSR = 8'd23;
  localparam [7:0] TLV_PRP = 8'd20;
  localparam [7:0] TLV_REDBOX = 8'd30;
  localparam [7:0] TLV_LENGTH = 8'd6;
  localparam [15:0] PATH_VERSION = 16'h0001;
  localparam [15:0] ETHER_TYPE = `TM_ETYPE_PRP_SUP;
  localparam [31:0] DA_HIGH = 32'h004E_1501;
  localparam [7:0] DA_BYTE_4 = 8'h01;

  // ===========================================================================
  // Interval timer
  // ===========================================================================
  // The limits are registered a cycle behind their settings, so each compare
  // is a plain 32-bit or 24-bit compare against a register.
  reg  [31:0] interval_limit_reg;
  reg  [23:0] step_limit_reg;
  reg  [31:0] interval_count_reg;
  reg  [23:0] step_count_reg;

  wire [23:0] step = cfg_interval[31:8];
  wire        interval_end = (interval_count_reg >= interval_limit_reg);
  wire        step_end = (step_count_reg >= step_limit_reg);
  wire        redbox = (cfg_mode == `TM_MODE_REDBOX_SAN) | (cfg_mode == `TM_MODE_REDBOX_PRP);
  wire        proxy_on = cfg_tx_enable & cfg_proxy_enable & redbox;
  wire        own_fire = cfg_tx_enable & interval_end;

  always @(posedge clk) begin
    if (rst) begin
      interval_limit_reg <= 32'hFFFF_FFFF;
      step_limit_reg     <= 24'hFF_FFFF;
      interval_count_reg <= 32'd0;
      step_count_reg     <= 24'd0;
    end else begin
      interval_limit_reg <= (cfg_interval == 32'd0) ? 32'd0 : cfg_interval - 32'd1;
      step_limit_reg     <= (step == 24'd0) ? 24'd0 : step - 24'd1;
      if (!cfg_tx_enable || own_fire) interval_count_reg <= 32'd0;
      else interval_count_reg <= interval_count_reg + 32'd1;
      if (own_fire || step_end) step_count_reg <= 24'd0;
      else step_count_reg <= step_count_reg + 24'd1;
    end
  end

  // ===========================================================================
  // Proxy walker
  // ===========================================================================
  reg         walk_active_reg;
  reg         walk_due_reg;
  reg  [ 7:0] walk_index_reg;
  reg         own_pending_reg;
  reg         proxy_pending_reg;
  reg  [47:0] proxy_mac_reg;

  // a result for an index the walker has left behind is dropped
  wire        walk_accept = walk_done & (walk_done_index == walk_index_reg) & walk_active_reg;

  always @(posedge clk) begin
    if (rst) begin
      walk_active_reg <= 1'b0;
      walk_due_reg    <= 1'b0;
      walk_index_reg  <= 8'd0;
    end else if (!proxy_on || flush) begin
      walk_active_reg <= 1'b0;
      walk_due_reg    <= 1'b0;
    end else if (own_fire) begin
      walk_active_reg <= 1'b1;
      walk_due_reg    <= 1'b1;
      walk_index_reg  <= 8'd0;
    end else begin
      if (walk_accept) begin
        walk_due_reg   <= 1'b0;
        walk_index_reg <= walk_index_reg + 8'd1;
        if (walk_index_reg == LAST_ENTRY) walk_active_reg <= 1'b0;
      end
      if (step_end && walk_active_reg) walk_due_reg <= 1'b1;
    end
  end

  assign walk_req   = walk_active_reg & walk_due_reg & !proxy_pending_reg;
  assign walk_index = walk_index_reg;

  // ===========================================================================
  // Frame builder
  // ===========================================================================
  reg         busy_reg;
  reg  [ 3:0] beat_reg;
  reg         kind_proxy_reg;
  reg  [47:0] announced_reg;
  reg  [47:0] own_mac_reg;
  reg  [ 7:0] dest_reg;
  reg  [ 7:0] tlv_reg;
  reg  [ 2:0] class_reg;
  reg  [15:0] seq_reg;
  reg         ev_tx_reg;

  wire        start_own = !busy_reg & own_pending_reg;
  wire        start_proxy = !busy_reg & !own_pending_reg & proxy_pending_reg & proxy_on;
  wire [ 3:0] last_beat = kind_proxy_reg ? LAST_PROXY : LAST_OWN;
  wire        beat_take = busy_reg & m_sup_tready;
  wire        frame_end = beat_take & (beat_reg == last_beat);

  always @(posedge clk) begin
    if (rst) begin
      own_pending_reg   <= 1'b0;
      proxy_pending_reg <= 1'b0;
      busy_reg          <= 1'b0;
      beat_reg          <= 4'd0;
      kind_proxy_reg    <= 1'b0;
      seq_reg           <= 16'd0;
      ev_tx_reg         <= 1'b0;
    end else begin
      ev_tx_reg <= frame_end;

      // pending frames
      if (!cfg_tx_enable) own_pending_reg <= 1'b0;
      else if (own_fire) own_pending_reg <= 1'b1;
      else if (start_own) own_pending_reg <= 1'b0;
      if (!proxy_on || flush || start_proxy) proxy_pending_reg <= 1'b0;
      else if (walk_accept && walk_proxy) proxy_pending_reg <= 1'b1;

      // beats
      if (start_own || start_proxy) begin
        busy_reg       <= 1'b1;
        beat_reg       <= 4'd0;
        kind_proxy_reg <= start_proxy;
      end else if (frame_end) begin
        busy_reg <= 1'b0;
        seq_reg  <= seq_reg + 16'd1;
      end else if (beat_take) begin
        beat_reg <= beat_reg + 4'd1;
      end
    end
  end

  // fields are taken whole at the start, so a register write never splits a frame
  always @(posedge clk) begin
    if (walk_accept && walk_proxy) proxy_mac_reg <= walk_mac;
    if (start_own || start_proxy) begin
      announced_reg <= start_proxy ? proxy_mac_reg : cfg_own_mac;
      own_mac_reg   <= cfg_own_mac;
      dest_reg      <= cfg_dest_byte;
      tlv_reg       <= (cfg_mode == `TM_MODE_DANP) ? TLV_PRP : TLV_HSR;
      class_reg     <= cfg_sup_class;
    end
  end

  // ===========================================================================
  // Beat words, frame byte 0 in bits 7:0
  // ===========================================================================
  reg [31:0] word;

  always @(*) begin
    case (beat_reg)
      4'd0: word = DA_HIGH;
      4'd1: word = {own_mac_reg[39:32], own_mac_reg[47:40], dest_reg, DA_BYTE_4};
      4'd2: word = {own_mac_reg[7:0], own_mac_reg[15:8], own_mac_reg[23:16], own_mac_reg[31:24]};
      4'd3: word = {PATH_VERSION[7:0], PATH_VERSION[15:8], ETHER_TYPE[7:0], ETHER_TYPE[15:8]};
      4'd4: word = {TLV_LENGTH, tlv_reg, seq_reg[7:0], seq_reg[15:8]};
      4'd5:
      word = {announced_reg[23:16], announced_reg[31:24], announced_reg[39:32], announced_reg[47:40]};
      4'd6:
      word = kind_proxy_reg ? {TLV_LENGTH, TLV_REDBOX, announced_reg[7:0], announced_reg[15:8]} :
          {16'd0, announced_reg[7:0], announced_reg[15:8]};
      4'd7: word = {own_mac_reg[23:16], own_mac_reg[31:24], own_mac_reg[39:32], own_mac_reg[47:40]};
      default: word = {16'd0, own_mac_reg[7:0], own_mac_reg[15:8]};
    endcase
  end

  // sideband of a redundant host send: no port mask, no report, tag 0
  wire [`TM_HTX_W-1:0] user;

  assign user[`TM_TUSER_SOF]     = (beat_reg == 4'd0);
  assign user[`TM_TUSER_BAD]     = 1'b0;
  assign user[`TM_HTX_MASK]      = 4'd0;
  assign user[`TM_HTX_CLASS]     = class_reg;
  assign user[`TM_HTX_REDUNDANT] = 1'b1;
  assign user[`TM_HTX_TS_REQ]    = 1'b0;
  assign user[`TM_HTX_TAG]       = 8'd0;

  assign m_sup_tdata  = word;
  assign m_sup_tkeep  = {`TM_KEEP_W{1'b1}};
  assign m_sup_tlast  = (beat_reg == last_beat);
  assign m_sup_tuser  = user;
  assign m_sup_tvalid = busy_reg;

  assign seq          = seq_reg;
  assign ev_tx        = ev_tx_reg;

endmodule
