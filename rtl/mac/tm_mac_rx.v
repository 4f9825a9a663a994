// =============================================================================
// tm_mac_rx.v : XGMII receive MAC with SFD timestamp
// =============================================================================
`include "tm_defs.vh"

module tm_mac_rx (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  cfg_enable,
    input  wire [ `TM_LEN_W-1:0] cfg_max_len,
    input  wire [ `TM_LAT_W-1:0] cfg_rx_latency,
    input  wire [`TM_TIME_W-1:0] time_bus,
    input  wire [ `TM_RAW_W-1:0] raw_bus,
    input  wire [          31:0] xgmii_rxd,
    input  wire [           3:0] xgmii_rxc,
    output wire                  m_valid,
    output wire [          31:0] m_data,
    output wire [           3:0] m_keep,
    output wire                  m_sof,
    output wire                  m_eof,
    output wire [`TM_STAT_W-1:0] m_status,
    output wire [`TM_TIME_W-1:0] m_ts,
    output wire [ `TM_RAW_W-1:0] m_raw,
    output wire [ `TM_LEN_W-1:0] m_max_len,
    output wire                  ev_frame,
    output wire                  ev_fcs_err,
    output wire                  ev_runt,
    output wire                  ev_oversize,
    output wire                  ev_bad_preamble,
    output wire                  ev_xgmii_err
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam [7:0] CH_START = 8'hFB;
  localparam [7:0] CH_TERM = 8'hFD;
  localparam [7:0] PREAMBLE = 8'h55;
  localparam [7:0] SFD = 8'hD5;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB20E3;
  localparam [15:0] MIN_LEN = 16'd64;
  localparam [2:0] AGE_DATA = 3'd4;

  // lane offsets of the SFD, 0.8 ns a lane in 2^-16 ns, rounded to nearest
  localparam [17:0] LANE_OFF_1 = 18'd52429;
  localparam [17:0] LANE_OFF_2 = 18'd104858;
  localparam [17:0] LANE_OFF_3 = 18'd157286;
  localparam [48:0] NS_FRAC_PER_SEC = 49'd1_000_000_000 << 16;

  // ---------------------------------------------------------------------------
  // CRC-32, reflected, one byte
  // ---------------------------------------------------------------------------
  `include "tm_crc32.vh"

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // The enable is registered with the word it applies to, and resets low so
  // that a word taken in during reset is never opened as a frame.
  reg [          31:0] rxd_reg;
  reg [           3:0] rxc_reg;
  reg                  enable_reg;
  reg [`TM_LEN_W-1:0] max_len_in_reg;

  always @(posedge clk) begin
    rxd_reg        <= xgmii_rxd;
    rxc_reg        <= xgmii_rxc;
    max_len_in_reg <= cfg_max_len;
  end

  always @(posedge clk) begin
    if (rst) enable_reg <= 1'b0;
    else enable_reg <= cfg_enable;
  end

  // ---------------------------------------------------------------------------
  // Lane decode of the registered word
  // ---------------------------------------------------------------------------
  reg  [31:0] in_data_reg;

  wire [ 3:0] is_start;
  wire [ 3:0] is_term;
  genvar l;
  generate
    for (l = 0; l < 4; l = l + 1) begin : g_lane
      assign is_start[l] = rxc_reg[l] && (rxd_reg[8*l+:8] == CH_START);
      assign is_term[l]  = rxc_reg[l] && (rxd_reg[8*l+:8] == CH_TERM);
    end
  endgenerate

  wire any_start = |is_start;
  wire [1:0] start_lane = is_start[3] ? 2'd3 : is_start[2] ? 2'd2 : is_start[1] ? 2'd1 : 2'd0;

  always @(posedge clk) begin
    in_data_reg <= rxd_reg;
  end

  // ---------------------------------------------------------------------------
  // Frame tracker state
  // ---------------------------------------------------------------------------
  reg        active_reg;
  reg [ 2:0] age_reg;
  reg [ 1:0] lane_reg;
  reg [15:0] pos_reg;
  reg        err_reg;
  reg [`TM_LEN_W-1:0] frame_max_len_reg;

  // pos_reg is the frame byte index of lane lane_reg in this cycle, from age 2

  // lane masks
  function [3:0] lanes_below;
    input [1:0] lane;
    case (lane)
      2'd0: lanes_below = 4'b0000;
      2'd1: lanes_below = 4'b0001;
      2'd2: lanes_below = 4'b0011;
      default: lanes_below = 4'b0111;
    endcase
  endfunction

  function [3:0] lane_bit;
    input [1:0] lane;
    lane_bit = 4'b0001 << lane;
  endfunction

  // preamble and data lanes of the open frame
  wire age_one = active_reg && age_reg == 3'd1;
  wire age_two = active_reg && age_reg == 3'd2;
  wire [3:0] pre_mask = age_one ? 4'b1111 : age_two ? lanes_below(lane_reg) : 4'b0000;
  wire [3:0] pre_sfd = age_one ? ((lane_reg == 2'd0) ? 4'b1000 : 4'b0000) : (lane_bit(
      lane_reg
  ) >> 1);
  wire [3:0] data_mask = age_two ? ~lanes_below(
      lane_reg
  ) : (active_reg && age_reg >= 3'd3) ? 4'b1111 : 4'b0000;

  // preamble lanes above a new Start in its own cycle
  wire [3:0] start_mask = ~lanes_below(start_lane) & ~lane_bit(start_lane);

  reg [3:0] pre_lane_bad;
  reg [3:0] start_lane_bad;
  integer k;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      pre_lane_bad[k] = pre_mask[k] && (rxc_reg[k] || (rxd_reg[8*k+:8] != (pre_sfd[k] ? SFD : PREAMBLE)));
      start_lane_bad[k] = start_mask[k] && (rxc_reg[k] || (rxd_reg[8*k+:8] != PREAMBLE));
    end
  end
  wire pre_bad = |pre_lane_bad;
  wire start_bad = |start_lane_bad;

  // first Terminate or Start in the data lanes ends the open frame
  wire [3:0] end_mask = data_mask & (is_term | is_start);
  wire has_end = |end_mask;
  wire [1:0] end_lane = end_mask[0] ? 2'd0 : end_mask[1] ? 2'd1 : end_mask[2] ? 2'd2 : 2'd3;
  wire end_term = has_end && is_term[end_lane];
  wire end_start = has_end && !is_term[end_lane];
  wire [3:0] before_end = has_end ? lanes_below(end_lane) : 4'b1111;

  // control characters before the end, inside the first MAX_LEN bytes of the
  // value taken at the Start
  wire [15:0] max_len = {{(16 - `TM_LEN_W) {1'b0}}, frame_max_len_reg};
  wire [15:0] max_plus_lane = max_len + {14'd0, lane_reg};
  wire [3:0] below_max = {
    pos_reg + 16'd3 < max_plus_lane,
    pos_reg + 16'd2 < max_plus_lane,
    pos_reg + 16'd1 < max_plus_lane,
    pos_reg < max_plus_lane
  };
  wire err_now = |(data_mask & rxc_reg & before_end & below_max);

  // end position: frame length including FCS
  wire [15:0] end_pos = pos_reg + {14'd0, end_lane} - {14'd0, lane_reg};
  wire end_in_word = end_lane <= lane_reg;

  // ---------------------------------------------------------------------------
  // Emission decision
  // ---------------------------------------------------------------------------
  reg pend_reg;
  reg [2:0] pend_bytes_reg;
  reg pend_oversize_reg;
  reg pend_runt_reg;
  reg pend_err_reg;
  reg sof_due_reg;

  wire emitting = active_reg && age_reg == AGE_DATA;
  wire early = active_reg && (age_reg == 3'd2 || age_reg == 3'd3);

  wire end_now = emitting && end_term && end_in_word && (end_pos <= max_len);
  wire oversize_now = emitting && !end_now && (max_len <= pos_reg);
  wire trunc_now = emitting && !end_now && !oversize_now && end_start;
  wire pend_set_late = emitting && !end_now && !oversize_now && end_term;
  wire pend_set_early = early && !pre_bad && end_term && (end_pos > 16'd4);
  wire pend_set = pend_set_late || pend_set_early;

  wire drop_runt = early && !pre_bad && end_term && (end_pos <= 16'd4);
  wire drop_cut = early && !pre_bad && end_start;
  wire drop_pre = pre_bad;

  reg emit_valid;
  reg emit_last;
  reg [2:0] emit_bytes;
  reg emit_fcs_check;
  reg [`TM_STAT_W-1:0] emit_status;

  always @(*) begin
    emit_valid = emitting || pend_reg;
    emit_last = 1'b0;
    emit_bytes = 3'd4;
    emit_fcs_check = 1'b0;
    emit_status = {`TM_STAT_W{1'b0}};
    if (pend_reg) begin
      emit_last = 1'b1;
      emit_bytes = pend_bytes_reg;
      emit_fcs_check = !pend_oversize_reg;
      emit_status[`TM_STAT_OVERSIZE] = pend_oversize_reg;
      emit_status[`TM_STAT_RUNT] = pend_runt_reg;
      emit_status[`TM_STAT_XGMII] = pend_err_reg;
    end else if (end_now) begin
      emit_last = 1'b1;
      emit_bytes = {1'b0, end_lane} - {1'b0, lane_reg} + 3'd4;
      emit_fcs_check = 1'b1;
      emit_status[`TM_STAT_RUNT] = end_pos < MIN_LEN;
      emit_status[`TM_STAT_XGMII] = err_reg || err_now;
    end else if (oversize_now) begin
      emit_last = 1'b1;
      emit_bytes = max_len[2:0] - pos_reg[2:0] + 3'd4;
      emit_status[`TM_STAT_OVERSIZE] = 1'b1;
      emit_status[`TM_STAT_XGMII] = err_reg || err_now;
    end else if (trunc_now) begin
      emit_last = 1'b1;
      emit_status[`TM_STAT_XGMII] = 1'b1;
      emit_status[`TM_STAT_TRUNC] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Realignment and CRC
  // ---------------------------------------------------------------------------
  reg  [ 1:0] align_lane_reg;
  reg  [31:0] aligned_reg;
  reg  [31:0] crc_reg;

  wire [63:0] window = {rxd_reg, in_data_reg};
  wire [31:0] aligned = window[8*align_lane_reg+:32];

  wire        crc_first = active_reg && age_reg == 3'd3;
  wire [31:0] crc_in = crc_first ? CRC_INIT : crc_reg;
  wire [31:0] crc_1 = crc_byte(crc_in, aligned[7:0]);
  wire [31:0] crc_2 = crc_byte(crc_1, aligned[15:8]);
  wire [31:0] crc_3 = crc_byte(crc_2, aligned[23:16]);
  wire [31:0] crc_4 = crc_byte(crc_3, aligned[31:24]);

  reg         crc_ok;
  always @(*) begin
    case (emit_bytes)
      3'd1: crc_ok = crc_1 == CRC_RESIDUE;
      3'd2: crc_ok = crc_2 == CRC_RESIDUE;
      3'd3: crc_ok = crc_3 == CRC_RESIDUE;
      default: crc_ok = crc_4 == CRC_RESIDUE;
    endcase
  end

  always @(posedge clk) begin
    aligned_reg <= aligned;
    crc_reg     <= crc_4;
  end

  // ---------------------------------------------------------------------------
  // Tracker update
  // ---------------------------------------------------------------------------
  wire start_take = any_start && enable_reg && !start_bad;

  always @(posedge clk) begin
    if (rst) begin
      active_reg        <= 1'b0;
      age_reg           <= 3'd0;
      lane_reg          <= 2'd0;
      pos_reg           <= 16'd0;
      err_reg           <= 1'b0;
      align_lane_reg    <= 2'd0;
      pend_reg          <= 1'b0;
      pend_bytes_reg    <= 3'd4;
      pend_oversize_reg <= 1'b0;
      pend_runt_reg     <= 1'b0;
      pend_err_reg      <= 1'b0;
      sof_due_reg       <= 1'b0;
    end else begin
      if (any_start) begin
        active_reg <= start_take;
        age_reg    <= 3'd1;
        lane_reg   <= start_lane;
        err_reg    <= 1'b0;
      end else if (active_reg) begin
        if (end_now || oversize_now || pend_set || drop_runt || drop_pre || drop_cut) begin
          active_reg <= 1'b0;
        end
        if (age_reg != AGE_DATA) age_reg <= age_reg + 3'd1;
        err_reg <= err_reg || err_now;
      end

      pos_reg <= (age_reg == 3'd1) ? 16'd0 : pos_reg + 16'd4;

      if (active_reg && age_reg == 3'd2) align_lane_reg <= lane_reg;

      pend_reg <= pend_set;
      if (pend_set) begin
        pend_oversize_reg <= end_pos > max_len;
        pend_bytes_reg    <= (end_pos > max_len) ? (max_len[2:0] - pos_reg[2:0]) :
            ({1'b0, end_lane} - {1'b0, lane_reg});
        pend_runt_reg <= (end_pos <= max_len) && (end_pos < MIN_LEN);
        pend_err_reg <= err_reg || err_now;
      end

      if (emit_valid) sof_due_reg <= 1'b0;
      else if (active_reg && age_reg == 3'd3 && !(drop_runt || drop_pre || drop_cut))
        sof_due_reg <= 1'b1;
    end
  end

  // MAX_LEN of the open frame, taken with its Start
  always @(posedge clk) begin
    if (any_start) frame_max_len_reg <= max_len_in_reg;
  end

  // ---------------------------------------------------------------------------
  // SFD timestamp
  // ---------------------------------------------------------------------------
  reg [`TM_TIME_W-1:0] cap_time_reg;
  reg [`TM_RAW_W-1:0] cap_raw_reg;
  reg [33:0] offset_reg;
  reg [48:0] sum_reg;
  reg [47:0] sec_reg;
  reg [47:0] sec_up_reg;
  reg [47:0] sec_down_reg;
  reg [`TM_RAW_W-1:0] raw_sum_reg;

  // The tracker runs one cycle behind the pins, so the time of the SFD word
  // is taken one word early: with a lane-0 Start, or at age 1 of another
  // lane. The latency is sampled when the tracker sees the Start, which is
  // the cycle after the Start on the pins.
  wire sfd_on_pins = (any_start && start_lane == 2'd0) ||
      (active_reg && age_reg == 3'd1 && lane_reg != 2'd0);

  reg [17:0] lane_offset;
  always @(*) begin
    case (start_lane)
      2'd0: lane_offset = LANE_OFF_3;
      2'd1: lane_offset = 18'd0;
      2'd2: lane_offset = LANE_OFF_1;
      default: lane_offset = LANE_OFF_2;
    endcase
  end

  wire [48:0] ns_frac = {1'b0, cap_time_reg[`TM_TIME_NS], cap_time_reg[`TM_TIME_FRAC]};
  wire [48:0] sum_up = sum_reg - NS_FRAC_PER_SEC;
  wire [47:0] sum_down = sum_reg[47:0] + NS_FRAC_PER_SEC[47:0];

  // Both times take the offset in two parts: the low 34 bits add it, and the
  // high bits select themselves, one more or one less by the carry and the
  // offset's sign, so no carry ripples through the whole width.
  wire [34:0] sum_low = {1'b0, ns_frac[33:0]} + {1'b0, offset_reg};
  wire [14:0] sum_high_same = ns_frac[48:34];
  wire [14:0] sum_high_up = ns_frac[48:34] + 15'd1;
  wire [14:0] sum_high_down = ns_frac[48:34] - 15'd1;
  wire [14:0] sum_high = (sum_low[34] && !offset_reg[33]) ? sum_high_up :
                         (!sum_low[34] && offset_reg[33]) ? sum_high_down : sum_high_same;

  wire [34:0] raw_low = {1'b0, cap_raw_reg[33:0]} + {1'b0, offset_reg};
  wire [29:0] raw_high_same = cap_raw_reg[63:34];
  wire [29:0] raw_high_up = cap_raw_reg[63:34] + 30'd1;
  wire [29:0] raw_high_down = cap_raw_reg[63:34] - 30'd1;
  wire [29:0] raw_high = (raw_low[34] && !offset_reg[33]) ? raw_high_up :
                         (!raw_low[34] && offset_reg[33]) ? raw_high_down : raw_high_same;

  reg [`TM_TIME_W-1:0] ts_next;
  always @(*) begin
    if (sum_reg[48]) ts_next = {sec_down_reg, sum_down};
    else if (!sum_up[48]) ts_next = {sec_up_reg, sum_up[47:0]};
    else ts_next = {sec_reg, sum_reg[47:0]};
  end

  always @(posedge clk) begin
    if (sfd_on_pins) begin
      cap_time_reg <= time_bus;
      cap_raw_reg  <= raw_bus;
    end
    if (any_start) begin
      offset_reg <= {16'd0, lane_offset} - {2'b00, cfg_rx_latency};
    end
    sum_reg      <= {sum_high, sum_low[33:0]};
    sec_reg      <= cap_time_reg[`TM_TIME_SEC];
    sec_up_reg   <= cap_time_reg[`TM_TIME_SEC] + 48'd1;
    sec_down_reg <= cap_time_reg[`TM_TIME_SEC] - 48'd1;
    raw_sum_reg  <= {raw_high, raw_low[33:0]};
  end

  // ---------------------------------------------------------------------------
  // Output stream and events
  // ---------------------------------------------------------------------------
  reg                  m_valid_reg;
  reg [          31:0] m_data_reg;
  reg [           3:0] m_keep_reg;
  reg                  m_sof_reg;
  reg                  m_eof_reg;
  reg [`TM_STAT_W-1:0] m_status_reg;
  reg [`TM_TIME_W-1:0] m_ts_reg;
  reg [ `TM_RAW_W-1:0] m_raw_reg;
  reg [ `TM_LEN_W-1:0] m_max_len_reg;
  reg                  ev_frame_reg;
  reg                  ev_fcs_reg;
  reg                  ev_runt_reg;
  reg                  ev_oversize_reg;
  reg                  ev_pre_reg;
  reg                  ev_xgmii_reg;

  reg [           3:0] keep_next;
  always @(*) begin
    case (emit_bytes)
      3'd1: keep_next = 4'b0001;
      3'd2: keep_next = 4'b0011;
      3'd3: keep_next = 4'b0111;
      default: keep_next = 4'b1111;
    endcase
  end

  reg [31:0] data_next;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      data_next[8*k+:8] = keep_next[k] ? aligned_reg[8*k+:8] : 8'h00;
    end
  end

  reg [`TM_STAT_W-1:0] status_next;
  always @(*) begin
    status_next = emit_status;
    status_next[`TM_STAT_FCS] = emit_fcs_check && !crc_ok;
  end
  wire emit_sof = emit_valid && sof_due_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg     <= 1'b0;
      m_sof_reg       <= 1'b0;
      m_eof_reg       <= 1'b0;
      m_keep_reg      <= 4'd0;
      m_status_reg    <= {`TM_STAT_W{1'b0}};
      ev_frame_reg    <= 1'b0;
      ev_fcs_reg      <= 1'b0;
      ev_runt_reg     <= 1'b0;
      ev_oversize_reg <= 1'b0;
      ev_pre_reg      <= 1'b0;
      ev_xgmii_reg    <= 1'b0;
    end else begin
      m_valid_reg     <= emit_valid;
      m_sof_reg       <= emit_sof;
      m_eof_reg       <= emit_valid && emit_last;
      m_keep_reg      <= emit_valid ? keep_next : 4'd0;
      m_status_reg    <= (emit_valid && emit_last) ? status_next : {`TM_STAT_W{1'b0}};
      ev_frame_reg    <= emit_valid && emit_last;
      ev_fcs_reg      <= emit_valid && emit_last && status_next[`TM_STAT_FCS];
      ev_runt_reg     <= (emit_valid && emit_last && status_next[`TM_STAT_RUNT]) || drop_runt;
      ev_oversize_reg <= emit_valid && emit_last && status_next[`TM_STAT_OVERSIZE];
      ev_pre_reg      <= drop_pre || (any_start && enable_reg && start_bad);
      ev_xgmii_reg    <= (emit_valid && emit_last && status_next[`TM_STAT_XGMII]) || drop_cut;
    end
  end

  always @(posedge clk) begin
    m_data_reg <= data_next;
    if (emit_sof) begin
      m_ts_reg      <= ts_next;
      m_raw_reg     <= raw_sum_reg;
      m_max_len_reg <= frame_max_len_reg;
    end
  end

  assign m_valid         = m_valid_reg;
  assign m_data          = m_data_reg;
  assign m_keep          = m_keep_reg;
  assign m_sof           = m_sof_reg;
  assign m_eof           = m_eof_reg;
  assign m_status        = m_status_reg;
  assign m_ts            = m_ts_reg;
  assign m_raw           = m_raw_reg;
  assign m_max_len       = m_max_len_reg;
  assign ev_frame        = ev_frame_reg;
  assign ev_fcs_err      = ev_fcs_reg;
  assign ev_runt         = ev_runt_reg;
  assign ev_oversize     = ev_oversize_reg;
  assign ev_bad_preamble = ev_pre_reg;
  assign ev_xgmii_err    = ev_xgmii_reg;

endmodule
