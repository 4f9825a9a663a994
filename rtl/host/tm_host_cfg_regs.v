// =============================================================================
// tm_host_cfg_regs.v : forwarding, class and queue configuration registers
// =============================================================================
`include "tm_defs.vh"

module tm_host_cfg_regs (
    input wire clk,
    input wire rst,

    // register write, one cycle, address with the byte offset cleared
    input wire        wr_valid,
    input wire [15:0] wr_addr,
    input wire [31:0] wr_data,
    input wire [ 3:0] wr_strb,

    // register read, combinational on the address
    input  wire [15:0] rd_addr,
    output reg         rd_hit,
    output reg  [31:0] rd_data,

    // configuration
    output wire [              `TM_NPORT-1:0] cfg_port_enable,
    output wire [             `TM_MODE_W-1:0] cfg_mode,
    output wire [                       47:0] cfg_own_mac,
    output wire [              `TM_LEN_W-1:0] cfg_max_len,
    output wire [                       15:0] cfg_aging,
    output wire [                       15:0] cfg_suppress_age,
    output wire [            `TM_CLASS_W-1:0] cfg_ptp_class,
    output wire [            `TM_CLASS_W-1:0] cfg_sup_class,
    output wire [                   4*49-1:0] cfg_host_addr,
    output wire [                   4*27-1:0] cfg_pcp_map,
    output wire [            `TM_NPORT*4-1:0] cfg_strict,
    output wire [`TM_NPORT*`TM_NCLASS*16-1:0] cfg_quantum,
    output wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    output wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit,
    output wire [            2*`TM_LAT_W-1:0] cfg_phy_rx_lat,
    output wire [            2*`TM_LAT_W-1:0] cfg_phy_tx_lat,

    // modes and trailer
    output wire        cfg_prp_keep,
    output wire        cfg_redbox_lan,
    output wire [ 2:0] cfg_netid,
    output wire [15:0] cfg_skew_time,
    output wire        mode_sweep,
    output wire        ctrl_ignored,
    output wire        ctrl_refused
);

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam [15:0] ADDR_CTRL = 16'h000C;
  localparam [15:0] ADDR_OWN_MAC_LO = 16'h0010;
  localparam [15:0] ADDR_OWN_MAC_HI = 16'h0014;
  localparam [15:0] ADDR_MAX_LEN = 16'h0018;
  localparam [15:0] ADDR_AGING = 16'h001C;
  localparam [15:0] ADDR_SUPPRESS_AGE = 16'h0020;
  localparam [15:0] ADDR_SPECIAL_CLASS = 16'h0024;
  localparam [15:0] ADDR_PRP_CFG = 16'h002C;
  localparam [15:0] ADDR_SKEW_TIME = 16'h0030;
  localparam [15:0] ADDR_PHY_RX_LAT_A = 16'h0180;
  localparam [15:0] ADDR_PHY_TX_LAT_A = 16'h0184;
  localparam [15:0] ADDR_PHY_RX_LAT_B = 16'h0190;
  localparam [15:0] ADDR_PHY_TX_LAT_B = 16'h0194;

  // regions, matched on the upper address bits
  localparam [10:0] REGION_HOST_ADDR = 11'h002;  // 0040 to 005F, [15:5]
  localparam [11:0] REGION_PCP_MAP = 12'h006;  // 0060 to 006F, [15:4]
  localparam [11:0] REGION_STRICT = 12'h007;  // 0070 to 007F, [15:4]
  localparam [8:0] REGION_QUANTUM = 9'h001;  // 0080 to 00FF, [15:7]
  localparam [8:0] REGION_QUEUE = 9'h002;  // 0100 to 017F, [15:7]

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam [13:0] MAX_LEN_RESET = 14'h05F8;
  localparam [15:0] AGING_RESET = 16'h0774;
  localparam [15:0] SUPPRESS_AGE_RESET = 16'h0400;
  localparam [2:0] PTP_CLASS_RESET = 3'd7;
  localparam [2:0] SUP_CLASS_RESET = 3'd7;
  localparam [26:0] PCP_MAP_RESET = 27'h00F_AC688;
  localparam [3:0] STRICT_RESET = 4'd1;
  localparam [15:0] QUANTUM_RESET = 16'h05F8;
  localparam [11:0] LIMIT_RESET = 12'd2047;
  localparam [11:0] TOP_RESERVE_RESET = `TM_TOP_RESERVE;
  localparam [15:0] SKEW_TIME_RESET = 16'd8;
  // NetId 1, because every tag a DANH node sends carries NetId 0
  localparam [6:0] PRP_CFG_RESET = 7'h10;

  localparam NQUEUE = `TM_NPORT * `TM_NCLASS;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [15:0] wa = wr_addr;
  wire [31:0] wd = wr_data;

  `include "tm_reg_write.vh"

  // ===========================================================================
  // Control and class registers
  // ===========================================================================
  reg     [ 6:0] ctrl_reg;
  reg     [31:0] own_mac_lo_reg;
  reg     [15:0] own_mac_hi_reg;
  reg     [13:0] max_len_reg;
  reg     [15:0] aging_reg;
  reg     [15:0] suppress_age_reg;
  reg     [ 2:0] ptp_class_reg;
  reg     [ 2:0] sup_class_reg;
  reg     [31:0] host_lo_reg                                           [       0:3];
  reg     [15:0] host_hi_reg                                           [       0:3];
  reg            host_valid_reg                                        [       0:3];
  reg     [26:0] pcp_map_reg                                           [       0:3];
  reg     [ 3:0] strict_reg                                            [       0:3];
  reg     [15:0] quantum_reg                                           [0:NQUEUE-1];
  reg     [11:0] reserve_reg                                           [0:NQUEUE-1];
  reg     [11:0] limit_reg                                             [0:NQUEUE-1];
  reg     [31:0] rx_lat_reg                                            [       0:1];
  reg     [31:0] tx_lat_reg                                            [       0:1];
  reg     [ 6:0] prp_cfg_reg;
  reg     [15:0] skew_time_reg;
  reg            ctrl_refused_reg;

  wire           hit_host = wr_valid & (wa[15:5] == REGION_HOST_ADDR);
  wire           hit_pcp = wr_valid & (wa[15:4] == REGION_PCP_MAP);
  wire           hit_strict = wr_valid & (wa[15:4] == REGION_STRICT);
  wire           hit_quantum = wr_valid & (wa[15:7] == REGION_QUANTUM);
  wire           hit_queue = wr_valid & (wa[15:7] == REGION_QUEUE);

  // CTRL write rule
  // The mode changes only while every port is disabled and never to a
  // reserved code. A refused write is dropped whole, because a mode change
  // that went through with its enables would run the new mode on tables
  // filled in the old one.
  wire           ctrl_write = wr_hit(wr_valid, wa, ADDR_CTRL);
  wire    [ 6:0] ctrl_new = `TM_WRITE(ctrl_reg, 6, 0);
  wire           mode_change = (ctrl_new[6:4] != ctrl_reg[6:4]);
  wire           mode_reserved = (ctrl_new[6:4] > `TM_MODE_QUADBOX);
  wire           ctrl_accept = ~mode_reserved & (~mode_change | (ctrl_reg[3:0] == 4'd0));

  assign mode_sweep   = ctrl_write & ctrl_accept & mode_change;
  assign ctrl_ignored = ctrl_write & ~ctrl_accept;

  integer        n;
  always @(posedge clk) begin
    if (rst) begin
      ctrl_refused_reg <= 1'b0;
      prp_cfg_reg      <= PRP_CFG_RESET;
      skew_time_reg    <= SKEW_TIME_RESET;
    end else begin
      if (ctrl_write) ctrl_refused_reg <= ~ctrl_accept;
      if (wr_hit(wr_valid, wa, ADDR_PRP_CFG))
        prp_cfg_reg <= `TM_WRITE(prp_cfg_reg, 6, 0) & 7'b111_0011;
      if (wr_hit(wr_valid, wa, ADDR_SKEW_TIME)) skew_time_reg <= `TM_WRITE(skew_time_reg, 15, 0);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg         <= 7'd0;
      own_mac_lo_reg   <= 32'd0;
      own_mac_hi_reg   <= 16'd0;
      max_len_reg      <= MAX_LEN_RESET;
      aging_reg        <= AGING_RESET;
      suppress_age_reg <= SUPPRESS_AGE_RESET;
      ptp_class_reg    <= PTP_CLASS_RESET;
      sup_class_reg    <= SUP_CLASS_RESET;
    end else begin
      if (ctrl_write && ctrl_accept) ctrl_reg <= ctrl_new;
      if (wr_hit(wr_valid, wa, ADDR_OWN_MAC_LO)) own_mac_lo_reg <= `TM_WRITE(own_mac_lo_reg, 31, 0);
      if (wr_hit(wr_valid, wa, ADDR_OWN_MAC_HI)) own_mac_hi_reg <= `TM_WRITE(own_mac_hi_reg, 15, 0);
      if (wr_hit(wr_valid, wa, ADDR_MAX_LEN)) max_len_reg <= `TM_WRITE(max_len_reg, 13, 0);
      if (wr_hit(wr_valid, wa, ADDR_AGING)) aging_reg <= `TM_WRITE(aging_reg, 15, 0);
      if (wr_hit(wr_valid, wa, ADDR_SUPPRESS_AGE))
        suppress_age_reg <= `TM_WRITE(suppress_age_reg, 15, 0);
      if (wr_hit(wr_valid, wa, ADDR_SPECIAL_CLASS)) begin
        ptp_class_reg <= `TM_WRITE(ptp_class_reg, 2, 0);
        sup_class_reg <= `TM_WRITE(sup_class_reg, 6, 4);
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 4; n = n + 1) begin
      if (rst) begin
        host_lo_reg[n]    <= 32'd0;
        host_hi_reg[n]    <= 16'd0;
        host_valid_reg[n] <= 1'b0;
        pcp_map_reg[n]    <= PCP_MAP_RESET;
        strict_reg[n]     <= STRICT_RESET;
      end else begin
        if (hit_host && wa[4:3] == n[1:0] && !wa[2])
          host_lo_reg[n] <= `TM_WRITE(host_lo_reg[n], 31, 0);
        if (hit_host && wa[4:3] == n[1:0] && wa[2]) begin
          host_hi_reg[n] <= `TM_WRITE(host_hi_reg[n], 15, 0);
          if (wr_strb[3]) host_valid_reg[n] <= wd[31];
        end
        if (hit_pcp && wa[3:2] == n[1:0]) pcp_map_reg[n] <= `TM_WRITE(pcp_map_reg[n], 26, 0);
        if (hit_strict && wa[3:2] == n[1:0]) strict_reg[n] <= `TM_WRITE(strict_reg[n], 3, 0);
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < NQUEUE; n = n + 1) begin
      if (rst) begin
        quantum_reg[n] <= QUANTUM_RESET;
        reserve_reg[n] <= ((n % `TM_NCLASS) == `TM_NCLASS - 1) ? TOP_RESERVE_RESET : 12'd0;
        limit_reg[n]   <= LIMIT_RESET;
      end else begin
        if (hit_quantum && wa[6:2] == n[4:0]) quantum_reg[n] <= `TM_WRITE(quantum_reg[n], 15, 0);
        if (hit_queue && wa[6:2] == n[4:0]) begin
          reserve_reg[n] <= `TM_WRITE(reserve_reg[n], 11, 0);
          limit_reg[n]   <= `TM_WRITE(limit_reg[n], 27, 16);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rx_lat_reg[0] <= 32'd0;
      rx_lat_reg[1] <= 32'd0;
      tx_lat_reg[0] <= 32'd0;
      tx_lat_reg[1] <= 32'd0;
    end else begin
      if (wr_hit(wr_valid, wa, ADDR_PHY_RX_LAT_A)) rx_lat_reg[0] <= `TM_WRITE(rx_lat_reg[0], 31, 0);
      if (wr_hit(wr_valid, wa, ADDR_PHY_TX_LAT_A)) tx_lat_reg[0] <= `TM_WRITE(tx_lat_reg[0], 31, 0);
      if (wr_hit(wr_valid, wa, ADDR_PHY_RX_LAT_B)) rx_lat_reg[1] <= `TM_WRITE(rx_lat_reg[1], 31, 0);
      if (wr_hit(wr_valid, wa, ADDR_PHY_TX_LAT_B)) tx_lat_reg[1] <= `TM_WRITE(tx_lat_reg[1], 31, 0);
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  always @(*) begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (rd_addr)
      ADDR_CTRL:          rd_data = {25'd0, ctrl_reg};
      ADDR_OWN_MAC_LO:    rd_data = own_mac_lo_reg;
      ADDR_OWN_MAC_HI:    rd_data = {16'd0, own_mac_hi_reg};
      ADDR_MAX_LEN:       rd_data = {18'd0, max_len_reg};
      ADDR_AGING:         rd_data = {16'd0, aging_reg};
      ADDR_SUPPRESS_AGE:  rd_data = {16'd0, suppress_age_reg};
      ADDR_SPECIAL_CLASS: rd_data = {25'd0, sup_class_reg, 1'b0, ptp_class_reg};
      ADDR_PRP_CFG:       rd_data = {25'd0, prp_cfg_reg[6:4], 2'd0, prp_cfg_reg[1:0]};
      ADDR_SKEW_TIME:     rd_data = {16'd0, skew_time_reg};
      ADDR_PHY_RX_LAT_A:  rd_data = rx_lat_reg[0];
      ADDR_PHY_TX_LAT_A:  rd_data = tx_lat_reg[0];
      ADDR_PHY_RX_LAT_B:  rd_data = rx_lat_reg[1];
      ADDR_PHY_TX_LAT_B:  rd_data = tx_lat_reg[1];
      default: begin
        if (rd_addr[15:5] == REGION_HOST_ADDR)
          rd_data = rd_addr[2] ? {host_valid_reg[rd_addr[4:3]], 15'd0, host_hi_reg[rd_addr[4:3]]} : host_lo_reg[rd_addr[4:3]];
        else if (rd_addr[15:4] == REGION_PCP_MAP) rd_data = {5'd0, pcp_map_reg[rd_addr[3:2]]};
        else if (rd_addr[15:4] == REGION_STRICT) rd_data = {28'd0, strict_reg[rd_addr[3:2]]};
        else if (rd_addr[15:7] == REGION_QUANTUM) rd_data = {16'd0, quantum_reg[rd_addr[6:2]]};
        else if (rd_addr[15:7] == REGION_QUEUE)
          rd_data = {4'd0, limit_reg[rd_addr[6:2]], 4'd0, reserve_reg[rd_addr[6:2]]};
        else rd_hit = 1'b0;
      end
    endcase
  end

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_port
      assign cfg_host_addr[49*g+:49] = {host_valid_reg[g], host_hi_reg[g], host_lo_reg[g]};
      assign cfg_pcp_map[27*g+:27]   = pcp_map_reg[g];
      assign cfg_strict[4*g+:4]      = strict_reg[g];
    end
    for (g = 0; g < NQUEUE; g = g + 1) begin : g_queue
      assign cfg_quantum[16*g+:16] = quantum_reg[g];
      assign cfg_reserve[12*g+:12] = reserve_reg[g];
      assign cfg_limit[12*g+:12]   = limit_reg[g];
    end
  endgenerate

  assign cfg_port_enable  = ctrl_reg[3:0];
  assign cfg_mode         = ctrl_reg[6:4];
  assign cfg_own_mac      = {own_mac_hi_reg, own_mac_lo_reg};
  assign cfg_max_len      = max_len_reg;
  assign cfg_aging        = aging_reg;
  assign cfg_suppress_age = suppress_age_reg;
  assign cfg_ptp_class    = ptp_class_reg;
  assign cfg_sup_class    = sup_class_reg;
  assign cfg_phy_rx_lat   = {rx_lat_reg[1], rx_lat_reg[0]};
  assign cfg_phy_tx_lat   = {tx_lat_reg[1], tx_lat_reg[0]};
  assign cfg_prp_keep     = prp_cfg_reg[0];
  assign cfg_redbox_lan   = prp_cfg_reg[1];
  assign cfg_netid        = prp_cfg_reg[6:4];
  assign cfg_skew_time    = skew_time_reg;
  assign ctrl_refused     = ctrl_refused_reg;

  `undef TM_WRITE

endmodule
