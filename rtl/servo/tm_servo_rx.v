// =============================================================================
// tm_servo_rx.v : grandmaster Sync and Follow_Up receiver of one port
// =============================================================================
`include "tm_defs.vh"

module tm_servo_rx (
    input wire clk,
    input wire rst,

    // servo and this source enabled, grandmaster identity, step flush and
    // the cycles in which a first beat may carry a stamp from before the step
    input wire        cfg_enable,
    input wire [63:0] cfg_gm_id,
    input wire [ 7:0] cfg_domain,
    input wire        flush,
    input wire        stamp_old,

    // receive stream after the MAC
    input wire                  s_valid,
    input wire [`TM_DATA_W-1:0] s_data,
    input wire [`TM_KEEP_W-1:0] s_keep,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [`TM_STAT_W-1:0] s_status,
    input wire [`TM_TIME_W-1:0] s_ts,

    // sample record, held until taken
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`TM_TIME_W-1:0] m_t2,
    output wire [          47:0] m_origin_sec,
    output wire [          31:0] m_origin_ns,
    output wire [          63:0] m_corr_sync,
    output wire [          63:0] m_corr_follow,
    output wire [          15:0] m_seq,

    output wire ev_fu_missing,
    output wire ev_fu_unmatched
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [2:0] HDR_ETYPE = 3'd0;
  localparam [2:0] HDR_VLAN = 3'd1;
  localparam [2:0] HDR_ENCAP_4 = 3'd2;
  localparam [2:0] HDR_ENCAP_5 = 3'd3;
  localparam [2:0] HDR_PTP = 3'd4;
  localparam [2:0] HDR_SKIP = 3'd5;

  localparam [3:0] WORD_HEAD = 4'd0;
  localparam [3:0] WORD_DOMAIN = 4'd1;
  localparam [3:0] WORD_CORR_HI = 4'd2;
  localparam [3:0] WORD_CORR_LO = 4'd3;
  localparam [3:0] WORD_GM_HI = 4'd5;
  localparam [3:0] WORD_GM_LO = 4'd6;
  localparam [3:0] WORD_SEQ = 4'd7;
  localparam [3:0] WORD_SEC_HI = 4'd8;
  localparam [3:0] WORD_SEC_LO = 4'd9;
  localparam [3:0] WORD_NS = 4'd10;
  localparam [3:0] WORD_PAST = 4'd11;

  localparam [15:0] MIN_MESSAGE = 16'd44;
  localparam [3:0] PTP_VERSION = 4'd2;


  // ===========================================================================
  // Beat position and header walk
  // ===========================================================================
  reg  [ 2:0] beat_reg;
  reg  [ 2:0] hdr_reg;
  reg  [ 3:0] word_reg;
  reg         split_reg;
  reg  [15:0] prev_hi_reg;
  reg         skip_reg;

  wire [ 7:0] lane0 = s_data[7:0];
  wire [ 7:0] lane1 = s_data[15:8];
  wire [ 7:0] lane2 = s_data[23:16];
  wire [ 7:0] lane3 = s_data[31:24];
  wire [15:0] type_low = {lane0, lane1};
  wire [15:0] type_high = {lane2, lane3};

  wire [ 2:0] beat = s_sof ? 3'd0 : beat_reg;
  wire [ 2:0] hdr = s_sof ? HDR_ETYPE : hdr_reg;

  reg  [ 2:0] hdr_next;
  reg         split_next;

  always @(*) begin
    hdr_next   = hdr;
    split_next = split_reg;
    case (hdr)
      HDR_ETYPE:
      if (beat == 3'd3) begin
        if (type_low == `TM_ETYPE_PTP) begin
          hdr_next   = HDR_PTP;
          split_next = 1'b1;
        end else if (type_low == `TM_ETYPE_VLAN) hdr_next = HDR_VLAN;
        else if (type_low == `TM_ETYPE_HSR) hdr_next = HDR_ENCAP_4;
        else hdr_next = HDR_SKIP;
      end
      HDR_VLAN: begin
        if (type_low == `TM_ETYPE_PTP) begin
          hdr_next   = HDR_PTP;
          split_next = 1'b1;
        end else if (type_low == `TM_ETYPE_HSR) hdr_next = HDR_ENCAP_5;
        else hdr_next = HDR_SKIP;
      end
      HDR_ENCAP_4, HDR_ENCAP_5: begin
        if (beat == ((hdr == HDR_ENCAP_4) ? 3'd4 : 3'd5)) begin
          hdr_next   = (type_high == `TM_ETYPE_PTP) ? HDR_PTP : HDR_SKIP;
          split_next = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // An untagged or VLAN-only PTP message starts in lane 2, so its words are
  // realigned from the upper half of the beat before and the lower half of
  // this one.
  wire [31:0] word_data = split_reg ? {s_data[15:0], prev_hi_reg} : s_data;
  wire word_whole = split_reg ? (s_keep[1:0] == 2'b11) : (s_keep == 4'b1111);
  wire        word_valid = s_valid && !s_sof && (hdr_reg == HDR_PTP) && word_whole &&
                           (word_reg != WORD_PAST);
  wire [7:0] byte0 = word_data[7:0];
  wire [7:0] byte1 = word_data[15:8];
  wire [7:0] byte2 = word_data[23:16];
  wire [7:0] byte3 = word_data[31:24];
  wire [31:0] word_value = {byte0, byte1, byte2, byte3};

  always @(posedge clk) begin
    if (rst) begin
      beat_reg     <= 3'd0;
      hdr_reg      <= HDR_SKIP;
      word_reg     <= 4'd0;
      split_reg    <= 1'b0;
      skip_reg     <= 1'b0;
    end else begin
      if (s_valid) begin
        beat_reg     <= (beat == 3'd7) ? beat : beat + 3'd1;
        hdr_reg      <= hdr_next;
        split_reg    <= split_next;
        if (s_sof) word_reg <= 4'd0;
        else if (word_valid) word_reg <= word_reg + 4'd1;
        if (s_sof) skip_reg <= !cfg_enable;
      end
    end
  end

  // stamp from before the step
  reg old_reg;

  wire old_now = (s_valid && s_sof) ? stamp_old : (old_reg || stamp_old);

  always @(posedge clk) begin
    if (rst) old_reg <= 1'b0;
    else old_reg <= old_now;
  end

  always @(posedge clk) begin
    if (s_valid) prev_hi_reg <= s_data[31:16];
  end

  // ===========================================================================
  // Field capture and checks
  // ===========================================================================
  reg [           3:0] type_reg;
  reg                  two_step_reg;
  reg [          63:0] corr_reg;
  reg [          15:0] seq_reg;
  reg [          47:0] origin_sec_reg;
  reg [          31:0] origin_ns_reg;
  reg [`TM_TIME_W-1:0] t2_reg;
  reg                  good_reg;
  reg                  whole_reg;

  reg                  good_now;

  always @(*) begin
    good_now = s_sof ? 1'b1 : good_reg;
    if (word_valid) begin
      case (word_reg)
        WORD_HEAD:
        good_now = good_now && (byte1[3:0] == PTP_VERSION) && ({byte2, byte3} >= MIN_MESSAGE) &&
            ((byte0[3:0] == `TM_PTP_SYNC) || (byte0[3:0] == `TM_PTP_FOLLOW_UP));
        WORD_DOMAIN: good_now = good_now && (byte0 == cfg_domain);
        WORD_GM_HI: good_now = good_now && (word_value == cfg_gm_id[63:32]);
        WORD_GM_LO: good_now = good_now && (word_value == cfg_gm_id[31:0]);
        default: ;
      endcase
    end
  end

  wire whole_now = (word_valid && (word_reg == WORD_NS)) || (whole_reg && !s_sof);

  always @(posedge clk) begin
    if (rst) begin
      good_reg  <= 1'b0;
      whole_reg <= 1'b0;
    end else if (s_valid) begin
      good_reg  <= good_now;
      whole_reg <= whole_now;
    end
  end

  // fields are overwritten by the next frame, never cleared
  always @(posedge clk) begin
    if (s_valid && s_sof) t2_reg <= s_ts;
    if (word_valid) begin
      case (word_reg)
        WORD_HEAD:    type_reg <= byte0[3:0];
        WORD_DOMAIN:  two_step_reg <= byte2[1];
        WORD_CORR_HI: corr_reg[63:32] <= word_value;
        WORD_CORR_LO: corr_reg[31:0] <= word_value;
        WORD_SEQ:     seq_reg <= word_value[15:0];
        WORD_SEC_HI:  origin_sec_reg[47:32] <= word_value[15:0];
        WORD_SEC_LO:  origin_sec_reg[31:0] <= word_value;
        WORD_NS:      origin_ns_reg <= word_value;
        default:      ;
      endcase
    end
  end

  // ===========================================================================
  // Frame end
  // ===========================================================================
  reg taken_reg;

  // A Sync whose SFD passed the pins before PTP time showed the step is
  // dropped without a count. A Follow_Up is still taken, so one that meets
  // no pending Sync after the flush counts as unmatched.
  wire stale_sync = old_now && (type_reg == `TM_PTP_SYNC);

  wire frame_good = s_valid && s_eof && (s_status == {`TM_STAT_W{1'b0}}) && good_now && whole_now &&
                    (hdr == HDR_PTP) && !skip_reg && !s_sof && cfg_enable && !stale_sync;

  always @(posedge clk) begin
    if (rst) taken_reg <= 1'b0;
    else taken_reg <= frame_good;
  end

  // ===========================================================================
  // Pending two-step Sync and the sample record
  // ===========================================================================
  reg                   pend_valid_reg;
  reg  [          15:0] pend_seq_reg;
  reg  [          63:0] pend_corr_reg;
  reg  [`TM_TIME_W-1:0] pend_t2_reg;

  reg                   out_valid_reg;
  reg  [`TM_TIME_W-1:0] out_t2_reg;
  reg  [          47:0] out_origin_sec_reg;
  reg  [          31:0] out_origin_ns_reg;
  reg  [          63:0] out_corr_sync_reg;
  reg  [          63:0] out_corr_follow_reg;
  reg  [          15:0] out_seq_reg;
  reg                   missing_reg;
  reg                   unmatched_reg;

  wire                  is_sync = (type_reg == `TM_PTP_SYNC);
  wire                  is_follow = (type_reg == `TM_PTP_FOLLOW_UP);
  wire                  matched = pend_valid_reg && (pend_seq_reg == seq_reg);
  wire                  sync_two = taken_reg && is_sync && two_step_reg;
  wire                  sync_one = taken_reg && is_sync && !two_step_reg;
  wire                  follow_match = taken_reg && is_follow && matched;
  wire                  make_sample = sync_one || follow_match;

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      missing_reg    <= 1'b0;
      unmatched_reg  <= 1'b0;
    end else begin
      missing_reg   <= (sync_two || sync_one) && pend_valid_reg && !flush;
      unmatched_reg <= taken_reg && is_follow && !matched && !flush;

      if (flush || !cfg_enable) pend_valid_reg <= 1'b0;
      else if (sync_two) pend_valid_reg <= 1'b1;
      else if (sync_one || follow_match) pend_valid_reg <= 1'b0;

      if (flush || !cfg_enable) out_valid_reg <= 1'b0;
      else if (make_sample) out_valid_reg <= 1'b1;
      else if (m_ready) out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sync_two) begin
      pend_seq_reg  <= seq_reg;
      pend_corr_reg <= corr_reg;
      pend_t2_reg   <= t2_reg;
    end
    if (make_sample) begin
      out_t2_reg          <= sync_one ? t2_reg : pend_t2_reg;
      out_origin_sec_reg  <= origin_sec_reg;
      out_origin_ns_reg   <= origin_ns_reg;
      out_corr_sync_reg   <= sync_one ? corr_reg : pend_corr_reg;
      out_corr_follow_reg <= sync_one ? 64'd0 : corr_reg;
      out_seq_reg         <= seq_reg;
    end
  end

  assign m_valid         = out_valid_reg;
  assign m_t2            = out_t2_reg;
  assign m_origin_sec    = out_origin_sec_reg;
  assign m_origin_ns     = out_origin_ns_reg;
  assign m_corr_sync     = out_corr_sync_reg;
  assign m_corr_follow   = out_corr_follow_reg;
  assign m_seq           = out_seq_reg;
  assign ev_fu_missing   = missing_reg;
  assign ev_fu_unmatched = unmatched_reg;

endmodule
