// =============================================================================
// tm_tc_edit.v : transparent-clock correctionField edit at a ring egress
// =============================================================================
`include "tm_defs.vh"

module tm_tc_edit (
    input wire clk,
    input wire rst,

    // link delay and asymmetry of the other ring port, signed ns in 16.16
    input wire [`TM_LAT_W-1:0] in_link_delay,
    input wire [`TM_LAT_W-1:0] in_asym,

    // from tm_frame_edit
    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_DESC_W-1:0] s_desc,
    input  wire [ `TM_RAW_W-1:0] s_raw,

    // to tm_mac_tx
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`TM_DATA_W-1:0] m_data,
    output wire [`TM_KEEP_W-1:0] m_keep,
    output wire                  m_sof,
    output wire                  m_eof,
    output wire [`TM_STAT_W-1:0] m_status,
    output wire [`TM_DESC_W-1:0] m_desc,

    // SFD report of tm_mac_tx
    input wire                 mac_ts_valid,
    input wire [`TM_RAW_W-1:0] mac_ts_raw,

    // residence table of this egress
    output wire                      tbl_fill_valid,
    output wire [  `TM_TC_IDX_W-1:0] tbl_fill_idx,
    output wire [`TM_TC_DELTA_W-1:0] tbl_fill_delta,
    output wire                      tbl_rd_valid,
    output wire [  `TM_TC_IDX_W-1:0] tbl_rd_idx,
    input  wire [`TM_TC_DELTA_W-1:0] tbl_rd_delta
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // D, the register stages from the input to the MAC
  localparam DEPTH = 5;
  localparam LAST = DEPTH - 1;
  localparam INDEX_W = 4;
  localparam [INDEX_W-1:0] INDEX_MAX = 4'd15;
  localparam ID_W = 2;
  localparam BLOCK = 16;
  localparam BLOCKS = 4;

  // correctionField offset: Ethernet header, PTP header to the field, tags
  localparam [5:0] CORR_BASE = 6'd22;
  localparam [5:0] CORR_VLAN = 6'd4;
  localparam [5:0] CORR_HSR = 6'd6;

  localparam [63:0] CORR_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam [63:0] CORR_MIN = 64'h8000_0000_0000_0000;

  // ---------------------------------------------------------------------------
  // Lanes of the correctionField
  // ---------------------------------------------------------------------------
  // {in field, byte of the field, 0 the most significant} for one lane
  function [3:0] field_lane;
    input [INDEX_W-1:0] index;
    input [1:0] lane;
    input [5:0] offset;
    reg [5:0] position;
    reg [5:0] distance;
    begin
      position   = {index, lane};
      distance   = position - offset;
      field_lane = {position >= offset && distance < 6'd8, distance[2:0]};
    end
  endfunction

  function [7:0] field_byte;
    input [63:0] value;
    input [2:0] select;
    begin
      field_byte = value[8*(7-select)+:8];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  reg [DEPTH-1:0] line_valid_reg;
  reg [DEPTH-1:0] line_sof_reg;
  reg [DEPTH-1:0] line_eof_reg;
  reg [`TM_DATA_W-1:0] line_data_reg[0:LAST];
  reg [`TM_KEEP_W-1:0] line_keep_reg[0:LAST];
  reg [`TM_STAT_W-1:0] line_status_reg[0:LAST];
  reg [`TM_DESC_W-1:0] line_desc_reg[0:LAST];
  reg [INDEX_W-1:0] line_index_reg[0:LAST-1];
  reg [ID_W-1:0] line_id_reg[0:LAST-1];

  // the line moves as one, held only while the MAC holds a first beat
  wire advance = !line_valid_reg[LAST] || m_ready;
  wire take = s_valid && advance;
  wire take_first = take && s_sof;

  reg [INDEX_W-1:0] in_index_reg;
  reg [ID_W-1:0] in_id_reg;
  wire [INDEX_W-1:0] in_index = s_sof ? {INDEX_W{1'b0}} : in_index_reg;
  wire [ID_W-1:0] in_id = s_sof ? in_id_reg + 1'b1 : in_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_index_reg <= {INDEX_W{1'b0}};
      in_id_reg    <= {ID_W{1'b0}};
    end else if (take) begin
      in_index_reg <= (in_index == INDEX_MAX) ? INDEX_MAX : in_index + 1'b1;
      in_id_reg    <= in_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame record, loaded at each first beat taken
  // ---------------------------------------------------------------------------
  reg [`TM_TC_OP_W-1:0] rec_op_reg;
  reg [`TM_TC_IDX_W-1:0] rec_idx_reg;
  reg [5:0] rec_offset_reg;
  reg [INDEX_W-1:0] rec_first_beat_reg;
  reg [INDEX_W-1:0] rec_last_beat_reg;
  reg [1:0] rec_last_lane_reg;
  reg [ID_W-1:0] rec_id_reg;
  reg [`TM_RAW_W-1:0] rec_raw_reg;
  reg [63:0] corr_cap_reg;
  reg corr_done_reg;

  wire [`TM_TC_OP_W-1:0] desc_op = s_desc[`TM_DESC_TC_OP];
  wire desc_tagged = s_desc[`TM_DESC_HSR_IN] && !s_desc[`TM_DESC_LOCAL];
  wire [5:0] desc_offset = CORR_BASE + (s_desc[`TM_DESC_VLAN_IN] ? CORR_VLAN : 6'd0) +
      (desc_tagged ? CORR_HSR : 6'd0);
  wire [5:0] desc_end = desc_offset + 6'd7;

  always @(posedge clk) begin
    if (rst) begin
      rec_op_reg <= `TM_TC_NONE;
      rec_id_reg <= {ID_W{1'b0}};
    end else if (take_first) begin
      rec_op_reg <= desc_op;
      rec_id_reg <= in_id;
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      rec_idx_reg        <= s_desc[`TM_DESC_TC_IDX];
      rec_offset_reg     <= desc_offset;
      rec_first_beat_reg <= desc_offset[5:2];
      rec_last_beat_reg  <= desc_end[5:2];
      rec_last_lane_reg  <= desc_end[1:0];
      rec_raw_reg        <= s_raw;
    end
  end

  // correctionField bytes as they pass the first stage
  reg [63:0] corr_view;
  reg [3:0] capture_lane;
  integer in_lane;
  always @(*) begin
    corr_view = corr_cap_reg;
    for (in_lane = 0; in_lane < 4; in_lane = in_lane + 1) begin
      capture_lane = field_lane(line_index_reg[0], in_lane[1:0], rec_offset_reg);
      if (line_valid_reg[0] && capture_lane[3])
        corr_view[8*(7-capture_lane[2:0])+:8] = line_data_reg[0][8*in_lane+:8];
    end
  end

  // a frame that ends inside its field is left alone
  wire corr_last_here = line_valid_reg[0] && line_index_reg[0] == rec_last_beat_reg &&
      line_keep_reg[0][rec_last_lane_reg];
  wire corr_ready = corr_done_reg || corr_last_here;

  always @(posedge clk) begin
    if (rst) corr_done_reg <= 1'b0;
    else if (take_first) corr_done_reg <= 1'b0;
    else if (corr_last_here) corr_done_reg <= 1'b1;
  end

  always @(posedge clk) corr_cap_reg <= corr_view;

  // ---------------------------------------------------------------------------
  // Residence read of a Follow_Up
  // ---------------------------------------------------------------------------
  reg rd_valid_reg;
  reg rd_wait_reg;
  reg [`TM_TC_IDX_W-1:0] rd_idx_reg;
  reg [63:0] follow_delta_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      rd_wait_reg  <= 1'b0;
    end else begin
      rd_valid_reg <= take_first && desc_op == `TM_TC_FOLLOW;
      rd_wait_reg  <= rd_valid_reg;
    end
    if (take_first) rd_idx_reg <= s_desc[`TM_DESC_TC_IDX];
    if (rd_wait_reg) follow_delta_reg <= tbl_rd_delta;
  end

  // ---------------------------------------------------------------------------
  // Known part of the delta
  // ---------------------------------------------------------------------------
  // base = link delay + asymmetry - ingress stamp for a Sync, the table's delta
  // for a Follow_Up and zero for a local frame. It runs every cycle and is
  // ready four cycles after the first beat, long before the report.
  // The link delay comes in 2^-8 ns and the asymmetry in 2^-16 ns.
  reg  [40:0] path_sum_reg;
  reg  [31:0] path_high_reg;
  reg  [32:0] base_low_reg;
  reg  [31:0] raw_high_reg;
  reg  [63:0] base_reg;

  wire [40:0] link_wide = {in_link_delay[31], in_link_delay, 8'd0};
  wire [40:0] asym_wide = {{9{in_asym[31]}}, in_asym};
  wire [40:0] path_sum = link_wide + asym_wide;
  wire [32:0] base_low = {1'b0, path_sum_reg[31:0]} + {1'b0, ~rec_raw_reg[31:0]} + 33'd1;
  wire [31:0] base_high = path_high_reg + ~raw_high_reg + {31'd0, base_low_reg[32]};

  always @(posedge clk) begin
    path_sum_reg  <= path_sum;
    path_high_reg <= {{23{path_sum_reg[40]}}, path_sum_reg[40:32]};
    base_low_reg  <= base_low;
    raw_high_reg  <= rec_raw_reg[63:32];
    case (rec_op_reg)
      `TM_TC_SYNC1, `TM_TC_SYNC2: base_reg <= {base_high, base_low_reg[31:0]};
      `TM_TC_FOLLOW: base_reg <= follow_delta_reg;
      default: base_reg <= 64'd0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SFD report
  // ---------------------------------------------------------------------------
  // mac_ts_raw is read without a register of its own, because the MAC holds it
  // up to its next report and the first add stage may fall in the report cycle.

  // A frame that the MAC drops while disabled has no report. It is left
  // unedited and fills nothing rather than take the previous frame's time.
  reg  report_reg;
  wire frame_out = advance && line_valid_reg[LAST-1] && line_sof_reg[LAST-1];

  always @(posedge clk) begin
    if (rst) report_reg <= 1'b0;
    else if (frame_out) report_reg <= 1'b0;
    else if (mac_ts_valid) report_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Add, first stage
  // ---------------------------------------------------------------------------
  // Fires as the beat before the field enters the last stage, which is the
  // report cycle itself for the earliest field (bytes 22 to 29). The three
  // operands are reduced by a carry-save row, and every 16-bit block is added
  // for both carries in, so the second stage only resolves four block carries.
  // The report arrives late in the cycle, which leaves no time for a wider add.
  wire add_first = advance && line_valid_reg[LAST-1] && line_id_reg[LAST-1] == rec_id_reg &&
      line_index_reg[LAST-1] == rec_first_beat_reg - 1'b1 && rec_op_reg != `TM_TC_NONE;

  wire apply = corr_ready && (report_reg || mac_ts_valid || rec_op_reg == `TM_TC_FOLLOW);

  wire [63:0] operand = (rec_op_reg == `TM_TC_FOLLOW) ? 64'd0 : mac_ts_raw;
  wire [63:0] save_sum = operand ^ corr_view ^ base_reg;
  wire [63:0] save_carry = {
    (operand[62:0] & corr_view[62:0]) | (operand[62:0] & base_reg[62:0]) | (corr_view[62:0] & base_reg[62:0]),
    1'b0
  };

  reg a_valid_reg;
  reg [`TM_TC_OP_W-1:0] a_op_reg;
  reg a_apply_reg;
  reg [`TM_TC_IDX_W-1:0] a_idx_reg;
  reg a_corr_max_reg;
  reg a_corr_sign_reg;
  reg [BLOCK:0] a_sum_reg[0:BLOCKS-1];
  reg [BLOCK:0] a_sum_up_reg[0:BLOCKS-1];
  reg [BLOCK:0] a_delta_reg[0:BLOCKS-1];
  reg [BLOCK:0] a_delta_up_reg[0:BLOCKS-1];

  always @(posedge clk) begin
    if (rst) a_valid_reg <= 1'b0;
    else a_valid_reg <= add_first;
  end

  integer k;
  always @(posedge clk) begin
    if (add_first) begin
      a_op_reg        <= rec_op_reg;
      a_apply_reg     <= apply;
      a_idx_reg       <= rec_idx_reg;
      a_corr_max_reg  <= corr_view == CORR_MAX;
      a_corr_sign_reg <= corr_view[63];
      for (k = 0; k < BLOCKS; k = k + 1) begin
        a_sum_reg[k] <= {1'b0, save_sum[BLOCK*k+:BLOCK]} + {1'b0, save_carry[BLOCK*k+:BLOCK]};
        a_sum_up_reg[k] <= {1'b0, save_sum[BLOCK*k+:BLOCK]} +
            {1'b0, save_carry[BLOCK*k+:BLOCK]} + 1'b1;
        a_delta_reg[k] <= {1'b0, operand[BLOCK*k+:BLOCK]} + {1'b0, base_reg[BLOCK*k+:BLOCK]};
        a_delta_up_reg[k] <= {1'b0, operand[BLOCK*k+:BLOCK]} +
            {1'b0, base_reg[BLOCK*k+:BLOCK]} + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Add, second stage: block carries and saturation
  // ---------------------------------------------------------------------------
  reg [63:0] sum;
  reg [63:0] delta;
  reg sum_carry;
  reg delta_carry;
  integer j;
  always @(*) begin
    sum_carry   = 1'b0;
    delta_carry = 1'b0;
    for (j = 0; j < BLOCKS; j = j + 1) begin
      sum[BLOCK*j+:BLOCK] = sum_carry ? a_sum_up_reg[j][BLOCK-1:0] : a_sum_reg[j][BLOCK-1:0];
      sum_carry = sum_carry ? a_sum_up_reg[j][BLOCK] : a_sum_reg[j][BLOCK];
      delta[BLOCK*j+:BLOCK] = delta_carry ? a_delta_up_reg[j][BLOCK-1:0] :
          a_delta_reg[j][BLOCK-1:0];
      delta_carry = delta_carry ? a_delta_up_reg[j][BLOCK] : a_delta_reg[j][BLOCK];
    end
  end

  wire over_up = !a_corr_sign_reg && !delta[63] && sum[63];
  wire over_down = a_corr_sign_reg && delta[63] && !sum[63];

  reg [63:0] result;
  always @(*) begin
    if (a_op_reg == `TM_TC_LOCAL) result = sum;
    else if (a_corr_max_reg || over_up) result = CORR_MAX;
    else if (over_down) result = CORR_MIN;
    else result = sum;
  end

  reg [63:0] result_reg;
  reg edit_reg;
  reg [5:0] edit_offset_reg;
  reg fill_valid_reg;
  reg [`TM_TC_IDX_W-1:0] fill_idx_reg;
  reg [63:0] fill_delta_reg;

  always @(posedge clk) begin
    if (rst) begin
      edit_reg       <= 1'b0;
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= a_valid_reg && a_apply_reg && a_op_reg == `TM_TC_SYNC2;
      if (frame_out) edit_reg <= 1'b0;
      else if (add_first) edit_reg <= apply && rec_op_reg != `TM_TC_SYNC2;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      result_reg     <= result;
      fill_idx_reg   <= a_idx_reg;
      fill_delta_reg <= delta;
    end
    if (add_first) edit_offset_reg <= rec_offset_reg;
  end

  // the field's first beat takes the new sum, its later beats the held one
  wire [63:0] edit_value = a_valid_reg ? result : result_reg;

  // ---------------------------------------------------------------------------
  // Last stage with the edited lanes
  // ---------------------------------------------------------------------------
  reg [`TM_DATA_W-1:0] out_data;
  reg [3:0] out_lane;
  integer edit_lane;
  always @(*) begin
    out_data = line_data_reg[LAST-1];
    for (edit_lane = 0; edit_lane < 4; edit_lane = edit_lane + 1) begin
      out_lane = field_lane(line_index_reg[LAST-1], edit_lane[1:0], edit_offset_reg);
      if (edit_reg && out_lane[3]) out_data[8*edit_lane+:8] = field_byte(edit_value, out_lane[2:0]);
    end
  end

  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= {DEPTH{1'b0}};
    end else if (advance) begin
      line_valid_reg <= {line_valid_reg[LAST-1:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      line_sof_reg       <= {line_sof_reg[LAST-1:0], s_sof};
      line_eof_reg       <= {line_eof_reg[LAST-1:0], s_eof};
      line_data_reg[0]   <= s_data;
      line_keep_reg[0]   <= s_keep;
      line_status_reg[0] <= s_status;
      line_desc_reg[0]   <= s_desc;
      line_index_reg[0]  <= in_index;
      line_id_reg[0]     <= in_id;
      for (stage = 1; stage < LAST; stage = stage + 1) begin
        line_data_reg[stage]  <= line_data_reg[stage-1];
        line_index_reg[stage] <= line_index_reg[stage-1];
        line_id_reg[stage]    <= line_id_reg[stage-1];
      end
      for (stage = 1; stage <= LAST; stage = stage + 1) begin
        line_keep_reg[stage]   <= line_keep_reg[stage-1];
        line_status_reg[stage] <= line_status_reg[stage-1];
        line_desc_reg[stage]   <= line_desc_reg[stage-1];
      end
      line_data_reg[LAST] <= out_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign s_ready        = advance;
  assign m_valid        = line_valid_reg[LAST];
  assign m_data         = line_data_reg[LAST];
  assign m_keep         = line_keep_reg[LAST];
  assign m_sof          = line_sof_reg[LAST];
  assign m_eof          = line_eof_reg[LAST];
  assign m_status       = line_status_reg[LAST];
  assign m_desc         = line_desc_reg[LAST];
  assign tbl_fill_valid = fill_valid_reg;
  assign tbl_fill_idx   = fill_idx_reg;
  assign tbl_fill_delta = fill_delta_reg;
  assign tbl_rd_valid   = rd_valid_reg;
  assign tbl_rd_idx     = rd_idx_reg;

endmodule
