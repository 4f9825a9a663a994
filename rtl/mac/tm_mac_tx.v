// =============================================================================
// tm_mac_tx.v : XGMII transmit MAC with egress SFD timestamp
// =============================================================================
`include "tm_defs.vh"

module tm_mac_tx (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     cfg_enable,
    input  wire                     sweep_start,
    input  wire [    `TM_LAT_W-1:0] cfg_tx_latency,
    input  wire [   `TM_TIME_W-1:0] time_bus,
    input  wire [    `TM_RAW_W-1:0] raw_bus,
    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [             31:0] s_data,
    input  wire [              3:0] s_keep,
    input  wire                     s_sof,
    input  wire                     s_eof,
    input  wire [   `TM_STAT_W-1:0] s_status,
    input  wire [`TM_MAC_TAG_W-1:0] s_tag,
    output wire [             31:0] xgmii_txd,
    output wire [              3:0] xgmii_txc,
    output wire                     ts_valid,
    output wire [   `TM_TIME_W-1:0] ts_time,
    output wire [    `TM_RAW_W-1:0] ts_raw,
    output wire [`TM_MAC_TAG_W-1:0] ts_tag,
    output wire                     ev_frame,
    output wire                     ev_underrun,
    output wire                     ev_drop
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam [31:0] WORD_IDLE = 32'h07070707;
  localparam [31:0] WORD_START = 32'h555555FB;
  localparam [31:0] WORD_SFD = 32'hD5555555;
  localparam [7:0] CH_IDLE = 8'h07;
  localparam [7:0] CH_TERM = 8'hFD;
  localparam [7:0] CH_ERROR = 8'hFE;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [3:0] PAD_LAST = 4'd14;
  localparam [17:0] LANE_OFF_3 = 18'd157286;
  localparam [48:0] NS_FRAC_PER_SEC = 49'd1_000_000_000 << 16;
  localparam [13:0] K_HI = NS_FRAC_PER_SEC[47:34];
  localparam [34:0] K_LO_REST = 35'h4_0000_0000 - {1'b0, NS_FRAC_PER_SEC[33:0]};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRE = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_PAD = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  localparam [5:0] START_HOLD = 6'd63;

  localparam [1:0] TAIL_NONE = 2'd0;
  localparam [1:0] TAIL_FCS = 2'd1;
  localparam [1:0] TAIL_TERM = 2'd2;

  `include "tm_crc32.vh"

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg  [ 2:0] state_reg;
  reg  [ 3:0] index_reg;
  reg         bad_reg;

  reg         beat_valid_reg;
  reg  [31:0] beat_data_reg;
  reg  [ 2:0] beat_bytes_reg;
  reg         beat_first_reg;
  reg         beat_last_reg;
  reg         beat_bad_reg;
  reg         beat_err_reg;

  reg  [ 1:0] tail_reg;
  reg  [ 2:0] tail_bytes_reg;
  reg  [31:0] fcs_reg;
  reg  [ 1:0] gap_reg;
  reg  [31:0] crc_reg;

  reg  [31:0] txd_reg;
  reg  [ 3:0] txc_reg;
  reg         sfd_out_reg;
  reg         ev_frame_reg;
  reg         ev_underrun_reg;
  reg         ev_drop_reg;

  // ---------------------------------------------------------------------------
  // Start enable
  // ---------------------------------------------------------------------------
  // Frames still start for START_HOLD cycles after cfg_enable falls, because
  // the egress commits to a frame up to that long before its first beat gets
  // here. A mode change ends the hold at once. A frame refused here is taken
  // and dropped, and ev_drop reports it for the tail-drop count.
  reg  [ 5:0] start_hold_reg;
  wire        start_ok = (cfg_enable || (start_hold_reg != 6'd0)) && !sweep_start;

  always @(posedge clk) begin
    if (rst || sweep_start) start_hold_reg <= 6'd0;
    else if (cfg_enable) start_hold_reg <= START_HOLD;
    else if (start_hold_reg != 6'd0) start_hold_reg <= start_hold_reg - 6'd1;
  end

  // ---------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------
  wire        out_busy = beat_valid_reg || (tail_reg != TAIL_NONE) || (gap_reg != 2'd0);
  wire        start_go = (state_reg == ST_IDLE) && !out_busy && s_valid && s_sof && start_ok;
  wire        idle_take = (state_reg == ST_IDLE) && s_valid && (!s_sof || !start_ok);

  reg         s_ready_int;
  always @(*) begin
    case (state_reg)
      ST_PRE, ST_DATA, ST_FLUSH, ST_DRAIN: s_ready_int = 1'b1;
      ST_IDLE: s_ready_int = idle_take;
      default: s_ready_int = 1'b0;
    endcase
  end

  wire take = s_valid && s_ready_int;
  wire load_beat = (state_reg == ST_PRE || state_reg == ST_DATA) && s_valid;
  wire underrun = (state_reg == ST_PRE || state_reg == ST_DATA) && !s_valid;

  reg [2:0] keep_bytes;
  reg [3:0] keep_mask;
  always @(*) begin
    case (s_keep)
      4'b0001: keep_bytes = 3'd1;
      4'b0011: keep_bytes = 3'd2;
      4'b0111: keep_bytes = 3'd3;
      default: keep_bytes = 3'd4;
    endcase
    keep_mask = s_eof ? s_keep : 4'b1111;
  end

  wire [3:0] beat_index = (state_reg == ST_PRE) ? 4'd0 : index_reg;
  wire needs_pad = (beat_index < PAD_LAST) || (beat_index == PAD_LAST && keep_bytes != 3'd4);
  wire [31:0] masked_data = s_data & {{8{keep_mask[3]}}, {8{keep_mask[2]}}, {8{keep_mask[1]}}, {8{keep_mask[0]}}};

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_IDLE;
      index_reg      <= 4'd0;
      bad_reg        <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_bytes_reg <= 3'd4;
      beat_first_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
      beat_bad_reg   <= 1'b0;
      beat_err_reg   <= 1'b0;
    end else begin
      beat_valid_reg <= 1'b0;
      beat_first_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
      beat_bad_reg   <= 1'b0;
      beat_err_reg   <= 1'b0;
      beat_bytes_reg <= 3'd4;

      case (state_reg)
        ST_IDLE: begin
          if (start_go) state_reg <= ST_PRE;
          else if (idle_take && s_sof && !s_eof) state_reg <= ST_DRAIN;
        end

        ST_PRE, ST_DATA: begin
          if (load_beat) begin
            beat_valid_reg <= 1'b1;
            beat_data_reg  <= masked_data;
            beat_first_reg <= (state_reg == ST_PRE);
            index_reg      <= (beat_index == 4'd15) ? beat_index : beat_index + 4'd1;
            if (s_eof) begin
              if (needs_pad) begin
                beat_last_reg <= (beat_index == PAD_LAST);
                beat_bad_reg  <= (beat_index == PAD_LAST) && (|s_status);
                bad_reg       <= |s_status;
                state_reg     <= (beat_index == PAD_LAST) ? ST_IDLE : ST_PAD;
              end else begin
                beat_last_reg  <= 1'b1;
                beat_bytes_reg <= keep_bytes;
                beat_bad_reg   <= |s_status;
                state_reg      <= ST_IDLE;
              end
            end else begin
              state_reg <= ST_DATA;
            end
          end else begin
            // source underrun: end with /E/ and a stomped FCS
            beat_valid_reg <= 1'b1;
            beat_data_reg  <= 32'd0;
            beat_first_reg <= (state_reg == ST_PRE);
            beat_last_reg  <= 1'b1;
            beat_bytes_reg <= 3'd1;
            beat_bad_reg   <= 1'b1;
            beat_err_reg   <= 1'b1;
            state_reg      <= (state_reg == ST_PRE) ? ST_IDLE : ST_FLUSH;
          end
        end

        ST_PAD: begin
          beat_valid_reg <= 1'b1;
          beat_data_reg  <= 32'd0;
          beat_last_reg  <= (index_reg == PAD_LAST);
          beat_bad_reg   <= (index_reg == PAD_LAST) && bad_reg;
          index_reg      <= index_reg + 4'd1;
          if (index_reg == PAD_LAST) state_reg <= ST_IDLE;
        end

        ST_FLUSH, ST_DRAIN: begin
          if (take && s_eof) state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // FCS
  // ---------------------------------------------------------------------------
  wire [31:0] crc_in = beat_first_reg ? CRC_INIT : crc_reg;
  wire [31:0] crc_1 = crc_byte(crc_in, beat_data_reg[7:0]);
  wire [31:0] crc_2 = crc_byte(crc_1, beat_data_reg[15:8]);
  wire [31:0] crc_3 = crc_byte(crc_2, beat_data_reg[23:16]);
  wire [31:0] crc_4 = crc_byte(crc_3, beat_data_reg[31:24]);

  reg  [31:0] crc_end;
  always @(*) begin
    case (beat_bytes_reg)
      3'd1: crc_end = crc_1;
      3'd2: crc_end = crc_2;
      3'd3: crc_end = crc_3;
      default: crc_end = crc_4;
    endcase
  end

  // the good FCS is the inverted CRC, a stomped one is sent uninverted
  wire [31:0] fcs = beat_bad_reg ? crc_end : ~crc_end;

  always @(posedge clk) begin
    if (beat_valid_reg) crc_reg <= crc_4;
  end

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------
  reg [31:0] last_data;
  reg [ 3:0] last_ctrl;
  reg [31:0] tail_data;
  reg [ 3:0] tail_ctrl;
  always @(*) begin
    // last beat: data lanes, then the first FCS bytes
    case (beat_bytes_reg)
      3'd1: last_data = {fcs[23:0], beat_data_reg[7:0]};
      3'd2: last_data = {fcs[15:0], beat_data_reg[15:0]};
      3'd3: last_data = {fcs[7:0], beat_data_reg[23:0]};
      default: last_data = beat_data_reg;
    endcase
    last_ctrl = 4'b0000;
    if (beat_err_reg) begin
      last_data[7:0] = CH_ERROR;
      last_ctrl[0]   = 1'b1;
    end

    // word after the last beat: the rest of the FCS, then Terminate
    case (tail_bytes_reg)
      3'd1: begin
        tail_data = {CH_IDLE, CH_IDLE, CH_TERM, fcs_reg[31:24]};
        tail_ctrl = 4'b1110;
      end
      3'd2: begin
        tail_data = {CH_IDLE, CH_TERM, fcs_reg[31:16]};
        tail_ctrl = 4'b1100;
      end
      3'd3: begin
        tail_data = {CH_TERM, fcs_reg[31:8]};
        tail_ctrl = 4'b1000;
      end
      default: begin
        tail_data = fcs_reg;
        tail_ctrl = 4'b0000;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      txd_reg         <= WORD_IDLE;
      txc_reg         <= 4'hF;
      tail_reg        <= TAIL_NONE;
      tail_bytes_reg  <= 3'd4;
      fcs_reg         <= 32'd0;
      gap_reg         <= 2'd0;
      sfd_out_reg     <= 1'b0;
      ev_frame_reg    <= 1'b0;
      ev_underrun_reg <= 1'b0;
      ev_drop_reg     <= 1'b0;
    end else begin
      sfd_out_reg     <= 1'b0;
      ev_frame_reg    <= 1'b0;
      ev_underrun_reg <= underrun;
      ev_drop_reg     <= idle_take && s_sof;
      txd_reg         <= WORD_IDLE;
      txc_reg         <= 4'hF;
      if (gap_reg != 2'd0) gap_reg <= gap_reg - 2'd1;

      if (start_go) begin
        txd_reg <= WORD_START;
        txc_reg <= 4'b0001;
      end else if (state_reg == ST_PRE) begin
        txd_reg     <= WORD_SFD;
        txc_reg     <= 4'b0000;
        sfd_out_reg <= 1'b1;
      end else if (beat_valid_reg && !beat_last_reg) begin
        txd_reg <= beat_data_reg;
        txc_reg <= 4'b0000;
      end else if (beat_valid_reg) begin
        txd_reg        <= last_data;
        txc_reg        <= last_ctrl;
        tail_reg       <= TAIL_FCS;
        tail_bytes_reg <= beat_bytes_reg;
        fcs_reg        <= fcs;
      end else if (tail_reg == TAIL_FCS) begin
        txd_reg <= tail_data;
        txc_reg <= tail_ctrl;
        if (tail_bytes_reg == 3'd4) begin
          tail_reg <= TAIL_TERM;
        end else begin
          tail_reg     <= TAIL_NONE;
          gap_reg      <= 2'd3;
          ev_frame_reg <= 1'b1;
        end
      end else if (tail_reg == TAIL_TERM) begin
        txd_reg      <= {WORD_IDLE[31:8], CH_TERM};
        txc_reg      <= 4'hF;
        tail_reg     <= TAIL_NONE;
        gap_reg      <= 2'd2;
        ev_frame_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress SFD timestamp
  // ---------------------------------------------------------------------------
  // The report must reach the transparent-clock editor 3 cycles after the first
  // beat is taken, so the second rollover is formed beside the sum rather than
  // after it. The offset less one second is kept ready in a register, and the
  // seconds plus one are taken with the SFD, so the rollover only selects.
  // The offset is 34 bits wide, so both stamps add it to their low 34 bits
  // only. The upper 14 bits of nanoseconds and fraction are formed with the
  // SFD for each carry the low sum can give (0 to 3 against the offset less
  // the low part of one second), together with whether the stamp stays in
  // its second, so the carry of the low sum only selects.
  reg [`TM_TIME_W-1:0] cap_time_reg;
  reg [`TM_RAW_W-1:0] cap_raw_reg;
  reg [47:0] cap_sec_up_reg;
  reg [29:0] cap_raw_up_reg;
  reg [13:0] cap_hi_up_reg;
  reg [13:0] cap_wrap_hi_reg[0:3];
  reg [3:0] cap_stay_reg;
  reg [34:0] offset_lo_wrap_reg;
  reg [33:0] offset_reg;
  reg [`TM_MAC_TAG_W-1:0] tag_reg;
  reg cap_valid_reg;
  reg ts_valid_reg;
  reg [`TM_TIME_W-1:0] ts_time_reg;
  reg [`TM_RAW_W-1:0] ts_raw_reg;
  reg [`TM_MAC_TAG_W-1:0] ts_tag_reg;

  wire [47:0] cap_ns_frac = {cap_time_reg[`TM_TIME_NS], cap_time_reg[`TM_TIME_FRAC]};
  wire [13:0] time_hi = time_bus[47:34];

  // same second
  wire [34:0] same_low = {1'b0, cap_ns_frac[33:0]} + {1'b0, offset_reg};
  wire [47:0] sum_same = {same_low[34] ? cap_hi_up_reg : cap_ns_frac[47:34], same_low[33:0]};

  // next second: carry q of the low sum against the offset less K_LO
  wire [35:0] next_low = {2'b00, cap_ns_frac[33:0]} + {1'b0, offset_lo_wrap_reg};
  wire [1:0] next_carry = next_low[35:34];
  wire stay = cap_stay_reg[next_carry];
  wire [47:0] sum_next = {cap_wrap_hi_reg[next_carry], next_low[33:0]};
  wire [47:0] sec_same = cap_time_reg[`TM_TIME_SEC];
  wire [34:0] raw_low = {1'b0, cap_raw_reg[33:0]} + {1'b0, offset_reg};
  wire [63:0] raw_sum = {raw_low[34] ? cap_raw_up_reg : cap_raw_reg[63:34], raw_low[33:0]};

  integer carry;
  always @(posedge clk) begin
    if (sfd_out_reg) begin
      cap_time_reg   <= time_bus;
      cap_raw_reg    <= raw_bus;
      cap_sec_up_reg <= time_bus[`TM_TIME_SEC] + 48'd1;
      cap_raw_up_reg <= raw_bus[63:34] + 30'd1;
      cap_hi_up_reg  <= time_hi + 14'd1;
      for (carry = 0; carry < 4; carry = carry + 1) begin
        cap_wrap_hi_reg[carry] <= time_hi + carry[13:0] - K_HI - 14'd1;
        cap_stay_reg[carry]    <= (({1'b0, time_hi} + carry[14:0]) <= {1'b0, K_HI});
      end
    end
    if (state_reg == ST_PRE && s_valid) tag_reg <= s_tag;
    offset_reg         <= {16'd0, LANE_OFF_3} + {2'b00, cfg_tx_latency};
    offset_lo_wrap_reg <= {17'd0, LANE_OFF_3} + {3'd0, cfg_tx_latency} + K_LO_REST;
    if (cap_valid_reg) begin
      ts_time_reg <= stay ? {sec_same, sum_same} : {cap_sec_up_reg, sum_next};
      ts_raw_reg  <= raw_sum;
      ts_tag_reg  <= tag_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cap_valid_reg <= 1'b0;
      ts_valid_reg  <= 1'b0;
    end else begin
      cap_valid_reg <= sfd_out_reg;
      ts_valid_reg  <= cap_valid_reg;
    end
  end

  assign s_ready     = s_ready_int;
  assign xgmii_txd   = txd_reg;
  assign xgmii_txc   = txc_reg;
  assign ts_valid    = ts_valid_reg;
  assign ts_time     = ts_time_reg;
  assign ts_raw      = ts_raw_reg;
  assign ts_tag      = ts_tag_reg;
  assign ev_frame    = ev_frame_reg;
  assign ev_underrun = ev_underrun_reg;
  assign ev_drop     = ev_drop_reg;

endmodule
