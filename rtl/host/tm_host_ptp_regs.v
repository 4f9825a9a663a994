// =============================================================================
// tm_host_ptp_regs.v : clock, capture, transparent clock and peer-delay registers
// =============================================================================
`include "tm_defs.vh"

module tm_host_ptp_regs (
    input wire clk,
    input wire rst,

    // register write, one cycle, address with the byte offset cleared
    input wire        wr_valid,
    input wire [15:0] wr_addr,
    input wire [31:0] wr_data,
    input wire [ 3:0] wr_strb,

    // register read: data is combinational on the address, the strobe pops
    input  wire        rd_valid,
    input  wire [15:0] rd_addr,
    output reg         rd_hit,
    output reg  [31:0] rd_data,

    // PTP hardware clock
    output wire [          39:0] cfg_phc_addend,
    output wire                  phc_set_valid,
    output wire [          47:0] phc_set_sec,
    output wire [          31:0] phc_set_ns,
    output wire                  phc_step_valid,
    output wire [          31:0] phc_step_sec,
    output wire [          31:0] phc_step_ns,
    input  wire [`TM_TIME_W-1:0] time_bus,

    // clock state, PPS and PTP identity
    output wire [ 1:0] cfg_clock_state,
    output wire        cfg_pps_enable,
    output wire [27:0] cfg_pps_width,
    output wire [63:0] cfg_clock_id,
    output wire [ 7:0] cfg_ptp_domain,
    output wire [ 3:0] cfg_ptp_sdo,
    output wire [ 7:0] cfg_ptp_log_interval,

    // event capture FIFOs
    input  wire [         3*3-1:0] cap_count,
    input  wire [3*`TM_TIME_W-1:0] cap_head,
    output wire [             2:0] cap_pop,

    // transparent clock
    output wire        cfg_tc_enable,
    output wire [15:0] cfg_tc_age,

    // peer delay, ring port p at the low bits of index p
    output wire [2*`TM_LAT_W-1:0] cfg_asym,
    output wire [            1:0] cfg_pd_resp_enable,
    output wire [            1:0] cfg_pd_init_enable,
    output wire [            1:0] cfg_pd_one_step,
    output wire [        2*4-1:0] cfg_pd_avg_depth,
    output wire [       2*32-1:0] cfg_pd_interval,
    output wire [       2*32-1:0] cfg_pd_max_delay,
    output wire [       2*32-1:0] cfg_pd_min_delay,
    output wire [        2*8-1:0] cfg_pd_loss_limit,
    output wire [            1:0] pd_restart,
    input  wire [       2*32-1:0] pd_delay,
    input  wire [       2*32-1:0] pd_nrr,
    input  wire [            1:0] pd_delay_valid,
    input  wire [            1:0] pd_nrr_valid,
    input  wire [            1:0] pd_pending,

    // servo: while active it owns the addend, steps and the clock state
    input  wire       servo_active,
    input  wire [1:0] servo_clock_state,
    output wire       ev_clock_write_ignored
);

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam [15:0] ADDR_PHY_RX_LAT_A = 16'h0180;
  localparam [15:0] ADDR_PHY_TX_LAT_A = 16'h0184;
  localparam [15:0] ADDR_ASYM_A = 16'h0188;
  localparam [15:0] ADDR_PHY_RX_LAT_B = 16'h0190;
  localparam [15:0] ADDR_PHY_TX_LAT_B = 16'h0194;
  localparam [15:0] ADDR_ASYM_B = 16'h0198;
  localparam [15:0] ADDR_PHC_CMD = 16'h0200;
  localparam [15:0] ADDR_PHC_SEC_HI = 16'h0204;
  localparam [15:0] ADDR_PHC_SEC_LO = 16'h0208;
  localparam [15:0] ADDR_PHC_NS = 16'h020C;
  localparam [15:0] ADDR_PHC_LATCH_SEC_HI = 16'h0220;
  localparam [15:0] ADDR_PHC_LATCH_SEC_LO = 16'h0224;
  localparam [15:0] ADDR_PHC_LATCH_NS = 16'h0228;
  localparam [15:0] ADDR_PHC_LATCH_FRAC = 16'h022C;
  localparam [15:0] ADDR_PHC_ADDEND_NS = 16'h0230;
  localparam [15:0] ADDR_PHC_ADDEND_FRAC = 16'h0234;
  localparam [15:0] ADDR_CLOCK_STATE = 16'h0240;
  localparam [15:0] ADDR_PPS_CTRL = 16'h0244;
  localparam [15:0] ADDR_PPS_WIDTH = 16'h0248;
  localparam [15:0] ADDR_CLOCK_ID_HI = 16'h0250;
  localparam [15:0] ADDR_CLOCK_ID_LO = 16'h0254;
  localparam [15:0] ADDR_PTP_CFG = 16'h0258;
  localparam [15:0] ADDR_TC_CTRL = 16'h0400;
  localparam [15:0] ADDR_TC_AGE = 16'h0404;

  // capture input i at 0260 + 20i, matched on bits 15:5
  localparam [10:0] REGION_EVT_FIRST = 11'h013;
  localparam [10:0] REGION_EVT_LAST = 11'h015;
  localparam [2:0] EVT_INFO = 3'd0;
  localparam [2:0] EVT_SEC_HI = 3'd1;
  localparam [2:0] EVT_SEC_LO = 3'd2;
  localparam [2:0] EVT_NS = 3'd3;
  localparam [2:0] EVT_FRAC = 3'd4;

  // ring port p at 0500 + 40p, matched on bits 15:7
  localparam [8:0] REGION_PD = 9'h00A;
  localparam [2:0] PD_CTRL = 3'd0;
  localparam [2:0] PD_INTERVAL = 3'd1;
  localparam [2:0] PD_MAX_DELAY = 3'd2;
  localparam [2:0] PD_MIN_DELAY = 3'd3;
  localparam [2:0] PD_LOSS_LIMIT = 3'd4;
  localparam [2:0] PD_STATUS = 3'd5;
  localparam [2:0] PD_DELAY = 3'd6;
  localparam [2:0] PD_NRR = 3'd7;

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam [7:0] ADDEND_NS_RESET = 8'd3;
  localparam [31:0] ADDEND_FRAC_RESET = 32'h3333_3333;
  localparam [27:0] PPS_WIDTH_RESET = 28'h1DC_D650;
  localparam [15:0] TC_AGE_RESET = 16'h1388;
  localparam [31:0] PD_INTERVAL_RESET = 32'h12A0_5F20;
  localparam [31:0] PD_MAX_DELAY_RESET = 32'h00EA_6000;
  localparam [31:0] PD_MIN_DELAY_RESET = 32'hFFFF_F000;
  localparam [7:0] PD_LOSS_LIMIT_RESET = 8'd3;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] wd = wr_data;

  `include "tm_reg_write.vh"

  // ===========================================================================
  // PHC access
  // ===========================================================================
  reg  [          15:0] phc_sec_hi_reg;
  reg  [          31:0] phc_sec_lo_reg;
  reg  [          31:0] phc_ns_reg;
  reg  [           7:0] addend_ns_reg;
  reg  [          31:0] addend_frac_reg;
  reg                   phc_set_reg;
  reg                   phc_step_reg;
  reg  [`TM_TIME_W-1:0] latch_time_reg;

  wire                  cmd_write = wr_hit(wr_valid, wr_addr, ADDR_PHC_CMD) & wr_strb[0];

  // host clock writes while the servo runs
  wire                  addend_write = wr_hit(wr_valid, wr_addr, ADDR_PHC_ADDEND_NS) |
                                       wr_hit(wr_valid, wr_addr, ADDR_PHC_ADDEND_FRAC);
  wire                  state_write = wr_hit(wr_valid, wr_addr, ADDR_CLOCK_STATE);
  wire                  clock_write = addend_write | state_write | (cmd_write & (wd[0] | wd[1]));
  wire                  host_owns = ~servo_active;

  assign ev_clock_write_ignored = clock_write & servo_active;

  always @(posedge clk) begin
    if (rst) begin
      phc_sec_hi_reg  <= 16'd0;
      phc_sec_lo_reg  <= 32'd0;
      phc_ns_reg      <= 32'd0;
      addend_ns_reg   <= ADDEND_NS_RESET;
      addend_frac_reg <= ADDEND_FRAC_RESET;
      phc_set_reg     <= 1'b0;
      phc_step_reg    <= 1'b0;
      latch_time_reg  <= {`TM_TIME_W{1'b0}};
    end else begin
      if (wr_hit(wr_valid, wr_addr, ADDR_PHC_SEC_HI))
        phc_sec_hi_reg <= `TM_WRITE(phc_sec_hi_reg, 15, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PHC_SEC_LO))
        phc_sec_lo_reg <= `TM_WRITE(phc_sec_lo_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PHC_NS)) phc_ns_reg <= `TM_WRITE(phc_ns_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PHC_ADDEND_NS) && host_owns)
        addend_ns_reg <= `TM_WRITE(addend_ns_reg, 7, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PHC_ADDEND_FRAC) && host_owns)
        addend_frac_reg <= `TM_WRITE(addend_frac_reg, 31, 0);
      phc_set_reg  <= cmd_write & wd[0] & host_owns;
      phc_step_reg <= cmd_write & wd[1] & host_owns;
      if (cmd_write && wd[2]) latch_time_reg <= time_bus;
    end
  end

  // ===========================================================================
  // Clock state, PPS, identity and transparent clock
  // ===========================================================================
  reg [ 1:0] clock_state_reg;
  wire [1:0] clock_state = servo_active ? servo_clock_state : clock_state_reg;
  reg        pps_enable_reg;
  reg [27:0] pps_width_reg;
  reg [31:0] clock_id_hi_reg;
  reg [31:0] clock_id_lo_reg;
  reg [ 7:0] ptp_domain_reg;
  reg [ 3:0] ptp_sdo_reg;
  reg [ 7:0] ptp_log_interval_reg;
  reg        tc_enable_reg;
  reg [15:0] tc_age_reg;

  always @(posedge clk) begin
    if (rst) begin
      clock_state_reg      <= 2'd0;
      pps_enable_reg       <= 1'b0;
      pps_width_reg        <= PPS_WIDTH_RESET;
      clock_id_hi_reg      <= 32'd0;
      clock_id_lo_reg      <= 32'd0;
      ptp_domain_reg       <= 8'd0;
      ptp_sdo_reg          <= 4'd0;
      ptp_log_interval_reg <= 8'd0;
      tc_enable_reg        <= 1'b0;
      tc_age_reg           <= TC_AGE_RESET;
    end else begin
      if (state_write && host_owns) clock_state_reg <= `TM_WRITE(clock_state_reg, 1, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PPS_CTRL))
        pps_enable_reg <= `TM_WRITE(pps_enable_reg, 0, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PPS_WIDTH))
        pps_width_reg <= `TM_WRITE(pps_width_reg, 27, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_CLOCK_ID_HI))
        clock_id_hi_reg <= `TM_WRITE(clock_id_hi_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_CLOCK_ID_LO))
        clock_id_lo_reg <= `TM_WRITE(clock_id_lo_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PTP_CFG)) begin
        ptp_domain_reg       <= `TM_WRITE(ptp_domain_reg, 7, 0);
        ptp_sdo_reg          <= `TM_WRITE(ptp_sdo_reg, 11, 8);
        ptp_log_interval_reg <= `TM_WRITE(ptp_log_interval_reg, 23, 16);
      end
      if (wr_hit(wr_valid, wr_addr, ADDR_TC_CTRL)) tc_enable_reg <= `TM_WRITE(tc_enable_reg, 0, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_TC_AGE)) tc_age_reg <= `TM_WRITE(tc_age_reg, 15, 0);
    end
  end

  // ===========================================================================
  // Asymmetry and peer-delay controls
  // ===========================================================================
  reg  [31:0] asym_reg                                                      [0:1];
  reg  [ 2:0] pd_enable_reg                                                 [0:1];
  reg  [ 3:0] pd_depth_reg                                                  [0:1];
  reg  [31:0] pd_interval_reg                                               [0:1];
  reg  [31:0] pd_max_reg                                                    [0:1];
  reg  [31:0] pd_min_reg                                                    [0:1];
  reg  [ 7:0] pd_loss_reg                                                   [0:1];
  reg  [ 1:0] pd_restart_reg;

  wire        wr_pd = wr_valid & (wr_addr[15:7] == REGION_PD) & ~wr_addr[5];
  wire [ 2:0] wr_pd_reg = wr_addr[4:2];

  // a write to a latency or asymmetry register restarts that port's filters,
  // whatever its strobes
  wire [ 1:0] lat_write;
  assign lat_write[0] = wr_hit(
      wr_valid, wr_addr, ADDR_PHY_RX_LAT_A
  ) | wr_hit(
      wr_valid, wr_addr, ADDR_PHY_TX_LAT_A
  ) | wr_hit(
      wr_valid, wr_addr, ADDR_ASYM_A
  );
  assign lat_write[1] = wr_hit(
      wr_valid, wr_addr, ADDR_PHY_RX_LAT_B
  ) | wr_hit(
      wr_valid, wr_addr, ADDR_PHY_TX_LAT_B
  ) | wr_hit(
      wr_valid, wr_addr, ADDR_ASYM_B
  );

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (rst) begin
        asym_reg[p]        <= 32'd0;
        pd_enable_reg[p]   <= 3'd0;
        pd_depth_reg[p]    <= 4'd0;
        pd_interval_reg[p] <= PD_INTERVAL_RESET;
        pd_max_reg[p]      <= PD_MAX_DELAY_RESET;
        pd_min_reg[p]      <= PD_MIN_DELAY_RESET;
        pd_loss_reg[p]     <= PD_LOSS_LIMIT_RESET;
        pd_restart_reg[p]  <= 1'b0;
      end else begin
        if (wr_hit(wr_valid, wr_addr, p == 0 ? ADDR_ASYM_A : ADDR_ASYM_B))
          asym_reg[p] <= `TM_WRITE(asym_reg[p], 31, 0);
        if (wr_pd && wr_addr[6] == p[0]) begin
          case (wr_pd_reg)
            PD_CTRL: begin
              pd_enable_reg[p] <= `TM_WRITE(pd_enable_reg[p], 2, 0);
              pd_depth_reg[p]  <= `TM_WRITE(pd_depth_reg[p], 11, 8);
            end
            PD_INTERVAL:   pd_interval_reg[p] <= `TM_WRITE(pd_interval_reg[p], 31, 0);
            PD_MAX_DELAY:  pd_max_reg[p] <= `TM_WRITE(pd_max_reg[p], 31, 0);
            PD_MIN_DELAY:  pd_min_reg[p] <= `TM_WRITE(pd_min_reg[p], 31, 0);
            PD_LOSS_LIMIT: pd_loss_reg[p] <= `TM_WRITE(pd_loss_reg[p], 7, 0);
            default:       ;
          endcase
        end
        pd_restart_reg[p] <= lat_write[p];
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  wire [10:0] evt_region = rd_addr[15:5];
  wire evt_hit = (evt_region >= REGION_EVT_FIRST) & (evt_region <= REGION_EVT_LAST) &
      (rd_addr[4:2] <= EVT_FRAC);
  wire [1:0] evt_input = evt_region[1:0] - REGION_EVT_FIRST[1:0];
  reg [2:0] evt_count;
  reg [`TM_TIME_W-1:0] evt_head;
  always @(*) begin
    case (evt_input)
      2'd0: begin
        evt_count = cap_count[2:0];
        evt_head  = cap_head[0+:`TM_TIME_W];
      end
      2'd1: begin
        evt_count = cap_count[5:3];
        evt_head  = cap_head[`TM_TIME_W+:`TM_TIME_W];
      end
      default: begin
        evt_count = cap_count[8:6];
        evt_head  = cap_head[2*`TM_TIME_W+:`TM_TIME_W];
      end
    endcase
  end
  wire evt_valid = (evt_count != 3'd0);

  wire pd_hit = (rd_addr[15:7] == REGION_PD) & ~rd_addr[5];
  wire pd_port = rd_addr[6];

  reg [31:0] evt_value;
  always @(*) begin
    case (rd_addr[4:2])
      EVT_INFO:   evt_value = {evt_valid, 28'd0, evt_count};
      EVT_SEC_HI: evt_value = {16'd0, evt_head[`TM_TIME_W-1-:16]};
      EVT_SEC_LO: evt_value = evt_head[`TM_TIME_W-17-:32];
      EVT_NS:     evt_value = evt_head[`TM_TIME_NS];
      default:    evt_value = {16'd0, evt_head[`TM_TIME_FRAC]};
    endcase
    if (!evt_valid && rd_addr[4:2] != EVT_INFO) evt_value = 32'd0;
  end

  reg [31:0] pd_value;
  always @(*) begin
    case (rd_addr[4:2])
      PD_CTRL: pd_value = {20'd0, pd_depth_reg[pd_port], 5'd0, pd_enable_reg[pd_port]};
      PD_INTERVAL: pd_value = pd_interval_reg[pd_port];
      PD_MAX_DELAY: pd_value = pd_max_reg[pd_port];
      PD_MIN_DELAY: pd_value = pd_min_reg[pd_port];
      PD_LOSS_LIMIT: pd_value = {24'd0, pd_loss_reg[pd_port]};
      PD_STATUS:
      pd_value = {29'd0, pd_pending[pd_port], pd_nrr_valid[pd_port], pd_delay_valid[pd_port]};
      PD_DELAY: pd_value = pd_delay[32*pd_port+:32];
      PD_NRR: pd_value = pd_nrr[32*pd_port+:32];
    endcase
  end

  reg        reg_hit;
  reg [31:0] reg_value;
  always @(*) begin
    reg_hit   = 1'b1;
    reg_value = 32'd0;
    case (rd_addr)
      ADDR_ASYM_A:           reg_value = asym_reg[0];
      ADDR_ASYM_B:           reg_value = asym_reg[1];
      ADDR_PHC_SEC_HI:       reg_value = {16'd0, phc_sec_hi_reg};
      ADDR_PHC_SEC_LO:       reg_value = phc_sec_lo_reg;
      ADDR_PHC_NS:           reg_value = phc_ns_reg;
      ADDR_PHC_LATCH_SEC_HI: reg_value = {16'd0, latch_time_reg[`TM_TIME_W-1-:16]};
      ADDR_PHC_LATCH_SEC_LO: reg_value = latch_time_reg[`TM_TIME_W-17-:32];
      ADDR_PHC_LATCH_NS:     reg_value = latch_time_reg[`TM_TIME_NS];
      ADDR_PHC_LATCH_FRAC:   reg_value = {16'd0, latch_time_reg[`TM_TIME_FRAC]};
      ADDR_PHC_ADDEND_NS:    reg_value = {24'd0, addend_ns_reg};
      ADDR_PHC_ADDEND_FRAC:  reg_value = addend_frac_reg;
      ADDR_CLOCK_STATE:      reg_value = {30'd0, clock_state};
      ADDR_PPS_CTRL:         reg_value = {31'd0, pps_enable_reg};
      ADDR_PPS_WIDTH:        reg_value = {4'd0, pps_width_reg};
      ADDR_CLOCK_ID_HI:      reg_value = clock_id_hi_reg;
      ADDR_CLOCK_ID_LO:      reg_value = clock_id_lo_reg;
      ADDR_PTP_CFG:          reg_value = {8'd0, ptp_log_interval_reg, 4'd0, ptp_sdo_reg, ptp_domain_reg};
      ADDR_TC_CTRL:          reg_value = {31'd0, tc_enable_reg};
      ADDR_TC_AGE:           reg_value = {16'd0, tc_age_reg};
      default:               reg_hit = 1'b0;
    endcase
  end

  // The capture and peer-delay inputs arrive late, so their values are
  // selected after the register case rather than in its default branch.
  always @(*) begin
    rd_hit = reg_hit | evt_hit | pd_hit;
    if (reg_hit) rd_data = reg_value;
    else if (evt_hit) rd_data = evt_value;
    else if (pd_hit) rd_data = pd_value;
    else rd_data = 32'd0;
  end

  // a read of EVT_FRAC pops that input's head entry; the FIFO ignores a pop when empty
  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_pop
      assign cap_pop[g] = rd_valid & evt_hit & (evt_input == g) & (rd_addr[4:2] == EVT_FRAC);
    end
  endgenerate

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================
  assign cfg_phc_addend       = {addend_ns_reg, addend_frac_reg};
  assign phc_set_valid        = phc_set_reg;
  assign phc_set_sec          = {phc_sec_hi_reg, phc_sec_lo_reg};
  assign phc_set_ns           = phc_ns_reg;
  assign phc_step_valid       = phc_step_reg;
  assign phc_step_sec         = phc_sec_lo_reg;
  assign phc_step_ns          = phc_ns_reg;

  assign cfg_clock_state      = clock_state;
  assign cfg_pps_enable       = pps_enable_reg;
  assign cfg_pps_width        = pps_width_reg;
  assign cfg_clock_id         = {clock_id_hi_reg, clock_id_lo_reg};
  assign cfg_ptp_domain       = ptp_domain_reg;
  assign cfg_ptp_sdo          = ptp_sdo_reg;
  assign cfg_ptp_log_interval = ptp_log_interval_reg;
  assign cfg_tc_enable        = tc_enable_reg;
  assign cfg_tc_age           = tc_age_reg;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_port
      assign cfg_asym[32*g+:32]         = asym_reg[g];
      assign cfg_pd_resp_enable[g]      = pd_enable_reg[g][0];
      assign cfg_pd_init_enable[g]      = pd_enable_reg[g][1];
      assign cfg_pd_one_step[g]         = pd_enable_reg[g][2];
      assign cfg_pd_avg_depth[4*g+:4]   = pd_depth_reg[g];
      assign cfg_pd_interval[32*g+:32]  = pd_interval_reg[g];
      assign cfg_pd_max_delay[32*g+:32] = pd_max_reg[g];
      assign cfg_pd_min_delay[32*g+:32] = pd_min_reg[g];
      assign cfg_pd_loss_limit[8*g+:8]  = pd_loss_reg[g];
    end
  endgenerate

  assign pd_restart = pd_restart_reg;

  `undef TM_WRITE

endmodule
