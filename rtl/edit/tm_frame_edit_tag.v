// =============================================================================
// tm_frame_edit_tag.v : HSR tag insertion and removal
// =============================================================================
`include "tm_defs.vh"

module tm_frame_edit_tag (
    input wire clk,
    input wire rst,

    // from the trailer cut, edits valid on the first beat
    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_DESC_W-1:0] s_desc,
    input  wire [`TM_TIME_W-1:0] s_ts,
    input  wire [ `TM_RAW_W-1:0] s_raw,
    input  wire                  s_insert,
    input  wire                  s_remove,
    input  wire [           3:0] s_path,
    input  wire [ `TM_LEN_W-1:0] s_len,

    // to the trailer append
    output reg                   m_valid,
    input  wire                  m_ready,
    output reg  [`TM_DATA_W-1:0] m_data,
    output reg  [`TM_KEEP_W-1:0] m_keep,
    output reg                   m_sof,
    output reg                   m_eof,
    output reg  [`TM_STAT_W-1:0] m_status,
    output reg  [`TM_DESC_W-1:0] m_desc,
    output reg  [`TM_TIME_W-1:0] m_ts,
    output reg  [ `TM_RAW_W-1:0] m_raw
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam INDEX_W = 3;
  localparam [INDEX_W-1:0] INDEX_MAX = 3'd7;
  localparam [INDEX_W-1:0] TAG_BEAT = 3'd3;  // bytes 12 to 15
  localparam [INDEX_W-1:0] TAG_BEAT_VLAN = 3'd4;  // bytes 16 to 19

  // tagged frames shorter than this are padded, and the LSDU size counts the padding
  localparam [`TM_LEN_W-1:0] PAD_LEN = 14'd54;
  localparam [11:0] LSDU_MIN = 12'd46;
  localparam [11:0] LSDU_MIN_VLAN = 12'd42;

  // EtherTypes as they sit in lanes 0 and 1
  localparam [15:0] VLAN_TYPE = `TM_ETYPE_VLAN;
  localparam [15:0] HSR_TYPE = `TM_ETYPE_HSR;
  localparam [15:0] VLAN_LANES = {VLAN_TYPE[7:0], VLAN_TYPE[15:8]};
  localparam [15:0] HSR_LANES = {HSR_TYPE[7:0], HSR_TYPE[15:8]};

  // ---------------------------------------------------------------------------
  // Input hold stage
  // ---------------------------------------------------------------------------
  reg hold_valid_reg;
  reg [`TM_DATA_W-1:0] hold_data_reg;
  reg [`TM_KEEP_W-1:0] hold_keep_reg;
  reg hold_sof_reg;
  reg hold_eof_reg;
  reg [`TM_STAT_W-1:0] hold_status_reg;
  reg [`TM_DESC_W-1:0] hold_desc_reg;
  reg [`TM_TIME_W-1:0] hold_ts_reg;
  reg [`TM_RAW_W-1:0] hold_raw_reg;
  reg hold_insert_reg;
  reg hold_remove_reg;
  reg [3:0] hold_path_reg;
  reg [`TM_LEN_W-1:0] hold_len_reg;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  reg [INDEX_W-1:0] index_reg;
  reg insert_reg;
  reg remove_reg;
  reg shift_reg;
  reg vlan_reg;
  reg [15:0] carry_reg;
  reg tail_reg;
  reg [1:0] tail_bytes_reg;
  reg [`TM_STAT_W-1:0] tail_status_reg;
  reg [11:0] lsdu_reg;
  reg [11:0] lsdu_vlan_reg;
  reg [3:0] path_reg;
  reg [15:0] seq_reg;

  wire advance = !m_valid || m_ready;
  wire [INDEX_W-1:0] index = hold_sof_reg ? {INDEX_W{1'b0}} : index_reg;

  wire insert = hold_sof_reg ? hold_insert_reg : insert_reg;
  wire remove = hold_sof_reg ? hold_remove_reg : remove_reg;
  wire vlan_here = hold_data_reg[15:0] == VLAN_LANES;

  // insertion point found in the data, removal point given by VLAN_IN
  wire                 insert_now = insert && !shift_reg &&
                         ((index == TAG_BEAT && !vlan_here) || (index == TAG_BEAT_VLAN && vlan_reg));
  wire [INDEX_W-1:0] strip_beat = vlan_reg ? TAG_BEAT_VLAN : TAG_BEAT;
  wire drop_now = remove && !shift_reg && index == strip_beat;
  wire carry_now = remove && !shift_reg && index == strip_beat + 3'd1;

  // bytes on the last beat
  reg [2:0] hold_bytes;
  always @(*) begin
    case (hold_keep_reg)
      4'b0001: hold_bytes = 3'd1;
      4'b0011: hold_bytes = 3'd2;
      4'b0111: hold_bytes = 3'd3;
      default: hold_bytes = 3'd4;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Output selection
  // ---------------------------------------------------------------------------
  reg                   load;
  reg                   consume;
  reg  [`TM_DATA_W-1:0] out_data;
  reg  [`TM_KEEP_W-1:0] out_keep;
  reg                   out_eof;
  reg  [`TM_STAT_W-1:0] out_status;
  reg                   tail_next;
  reg  [           1:0] tail_bytes_next;

  wire [          11:0] lsdu_now = vlan_reg ? lsdu_vlan_reg : lsdu_reg;

  // LSDU size from the length without tag, for both tag positions
  wire [ `TM_LEN_W-1:0] frame_len = hold_len_reg;
  wire                  padded = frame_len >= PAD_LEN;
  wire [          11:0] lsdu_long = frame_len[11:0] - 12'd8;
  wire [          11:0] lsdu_long_vlan = frame_len[11:0] - 12'd12;

  always @(*) begin
    load            = 1'b0;
    consume         = 1'b0;
    out_data        = hold_data_reg;
    out_keep        = hold_keep_reg;
    out_eof         = hold_eof_reg;
    out_status      = hold_eof_reg ? hold_status_reg : {`TM_STAT_W{1'b0}};
    tail_next       = 1'b0;
    tail_bytes_next = tail_bytes_reg;

    if (tail_reg) begin
      // leftover bytes of a shifted frame
      load       = advance;
      out_data   = {16'd0, carry_reg};
      out_keep   = tail_bytes_reg == 2'd1 ? 4'b0001 : 4'b0011;
      out_eof    = 1'b1;
      out_status = tail_status_reg;
    end else if (hold_valid_reg && advance) begin
      if (insert_now) begin
        load       = 1'b1;
        out_data   = {lsdu_now[7:0], path_reg, lsdu_now[11:8], HSR_LANES};
        out_keep   = 4'b1111;
        out_eof    = 1'b0;
        out_status = {`TM_STAT_W{1'b0}};
      end else if (drop_now && !hold_eof_reg) begin
        consume = 1'b1;
      end else if (carry_now && !(hold_eof_reg && hold_bytes <= 3'd2)) begin
        consume  = 1'b1;
        load     = hold_eof_reg;
        out_data = {16'd0, hold_data_reg[31:16]};
        out_keep = hold_bytes == 3'd3 ? 4'b0001 : 4'b0011;
      end else if ((drop_now || carry_now) && hold_eof_reg) begin
        // the frame ends inside its tag, so it is closed as truncated
        consume    = 1'b1;
        load       = 1'b1;
        out_status = hold_status_reg | (1'b1 << `TM_STAT_TRUNC);
      end else if (shift_reg) begin
        consume  = 1'b1;
        load     = 1'b1;
        out_data = {hold_data_reg[15:0], carry_reg};
        if (hold_eof_reg && hold_bytes > 3'd2) begin
          out_keep        = 4'b1111;
          out_eof         = 1'b0;
          out_status      = {`TM_STAT_W{1'b0}};
          tail_next       = 1'b1;
          tail_bytes_next = hold_bytes[1:0] - 2'd2;
        end else begin
          out_keep = hold_eof_reg ? (hold_bytes == 3'd1 ? 4'b0111 : 4'b1111) : 4'b1111;
        end
      end else begin
        consume = 1'b1;
        load    = 1'b1;
      end
    end
  end

  assign s_ready = !hold_valid_reg || consume;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
      m_valid        <= 1'b0;
      index_reg      <= {INDEX_W{1'b0}};
      insert_reg     <= 1'b0;
      remove_reg     <= 1'b0;
      shift_reg      <= 1'b0;
      vlan_reg       <= 1'b0;
      tail_reg       <= 1'b0;
      tail_bytes_reg <= 2'd0;
    end else begin
      if (s_ready) hold_valid_reg <= s_valid;

      if (load) m_valid <= 1'b1;
      else if (m_ready) m_valid <= 1'b0;

      if (tail_reg && load) tail_reg <= 1'b0;

      if (consume) begin
        index_reg <= (index == INDEX_MAX) ? INDEX_MAX : index + 3'd1;
        if (hold_sof_reg) begin
          insert_reg <= hold_insert_reg;
          remove_reg <= hold_remove_reg;
          vlan_reg   <= hold_remove_reg && hold_desc_reg[`TM_DESC_VLAN_IN];
        end
        if (insert && index == TAG_BEAT && vlan_here) vlan_reg <= 1'b1;
        if (carry_now) shift_reg <= 1'b1;
        if (hold_eof_reg) begin
          shift_reg      <= 1'b0;
          tail_reg       <= tail_next;
          tail_bytes_reg <= tail_bytes_next;
        end
      end

      if (insert_now && load) shift_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (s_ready && s_valid) begin
      hold_data_reg   <= s_data;
      hold_keep_reg   <= s_keep;
      hold_sof_reg    <= s_sof;
      hold_eof_reg    <= s_eof;
      hold_status_reg <= s_status;
      hold_desc_reg   <= s_desc;
      hold_ts_reg     <= s_ts;
      hold_raw_reg    <= s_raw;
      hold_insert_reg <= s_insert;
      hold_remove_reg <= s_remove;
      hold_path_reg   <= s_path;
      hold_len_reg    <= s_len;
    end

    if (consume && hold_sof_reg) begin
      lsdu_reg      <= padded ? lsdu_long : LSDU_MIN;
      lsdu_vlan_reg <= padded ? lsdu_long_vlan : LSDU_MIN_VLAN;
      path_reg      <= hold_path_reg;
      seq_reg       <= hold_desc_reg[`TM_DESC_SEQ];
    end

    if (insert_now && load) carry_reg <= {seq_reg[7:0], seq_reg[15:8]};
    else if (consume) carry_reg <= hold_data_reg[31:16];

    if (consume && hold_eof_reg) tail_status_reg <= hold_status_reg;

    if (load) begin
      m_data   <= out_data;
      m_keep   <= out_keep;
      m_sof    <= !tail_reg && hold_sof_reg;
      m_eof    <= out_eof;
      m_status <= out_status;
      m_desc   <= hold_desc_reg;
      m_ts     <= hold_ts_reg;
      m_raw    <= hold_raw_reg;
    end
  end

endmodule
