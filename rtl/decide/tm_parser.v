// =============================================================================
// tm_parser.v : frame header and PTP field extraction
// =============================================================================
`include "tm_defs.vh"

module tm_parser (
    input wire clk,
    input wire rst,

    // tapped ingress stream
    input wire                  s_valid,
    input wire                  s_ready,
    input wire [`TM_DATA_W-1:0] s_data,
    input wire [`TM_KEEP_W-1:0] s_keep,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [`TM_STAT_W-1:0] s_status,

    // header
    output reg                 hdr_valid,
    output reg [`TM_HDR_W-1:0] hdr,

    // PTP sequenceId and CRC-16 of sourcePortIdentity
    output reg        ptp_valid,
    output reg [15:0] ptp_seq_id,
    output reg [15:0] ptp_src_crc,

    // frame end
    output reg                  end_valid,
    output reg [`TM_STAT_W-1:0] end_status,
    output reg [ `TM_LEN_W-1:0] end_len,
    output reg [ `TM_RCT_W-1:0] end_rct
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam BEAT_W = 4;
  localparam HEAD_BEATS = 8;
  localparam [BEAT_W-1:0] HEAD_LAST = 4'd7;
  localparam BEAT_MAX = 4'd15;
  localparam [`TM_LEN_W-1:0] LEN_MAX = {`TM_LEN_W{1'b1}};

  // beat holding the sequenceId for each tag combination
  localparam [BEAT_W-1:0] SEQ_BEAT_PLAIN = 4'd11;  // bytes 44 to 45
  localparam [BEAT_W-1:0] SEQ_BEAT_VLAN = 4'd12;  // bytes 48 to 49
  localparam [BEAT_W-1:0] SEQ_BEAT_HSR = 4'd12;  // bytes 50 to 51
  localparam [BEAT_W-1:0] SEQ_BEAT_BOTH = 4'd13;  // bytes 54 to 55

  // first byte of sourcePortIdentity, 10 bytes ending just before the sequenceId
  localparam [5:0] SRC_BYTE_PLAIN = 6'd34;
  localparam [5:0] SRC_BYTE_VLAN = 6'd38;
  localparam [5:0] SRC_BYTE_HSR = 6'd40;
  localparam [5:0] SRC_BYTE_BOTH = 6'd44;
  localparam [5:0] SRC_BYTES = 6'd10;
  localparam [15:0] SRC_CRC_INIT = 16'hFFFF;

  // ---------------------------------------------------------------------------
  // Beat tracking
  // ---------------------------------------------------------------------------
  wire                 beat = s_valid && s_ready;
  wire                 first = beat && s_sof;

  reg                  in_frame_reg;
  reg  [   BEAT_W-1:0] beat_index_reg;
  reg  [`TM_LEN_W-1:0] length_reg;
  reg                  hdr_done_reg;
  reg                  seq_done_reg;

  wire                 active = first || (beat && in_frame_reg);
  wire [   BEAT_W-1:0] beat_index = s_sof ? {BEAT_W{1'b0}} : beat_index_reg;
  wire [`TM_LEN_W-1:0] length_before = s_sof ? {`TM_LEN_W{1'b0}} : length_reg;

  reg  [          2:0] keep_count;
  always @(*) begin
    case (s_keep)
      4'b0001: keep_count = 3'd1;
      4'b0011: keep_count = 3'd2;
      4'b0111: keep_count = 3'd3;
      4'b1111: keep_count = 3'd4;
      default: keep_count = 3'd4;
    endcase
  end

  wire [`TM_LEN_W:0] length_sum = {1'b0, length_before} + {{(`TM_LEN_W - 2) {1'b0}}, keep_count};
  wire [`TM_LEN_W-1:0] length_next = length_sum[`TM_LEN_W] ? LEN_MAX : length_sum[`TM_LEN_W-1:0];

  // bytes beyond the last valid lane read as zero
  wire [`TM_DATA_W-1:0] data_masked = s_data & {{8{s_keep[3]}}, {8{s_keep[2]}}, {8{s_keep[1]}}, {8{s_keep[0]}}};

  // ---------------------------------------------------------------------------
  // First 32 bytes
  // ---------------------------------------------------------------------------
  reg [`TM_DATA_W-1:0] head_reg[0:HEAD_BEATS-1];
  reg [`TM_DATA_W-1:0] head_next[0:HEAD_BEATS-1];

  integer i;
  always @(*) begin
    for (i = 0; i < HEAD_BEATS; i = i + 1) begin
      if (s_sof) head_next[i] = {`TM_DATA_W{1'b0}};
      else head_next[i] = head_reg[i];
      if (beat_index == i[BEAT_W-1:0]) head_next[i] = data_masked;
    end
  end

  always @(posedge clk) begin
    if (active && !beat_index[3]) begin
      for (i = 0; i < HEAD_BEATS; i = i + 1) head_reg[i] <= head_next[i];
    end
  end

  // The fields are decoded from the header as it stands without the
  // start-of-frame clear, which keeps s_sof off the long decode paths. A frame
  // that ends on its first beat gets its header from the first beat alone.
  reg [`TM_DATA_W-1:0] head_cont[0:HEAD_BEATS-1];
  always @(*) begin
    for (i = 0; i < HEAD_BEATS; i = i + 1)
    head_cont[i] = (beat_index_reg == i[BEAT_W-1:0]) ? data_masked : head_reg[i];
  end

  wire [8*HEAD_BEATS*4-1:0] head_flat = {
    head_cont[7],
    head_cont[6],
    head_cont[5],
    head_cont[4],
    head_cont[3],
    head_cont[2],
    head_cont[1],
    head_cont[0]
  };

  // ---------------------------------------------------------------------------
  // Field extraction
  // ---------------------------------------------------------------------------
  wire [7:0] tci_high = head_flat[8*14+:8];
  wire [7:0] tci_low = head_flat[8*15+:8];
  wire [15:0] type_outer = {head_flat[8*12+:8], head_flat[8*13+:8]};
  wire vlan = type_outer == `TM_ETYPE_VLAN;
  wire [15:0] type_inner = vlan ? {head_flat[8*16+:8], head_flat[8*17+:8]} : type_outer;
  wire hsr = type_inner == `TM_ETYPE_HSR;

  wire [7:0] hsr_byte0 = vlan ? head_flat[8*18+:8] : head_flat[8*14+:8];
  wire [7:0] hsr_byte1 = vlan ? head_flat[8*19+:8] : head_flat[8*15+:8];
  wire [7:0] hsr_byte2 = vlan ? head_flat[8*20+:8] : head_flat[8*16+:8];
  wire [7:0] hsr_byte3 = vlan ? head_flat[8*21+:8] : head_flat[8*17+:8];
  wire [15:0] hsr_type = vlan ? {head_flat[8*22+:8], head_flat[8*23+:8]} : {head_flat[8*18+:8], head_flat[8*19+:8]};
  wire [15:0] ether_type = hsr ? hsr_type : type_inner;

  wire ptp = ether_type == `TM_ETYPE_PTP;
  wire supervision = ether_type == `TM_ETYPE_PRP_SUP;

  // PTP header at byte 14, 18, 20 or 24
  reg [7:0] ptp_byte0;
  reg [7:0] ptp_byte4;
  reg [7:0] ptp_byte6;
  always @(*) begin
    case ({
      vlan, hsr
    })
      2'b00: begin
        ptp_byte0 = head_flat[8*14+:8];
        ptp_byte4 = head_flat[8*18+:8];
        ptp_byte6 = head_flat[8*20+:8];
      end
      2'b10: begin
        ptp_byte0 = head_flat[8*18+:8];
        ptp_byte4 = head_flat[8*22+:8];
        ptp_byte6 = head_flat[8*24+:8];
      end
      2'b01: begin
        ptp_byte0 = head_flat[8*20+:8];
        ptp_byte4 = head_flat[8*24+:8];
        ptp_byte6 = head_flat[8*26+:8];
      end
      default: begin
        ptp_byte0 = head_flat[8*24+:8];
        ptp_byte4 = head_flat[8*28+:8];
        ptp_byte6 = head_flat[8*30+:8];
      end
    endcase
  end

  wire [47:0] dest_addr = {
    head_flat[8*0+:8],
    head_flat[8*1+:8],
    head_flat[8*2+:8],
    head_flat[8*3+:8],
    head_flat[8*4+:8],
    head_flat[8*5+:8]
  };
  wire [47:0] source_addr = {
    head_flat[8*6+:8],
    head_flat[8*7+:8],
    head_flat[8*8+:8],
    head_flat[8*9+:8],
    head_flat[8*10+:8],
    head_flat[8*11+:8]
  };

  // a frame that ends before its last recognized tag is complete
  wire [`TM_LEN_W-1:0] tag_end = hsr ? (vlan ? 14'd22 : 14'd18) : (vlan ? 14'd18 : 14'd14);
  wire short_frame = length_next < tag_end;

  reg [`TM_HDR_W-1:0] hdr_fields;
  always @(*) begin
    hdr_fields                     = {`TM_HDR_W{1'b0}};
    hdr_fields[`TM_HDR_DA]         = dest_addr;
    hdr_fields[`TM_HDR_SA]         = source_addr;
    hdr_fields[`TM_HDR_VLAN]       = vlan;
    hdr_fields[`TM_HDR_PCP]        = vlan ? tci_high[7:5] : 3'd0;
    hdr_fields[`TM_HDR_VID]        = vlan ? {tci_high[3:0], tci_low} : 12'd0;
    hdr_fields[`TM_HDR_HSR]        = hsr;
    hdr_fields[`TM_HDR_PATH]       = hsr ? hsr_byte0[7:4] : 4'd0;
    hdr_fields[`TM_HDR_SIZE]       = hsr ? {hsr_byte0[3:0], hsr_byte1} : 12'd0;
    hdr_fields[`TM_HDR_SEQ]        = hsr ? {hsr_byte2, hsr_byte3} : 16'd0;
    hdr_fields[`TM_HDR_ETYPE]      = ether_type;
    hdr_fields[`TM_HDR_PTP]        = ptp;
    hdr_fields[`TM_HDR_PTP_TYPE]   = ptp ? ptp_byte0[3:0] : 4'd0;
    hdr_fields[`TM_HDR_PTP_DOMAIN] = ptp ? ptp_byte4 : 8'd0;
    hdr_fields[`TM_HDR_TWO_STEP]   = ptp && ptp_byte6[1];
    hdr_fields[`TM_HDR_SUP]        = supervision;
    hdr_fields[`TM_HDR_PDELAY]     = dest_addr == `TM_MAC_PDELAY;
    hdr_fields[`TM_HDR_SHORT]      = short_frame;
  end

  reg [`TM_HDR_W-1:0] hdr_first;
  always @(*) begin
    hdr_first = {`TM_HDR_W{1'b0}};
    hdr_first[`TM_HDR_DA] = {
      data_masked[7:0], data_masked[15:8], data_masked[23:16], data_masked[31:24], 16'd0
    };
    hdr_first[`TM_HDR_SHORT] = 1'b1;
  end

  // DEI, the major SDO nibble and the other flags are not needed
  wire unused_fields = &{
    1'b0,
    head_flat[8*25+:8],
    head_flat[8*27+:8],
    head_flat[8*29+:8],
    head_flat[8*31+:8],
    tci_high[4], ptp_byte0[7:4], ptp_byte6[7:2], ptp_byte6[0]};

  wire hdr_now = active && !(hdr_done_reg && !s_sof) && (s_eof || beat_index == HEAD_LAST);

  // ---------------------------------------------------------------------------
  // PTP sequenceId
  // ---------------------------------------------------------------------------
  reg ptp_reg;
  reg [BEAT_W-1:0] seq_beat_reg;
  reg seq_high_reg;

  reg [BEAT_W-1:0] seq_beat;
  always @(*) begin
    case ({
      vlan, hsr
    })
      2'b00:   seq_beat = SEQ_BEAT_PLAIN;
      2'b10:   seq_beat = SEQ_BEAT_VLAN;
      2'b01:   seq_beat = SEQ_BEAT_HSR;
      default: seq_beat = SEQ_BEAT_BOTH;
    endcase
  end

  // the header decides the beat for later beats, the beats before it are too early
  wire seq_here = active && hdr_done_reg && !s_sof && ptp_reg && !seq_done_reg && beat_index == seq_beat_reg;
  wire end_in_header = active && s_eof && (s_sof || !hdr_done_reg);
  wire end_after_header = active && s_eof && !s_sof && hdr_done_reg && !seq_done_reg && !seq_here;
  wire seq_at_end = (end_in_header && !s_sof && ptp) || (end_after_header && ptp_reg);
  wire [15:0] seq_value = seq_high_reg ? {data_masked[23:16], data_masked[31:24]} : {data_masked[7:0], data_masked[15:8]};

  // ---------------------------------------------------------------------------
  // sourcePortIdentity CRC
  // ---------------------------------------------------------------------------
  function [15:0] crc16_byte;
    input [15:0] crc;
    input [7:0] value;
    integer bit_index;
    begin
      crc16_byte = crc ^ {value, 8'd0};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1)
      crc16_byte = crc16_byte[15] ? {crc16_byte[14:0], 1'b0} ^ 16'h1021 : {crc16_byte[14:0], 1'b0};
    end
  endfunction

  reg [5:0] src_first;
  always @(*) begin
    case ({
      vlan, hsr
    })
      2'b00:   src_first = SRC_BYTE_PLAIN;
      2'b10:   src_first = SRC_BYTE_VLAN;
      2'b01:   src_first = SRC_BYTE_HSR;
      default: src_first = SRC_BYTE_BOTH;
    endcase
  end

  reg  [ 5:0] src_first_reg;
  reg  [15:0] src_crc_reg;

  // the identity never starts before byte 34, so the header is always decided first
  wire        src_beat = active && hdr_done_reg && !s_sof && ptp_reg;
  wire [ 5:0] beat_byte = {beat_index, 2'b00};

  reg  [15:0] src_crc_next;
  reg  [ 5:0] lane_byte;
  always @(*) begin
    src_crc_next = src_crc_reg;
    for (i = 0; i < 4; i = i + 1) begin
      lane_byte = beat_byte + i[5:0];
      if (lane_byte >= src_first_reg && lane_byte < src_first_reg + SRC_BYTES)
        src_crc_next = crc16_byte(src_crc_next, data_masked[8*i+:8]);
    end
  end

  // ---------------------------------------------------------------------------
  // Redundancy control trailer
  // ---------------------------------------------------------------------------
  // The last six bytes can span the current beat and the two before it. Of
  // the older beat only its last byte can belong to the trailer.
  reg  [`TM_DATA_W-1:0] back1_reg;
  reg  [           7:0] back2_reg;
  wire [          71:0] tail_window = {data_masked, back1_reg, back2_reg};

  reg  [          47:0] trailer;
  always @(*) begin
    case (s_keep)
      4'b0001: trailer = tail_window[8*0+:48];
      4'b0011: trailer = tail_window[8*1+:48];
      4'b0111: trailer = tail_window[8*2+:48];
      default: trailer = tail_window[8*3+:48];
    endcase
  end

  wire [15:0] rct_seq = {trailer[7:0], trailer[15:8]};
  wire [3:0] rct_lan = trailer[23:20];
  wire [11:0] rct_size = {trailer[19:16], trailer[31:24]};
  wire [15:0] rct_suffix = {trailer[39:32], trailer[47:40]};

  // the size counts from the byte after the EtherType or the VLAN tag
  wire [`TM_LEN_W-1:0] rct_header = vlan ? 14'd18 : 14'd14;
  wire [`TM_LEN_W-1:0] rct_min = vlan ? 14'd24 : 14'd20;
  wire [`TM_LEN_W-1:0] rct_total = {2'b00, rct_size} + rct_header;
  wire rct_room = length_next >= rct_min;
  wire rct_suffix_ok = rct_suffix == `TM_ETYPE_PRP_SUP;

  reg [`TM_RCT_W-1:0] rct_fields;
  always @(*) begin
    rct_fields = {`TM_RCT_W{1'b0}};
    if (rct_room) begin
      rct_fields[`TM_RCT_VALID]  = rct_suffix_ok && rct_total == length_next;
      rct_fields[`TM_RCT_SUFFIX] = rct_suffix_ok;
      rct_fields[`TM_RCT_LAN]    = rct_lan;
      rct_fields[`TM_RCT_SEQ]    = rct_seq;
      rct_fields[`TM_RCT_SIZE]   = rct_size;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      beat_index_reg <= {BEAT_W{1'b0}};
      length_reg     <= {`TM_LEN_W{1'b0}};
      hdr_done_reg   <= 1'b0;
      seq_done_reg   <= 1'b0;
      ptp_reg        <= 1'b0;
      seq_beat_reg   <= {BEAT_W{1'b0}};
      seq_high_reg   <= 1'b0;
      src_first_reg  <= SRC_BYTE_PLAIN;
      hdr_valid      <= 1'b0;
      ptp_valid      <= 1'b0;
      end_valid      <= 1'b0;
    end else begin
      hdr_valid <= hdr_now;
      ptp_valid <= seq_here || seq_at_end;
      end_valid <= active && s_eof;

      if (active) begin
        in_frame_reg   <= !s_eof;
        beat_index_reg <= (beat_index == BEAT_MAX) ? BEAT_MAX : beat_index + 4'd1;
        length_reg     <= length_next;
        if (s_sof) begin
          hdr_done_reg <= 1'b0;
          seq_done_reg <= 1'b0;
        end
        if (hdr_now) begin
          hdr_done_reg  <= 1'b1;
          ptp_reg       <= ptp;
          seq_beat_reg  <= seq_beat;
          seq_high_reg  <= hsr;
          src_first_reg <= src_first;
        end
        if (seq_here) seq_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hdr_now) hdr <= s_sof ? hdr_first : hdr_fields;
    if (seq_here || seq_at_end) begin
      ptp_seq_id  <= seq_here ? seq_value : 16'd0;
      ptp_src_crc <= seq_here ? src_crc_next : 16'd0;
    end
    if (hdr_now) src_crc_reg <= SRC_CRC_INIT;
    else if (src_beat) src_crc_reg <= src_crc_next;
    if (active) begin
      back1_reg <= data_masked;
      back2_reg <= back1_reg[31:24];
    end
    if (active && s_eof) begin
      end_status <= s_status;
      end_len    <= length_next;
      end_rct    <= rct_fields;
    end
  end

endmodule
