// =============================================================================
// tm_frame_edit_rct.v : PRP trailer append behind the tag editor
// =============================================================================
`include "tm_defs.vh"

module tm_frame_edit_rct (
    input wire clk,
    input wire rst,

    // from the tag editor, trailer fields valid on the first beat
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
    input  wire                  s_append,
    input  wire [           3:0] s_lan,
    input  wire [          15:0] s_seq,

    // to the MAC or stream adapter
    output reg                   m_valid,
    input  wire                  m_ready,
    output reg  [`TM_DATA_W-1:0] m_data,
    output reg  [`TM_KEEP_W-1:0] m_keep,
    output reg                   m_sof,
    output reg                   m_eof,
    output reg  [`TM_STAT_W-1:0] m_status,
    output wire [`TM_DESC_W-1:0] m_desc,
    output wire [`TM_TIME_W-1:0] m_ts,
    output wire [ `TM_RAW_W-1:0] m_raw
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // a frame shorter than PAD_TO bytes is padded with zeros before its trailer
  localparam [`TM_LEN_W-1:0] PAD_TO = 14'd54;
  localparam [`TM_LEN_W-1:0] RCT_BYTES = `TM_RCT_BYTES;
  localparam [11:0] HEAD_PLAIN = 12'd14;
  localparam [11:0] HEAD_VLAN = 12'd18;
  localparam [`TM_LEN_W-1:0] TYPE_BYTE = 14'd12;
  localparam [15:0] VLAN_TYPE = `TM_ETYPE_VLAN;
  localparam [15:0] VLAN_LANES = {VLAN_TYPE[7:0], VLAN_TYPE[15:8]};
  localparam [15:0] SUFFIX = `TM_ETYPE_PRP_SUP;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  reg  [ `TM_LEN_W-1:0] count_reg;
  reg                   append_reg;
  reg  [           3:0] lan_reg;
  reg  [          15:0] seq_reg;
  reg                   vlan_reg;

  // trailer bytes still to send after the frame's last beat
  reg                   tail_reg;
  reg  [ `TM_LEN_W-1:0] start_reg;
  reg  [ `TM_LEN_W-1:0] stop_reg;
  reg  [          11:0] size_reg;
  reg  [`TM_STAT_W-1:0] status_reg;

  // The byte count returns to zero at every frame's end, so the first beat
  // needs no select on s_sof on the way to the trailer position.
  wire [ `TM_LEN_W-1:0] count = count_reg;
  wire                  append = s_sof ? s_append : append_reg;
  wire [           3:0] lan = s_sof ? s_lan : lan_reg;
  wire [          15:0] seq = s_sof ? s_seq : seq_reg;

  reg  [           2:0] in_bytes;
  always @(*) begin
    case (s_keep)
      4'b0001: in_bytes = 3'd1;
      4'b0011: in_bytes = 3'd2;
      4'b0111: in_bytes = 3'd3;
      default: in_bytes = 3'd4;
    endcase
  end

  function [7:0] trailer_byte;
    input [2:0] index;
    input [15:0] number;
    input [3:0] lan_id;
    input [11:0] size;
    begin
      case (index)
        3'd0:    trailer_byte = number[15:8];
        3'd1:    trailer_byte = number[7:0];
        3'd2:    trailer_byte = {lan_id, size[11:8]};
        3'd3:    trailer_byte = size[7:0];
        3'd4:    trailer_byte = SUFFIX[15:8];
        default: trailer_byte = SUFFIX[7:0];
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Trailer position of a frame ending on this beat
  // ---------------------------------------------------------------------------
  wire vlan_now = (count == TYPE_BYTE && s_keep[1]) ? s_data[15:0] == VLAN_LANES : vlan_reg;
  wire [`TM_LEN_W-1:0] total = count + {{(`TM_LEN_W - 3) {1'b0}}, in_bytes};
  wire [`TM_LEN_W-1:0] start = total < PAD_TO ? PAD_TO : total;
  wire [`TM_LEN_W-1:0] stop = start + RCT_BYTES;
  wire [11:0] lsdu = stop[11:0] - (vlan_now ? HEAD_VLAN : HEAD_PLAIN);
  wire close = append && s_eof;

  // ---------------------------------------------------------------------------
  // Output selection
  // ---------------------------------------------------------------------------
  integer lane;
  reg [`TM_LEN_W-1:0] place;
  reg [2:0] offset;

  always @(*) begin
    place    = {`TM_LEN_W{1'b0}};
    offset   = 3'd0;
    m_valid  = s_valid;
    m_data   = s_data;
    m_keep   = s_keep;
    m_sof    = s_sof;
    m_eof    = s_eof;
    m_status = s_status;

    if (tail_reg) begin
      m_valid  = 1'b1;
      m_sof    = 1'b0;
      m_eof    = stop_reg <= count_reg + 14'd4;
      m_status = m_eof ? status_reg : {`TM_STAT_W{1'b0}};
      for (lane = 0; lane < 4; lane = lane + 1) begin
        place = count_reg + lane[`TM_LEN_W-1:0];
        offset = place[2:0] - start_reg[2:0];
        m_data[8*lane+:8] = place >= start_reg ? trailer_byte(offset, seq_reg, lan_reg, size_reg) :
            8'd0;
        m_keep[lane] = place < stop_reg;
      end
    end else if (close) begin
      // The last beat takes the first padding or trailer bytes in its free
      // lanes. At most three lanes are free, so a tail beat always follows.
      m_keep   = 4'b1111;
      m_eof    = 1'b0;
      m_status = {`TM_STAT_W{1'b0}};
      for (lane = 0; lane < 4; lane = lane + 1) begin
        place  = count + lane[`TM_LEN_W-1:0];
        offset = place[2:0] - start[2:0];
        if (lane[2:0] >= in_bytes)
          m_data[8*lane+:8] = place >= start ? trailer_byte(offset, seq, lan, lsdu) : 8'd0;
      end
    end
  end

  assign s_ready = !tail_reg && m_ready;
  assign m_desc  = s_desc;
  assign m_ts    = s_ts;
  assign m_raw   = s_raw;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  wire take = s_valid && s_ready;

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {`TM_LEN_W{1'b0}};
      append_reg <= 1'b0;
      vlan_reg   <= 1'b0;
      tail_reg   <= 1'b0;
    end else begin
      if (tail_reg && m_ready) begin
        count_reg <= m_eof ? {`TM_LEN_W{1'b0}} : count_reg + 14'd4;
        if (m_eof) tail_reg <= 1'b0;
      end

      if (take) begin
        count_reg  <= (s_eof && !close) ? {`TM_LEN_W{1'b0}} : count + 14'd4;
        append_reg <= append;
        vlan_reg   <= vlan_now && !s_eof;
        if (close) tail_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take && s_sof) begin
      lan_reg <= s_lan;
      seq_reg <= s_seq;
    end
    if (take && close) begin
      start_reg  <= start;
      stop_reg   <= stop;
      size_reg   <= lsdu;
      status_reg <= s_status;
    end
  end

endmodule
