// =============================================================================
// tm_servo_regs.v : servo configuration and round report registers
// =============================================================================
`include "tm_defs.vh"

module tm_servo_regs (
    input wire clk,
    input wire rst,

    // unit register bus
    input  wire        wr_valid,
    input  wire [15:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_strb,
    input  wire        rd_valid,
    input  wire [15:0] rd_addr,
    output reg         rd_hit,
    output reg  [31:0] rd_data,

    // configuration
    output wire        cfg_enable,
    output wire        cfg_enable_a,
    output wire        cfg_enable_b,
    output wire        cfg_enable_pps,
    output wire [63:0] cfg_gm_id,
    output wire [ 7:0] cfg_domain,
    output wire [21:0] cfg_kp,
    output wire [21:0] cfg_ki,
    output wire [29:0] cfg_step_threshold,
    output wire [29:0] cfg_lock_threshold,
    output wire [29:0] cfg_unlock_threshold,
    output wire [29:0] cfg_vote_threshold,
    output wire [ 7:0] cfg_lock_count,
    output wire [ 7:0] cfg_miss_limit,
    output wire [31:0] cfg_round_wait,
    output wire [31:0] cfg_round_period,
    output wire [31:0] cfg_holdover_limit,
    output wire [31:0] cfg_pps_delay,
    output wire [31:0] cfg_pps_age,

    // status
    input wire [`TM_SERVO_STATE_W-1:0] state,
    input wire [                 39:0] addend_in_use,

    // round report, taken whole
    input wire        publish,
    input wire [10:0] report_status,
    input wire [63:0] report_offset_a,
    input wire [63:0] report_offset_b,
    input wire [63:0] report_offset_pps,
    input wire [63:0] report_offset_used,
    input wire [39:0] report_integral
);

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam [15:0] ADDR_SERVO_CTRL = 16'h0800;
  localparam [15:0] ADDR_SERVO_STATE = 16'h0804;
  localparam [15:0] ADDR_SERVO_STATUS = 16'h0808;
  localparam [15:0] ADDR_GM_ID_HI = 16'h0810;
  localparam [15:0] ADDR_GM_ID_LO = 16'h0814;
  localparam [15:0] ADDR_SERVO_DOMAIN = 16'h0818;
  localparam [15:0] ADDR_KP = 16'h0820;
  localparam [15:0] ADDR_KI = 16'h0824;
  localparam [15:0] ADDR_STEP_THRESHOLD = 16'h0828;
  localparam [15:0] ADDR_LOCK_THRESHOLD = 16'h082C;
  localparam [15:0] ADDR_UNLOCK_THRESHOLD = 16'h0830;
  localparam [15:0] ADDR_VOTE_THRESHOLD = 16'h0834;
  localparam [15:0] ADDR_LOCK_COUNT = 16'h0838;
  localparam [15:0] ADDR_MISS_LIMIT = 16'h083C;
  localparam [15:0] ADDR_ROUND_WAIT = 16'h0840;
  localparam [15:0] ADDR_ROUND_PERIOD = 16'h0844;
  localparam [15:0] ADDR_HOLDOVER_LIMIT = 16'h0848;
  localparam [15:0] ADDR_PPS_DELAY = 16'h084C;
  localparam [15:0] ADDR_PPS_AGE = 16'h0850;
  localparam [15:0] ADDR_OFFSET_HI = 16'h0860;
  localparam [15:0] ADDR_SERVO_ADDEND_HI = 16'h0880;
  localparam [15:0] ADDR_SERVO_ADDEND_LO = 16'h0884;
  localparam [15:0] ADDR_INTEGRAL_HI = 16'h0888;
  localparam [15:0] ADDR_INTEGRAL_LO = 16'h088C;
  localparam [15:0] ADDR_ROUND_COUNT = 16'h0890;

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam [29:0] STEP_THRESHOLD_RESET = 30'h000F_4240;
  localparam [29:0] LOCK_THRESHOLD_RESET = 30'h0000_0064;
  localparam [29:0] UNLOCK_THRESHOLD_RESET = 30'h0000_03E8;
  localparam [29:0] VOTE_THRESHOLD_RESET = 30'h0000_03E8;
  localparam [7:0] LOCK_COUNT_RESET = 8'd4;
  localparam [7:0] MISS_LIMIT_RESET = 8'd3;
  localparam [7:0] MISS_LIMIT_FLOOR = 8'd2;
  localparam [31:0] ROUND_WAIT_RESET = 32'h0004_C4B4;
  localparam [31:0] ROUND_PERIOD_RESET = 32'h1BF0_8EB0;
  localparam [31:0] HOLDOVER_LIMIT_RESET = 32'h045D_964B;
  localparam [31:0] PPS_AGE_RESET = 32'h12A0_5F20;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  wire [31:0] strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] wd = wr_data;

  `include "tm_reg_write.vh"

  reg  [ 3:0] ctrl_reg;
  reg  [31:0] gm_hi_reg;
  reg  [31:0] gm_lo_reg;
  reg  [ 7:0] domain_reg;
  reg  [21:0] kp_reg;
  reg  [21:0] ki_reg;
  reg  [29:0] step_threshold_reg;
  reg  [29:0] lock_threshold_reg;
  reg  [29:0] unlock_threshold_reg;
  reg  [29:0] vote_threshold_reg;
  reg  [ 7:0] lock_count_reg;
  reg  [ 7:0] miss_limit_reg;
  reg  [31:0] round_wait_reg;
  reg  [31:0] round_period_reg;
  reg  [31:0] holdover_limit_reg;
  reg  [31:0] pps_delay_reg;
  reg  [31:0] pps_age_reg;

  // MISS_LIMIT is stored at its floor of 2, so it reads back as used
  wire [ 7:0] miss_limit_written = `TM_WRITE(miss_limit_reg, 7, 0);

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg             <= 4'd0;
      gm_hi_reg            <= 32'd0;
      gm_lo_reg            <= 32'd0;
      domain_reg           <= 8'd0;
      kp_reg               <= 22'd0;
      ki_reg               <= 22'd0;
      step_threshold_reg   <= STEP_THRESHOLD_RESET;
      lock_threshold_reg   <= LOCK_THRESHOLD_RESET;
      unlock_threshold_reg <= UNLOCK_THRESHOLD_RESET;
      vote_threshold_reg   <= VOTE_THRESHOLD_RESET;
      lock_count_reg       <= LOCK_COUNT_RESET;
      miss_limit_reg       <= MISS_LIMIT_RESET;
      round_wait_reg       <= ROUND_WAIT_RESET;
      round_period_reg     <= ROUND_PERIOD_RESET;
      holdover_limit_reg   <= HOLDOVER_LIMIT_RESET;
      pps_delay_reg        <= 32'd0;
      pps_age_reg          <= PPS_AGE_RESET;
    end else begin
      if (wr_hit(wr_valid, wr_addr, ADDR_SERVO_CTRL)) ctrl_reg <= `TM_WRITE(ctrl_reg, 3, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_GM_ID_HI)) gm_hi_reg <= `TM_WRITE(gm_hi_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_GM_ID_LO)) gm_lo_reg <= `TM_WRITE(gm_lo_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_SERVO_DOMAIN)) domain_reg <= `TM_WRITE(domain_reg, 7, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_KP)) kp_reg <= `TM_WRITE(kp_reg, 21, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_KI)) ki_reg <= `TM_WRITE(ki_reg, 21, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_STEP_THRESHOLD))
        step_threshold_reg <= `TM_WRITE(step_threshold_reg, 29, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_LOCK_THRESHOLD))
        lock_threshold_reg <= `TM_WRITE(lock_threshold_reg, 29, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_UNLOCK_THRESHOLD))
        unlock_threshold_reg <= `TM_WRITE(unlock_threshold_reg, 29, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_VOTE_THRESHOLD))
        vote_threshold_reg <= `TM_WRITE(vote_threshold_reg, 29, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_LOCK_COUNT))
        lock_count_reg <= `TM_WRITE(lock_count_reg, 7, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_MISS_LIMIT))
        miss_limit_reg <= (miss_limit_written < MISS_LIMIT_FLOOR) ? MISS_LIMIT_FLOOR : miss_limit_written;
      if (wr_hit(wr_valid, wr_addr, ADDR_ROUND_WAIT))
        round_wait_reg <= `TM_WRITE(round_wait_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_ROUND_PERIOD))
        round_period_reg <= `TM_WRITE(round_period_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_HOLDOVER_LIMIT))
        holdover_limit_reg <= `TM_WRITE(holdover_limit_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PPS_DELAY))
        pps_delay_reg <= `TM_WRITE(pps_delay_reg, 31, 0);
      if (wr_hit(wr_valid, wr_addr, ADDR_PPS_AGE)) pps_age_reg <= `TM_WRITE(pps_age_reg, 31, 0);
    end
  end

  assign cfg_enable           = ctrl_reg[0];
  assign cfg_enable_a         = ctrl_reg[1];
  assign cfg_enable_b         = ctrl_reg[2];
  assign cfg_enable_pps       = ctrl_reg[3];
  assign cfg_gm_id            = {gm_hi_reg, gm_lo_reg};
  assign cfg_domain           = domain_reg;
  assign cfg_kp               = kp_reg;
  assign cfg_ki               = ki_reg;
  assign cfg_step_threshold   = step_threshold_reg;
  assign cfg_lock_threshold   = lock_threshold_reg;
  assign cfg_unlock_threshold = unlock_threshold_reg;
  assign cfg_vote_threshold   = vote_threshold_reg;
  assign cfg_lock_count       = lock_count_reg;
  assign cfg_miss_limit       = miss_limit_reg;
  assign cfg_round_wait       = round_wait_reg;
  assign cfg_round_period     = round_period_reg;
  assign cfg_holdover_limit   = holdover_limit_reg;
  assign cfg_pps_delay        = pps_delay_reg;
  assign cfg_pps_age          = pps_age_reg;

  // ===========================================================================
  // Round report
  // ===========================================================================
  reg [10:0] status_reg;
  reg [63:0] offset_reg      [0:3];
  reg [39:0] integral_reg;
  reg [31:0] round_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      status_reg      <= 11'd0;
      offset_reg[0]   <= 64'd0;
      offset_reg[1]   <= 64'd0;
      offset_reg[2]   <= 64'd0;
      offset_reg[3]   <= 64'd0;
      integral_reg    <= 40'd0;
      round_count_reg <= 32'd0;
    end else if (publish) begin
      status_reg      <= report_status;
      integral_reg    <= report_integral;
      round_count_reg <= round_count_reg + 32'd1;
      if (report_status[0]) offset_reg[0] <= report_offset_a;
      if (report_status[1]) offset_reg[1] <= report_offset_b;
      if (report_status[2]) offset_reg[2] <= report_offset_pps;
      if (!report_status[8]) offset_reg[3] <= report_offset_used;
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================
  // The word is chosen by address bits 7:2 alone while the region compare
  // runs beside it, which keeps the same-cycle read path short.
  wire [63:0] offset_read = offset_reg[rd_addr[4:3]];
  // the host clears the byte offset, as for every register of the map
  wire        region = (rd_addr[15:8] == `TM_REGION_SERVO) && (rd_addr[1:0] == 2'b00);
  reg  [31:0] word;

  always @(*) begin
    word = 32'd0;
    if (rd_addr[7:5] == ADDR_OFFSET_HI[7:5]) begin
      word = rd_addr[2] ? offset_read[31:0] : offset_read[63:32];
    end else begin
      case (rd_addr[7:2])
        ADDR_SERVO_CTRL[7:2]:       word = {28'd0, ctrl_reg};
        ADDR_SERVO_STATE[7:2]:      word = {{(32 - `TM_SERVO_STATE_W) {1'b0}}, state};
        ADDR_SERVO_STATUS[7:2]:     word = {21'd0, status_reg};
        ADDR_GM_ID_HI[7:2]:         word = gm_hi_reg;
        ADDR_GM_ID_LO[7:2]:         word = gm_lo_reg;
        ADDR_SERVO_DOMAIN[7:2]:     word = {24'd0, domain_reg};
        ADDR_KP[7:2]:               word = {10'd0, kp_reg};
        ADDR_KI[7:2]:               word = {10'd0, ki_reg};
        ADDR_STEP_THRESHOLD[7:2]:   word = {2'd0, step_threshold_reg};
        ADDR_LOCK_THRESHOLD[7:2]:   word = {2'd0, lock_threshold_reg};
        ADDR_UNLOCK_THRESHOLD[7:2]: word = {2'd0, unlock_threshold_reg};
        ADDR_VOTE_THRESHOLD[7:2]:   word = {2'd0, vote_threshold_reg};
        ADDR_LOCK_COUNT[7:2]:       word = {24'd0, lock_count_reg};
        ADDR_MISS_LIMIT[7:2]:       word = {24'd0, miss_limit_reg};
        ADDR_ROUND_WAIT[7:2]:       word = round_wait_reg;
        ADDR_ROUND_PERIOD[7:2]:     word = round_period_reg;
        ADDR_HOLDOVER_LIMIT[7:2]:   word = holdover_limit_reg;
        ADDR_PPS_DELAY[7:2]:        word = pps_delay_reg;
        ADDR_PPS_AGE[7:2]:          word = pps_age_reg;
        ADDR_SERVO_ADDEND_HI[7:2]:  word = {24'd0, addend_in_use[39:32]};
        ADDR_SERVO_ADDEND_LO[7:2]:  word = addend_in_use[31:0];
        ADDR_INTEGRAL_HI[7:2]:      word = {{24{integral_reg[39]}}, integral_reg[39:32]};
        ADDR_INTEGRAL_LO[7:2]:      word = integral_reg[31:0];
        ADDR_ROUND_COUNT[7:2]:      word = round_count_reg;
        default:                    word = 32'd0;
      endcase
    end
  end

  always @(*) begin
    rd_hit  = rd_valid && region;
    rd_data = region ? word : 32'd0;
  end

  `undef TM_WRITE

endmodule
