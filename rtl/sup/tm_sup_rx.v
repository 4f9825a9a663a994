// =============================================================================
// tm_sup_rx.v : supervision frame snoop on one receive stream
// =============================================================================
`include "tm_defs.vh"

module tm_sup_rx (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [          47:0] cfg_own_mac,
    input  wire                  s_valid,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    output wire                  rx_take,
    output wire                  rx_own,
    output wire                  rx_malformed,
    output wire [          47:0] rx_mac
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam [3:0] BEAT_TYPE_12 = 4'd3;
  localparam [3:0] BEAT_TYPE_16 = 4'd4;
  localparam [3:0] BEAT_TYPE_22 = 4'd5;
  localparam [3:0] BEAT_LAST = 4'd15;

  // payload words after the supervision EtherType
  localparam [2:0] WORD_VERSION = 3'd0;
  localparam [2:0] WORD_TLV = 3'd1;
  localparam [2:0] WORD_MAC = 3'd2;
  localparam [2:0] WORD_REDBOX_TLV = 3'd3;
  localparam [2:0] WORD_REDBOX_MAC = 3'd4;
  localparam [2:0] WORD_DONE = 3'd5;

  localparam [31:0] DA_HIGH = 32'h004E_1501;  // 01-15-4E-00, byte 0 in lane 0
  localparam [7:0] DA_BYTE_4 = 8'h01;
  localparam [7:0] TLV_HSR = 8'd23;
  localparam [7:0] TLV_PRP = 8'd20;
  localparam [7:0] TLV_REDBOX = 8'd30;
  localparam [7:0] TLV_LENGTH = 8'd6;

  // ===========================================================================
  // Beat position and tag walk
  // ===========================================================================
  reg  [ 3:0] beat_reg;
  reg         open_reg;
  reg         da_reg;
  reg         vlan_reg;
  reg         hsr12_reg;
  reg         hsr16_reg;
  reg         found_reg;
  reg         half_reg;
  reg  [ 2:0] word_reg;
  reg  [15:0] prev_high_reg;

  wire [ 3:0] beat = s_sof ? 4'd0 : beat_reg;
  wire        live = s_valid & (s_sof | open_reg);
  wire [15:0] type_low = {s_data[7:0], s_data[15:8]};
  wire [15:0] type_high = {s_data[23:16], s_data[31:24]};

  // EtherType positions: 12, then 16 behind a VLAN tag, then 18 or 22 behind an
  // HSR tag. A type in lanes 0 and 1 leaves the payload half a word off.
  wire        at_12 = (beat == BEAT_TYPE_12);
  wire        at_16 = (beat == BEAT_TYPE_16) & vlan_reg;
  wire        at_18 = (beat == BEAT_TYPE_16) & hsr12_reg;
  wire        at_22 = (beat == BEAT_TYPE_22) & hsr16_reg;
  wire        found_half = (at_12 | at_16) & (type_low == `TM_ETYPE_PRP_SUP);
  wire        found_full = (at_18 | at_22) & (type_high == `TM_ETYPE_PRP_SUP);
  wire        da_now = (beat == 4'd0) ? (s_data == DA_HIGH) :
                       (beat == 4'd1) ? (da_reg & (s_data[7:0] == DA_BYTE_4)) : da_reg;

  // ===========================================================================
  // Payload words
  // ===========================================================================
  wire [31:0] word = half_reg ? {s_data[15:0], prev_high_reg} : s_data;
  wire        in_payload = found_reg & !s_sof & (word_reg != WORD_DONE);
  wire        word_whole = !s_eof | (half_reg ? (s_keep[1:0] == 2'b11) : (s_keep == 4'hF));

  reg         version_ok_reg;
  reg         tlv_ok_reg;
  reg         whole_reg;
  reg  [47:0] mac_reg;
  reg         redbox_ok_reg;
  reg  [47:0] redbox_mac_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg  <= 4'd0;
      open_reg  <= 1'b0;
      da_reg    <= 1'b0;
      vlan_reg  <= 1'b0;
      hsr12_reg <= 1'b0;
      hsr16_reg <= 1'b0;
      found_reg <= 1'b0;
      half_reg  <= 1'b0;
      word_reg  <= WORD_VERSION;
    end else if (live) begin
      beat_reg <= (beat == BEAT_LAST) ? beat : beat + 4'd1;
      open_reg <= !s_eof;
      da_reg   <= da_now;
      if (s_sof) begin
        vlan_reg  <= 1'b0;
        hsr12_reg <= 1'b0;
        hsr16_reg <= 1'b0;
        found_reg <= 1'b0;
        word_reg  <= WORD_VERSION;
      end
      if (at_12) begin
        vlan_reg  <= (type_low == `TM_ETYPE_VLAN);
        hsr12_reg <= (type_low == `TM_ETYPE_HSR);
      end
      if (at_16) hsr16_reg <= (type_low == `TM_ETYPE_HSR);
      if (found_half | found_full) begin
        found_reg <= 1'b1;
        half_reg  <= found_half;
      end
      if (in_payload) word_reg <= word_reg + 3'd1;
    end
  end

  // fields are overwritten by the next frame, never cleared
  always @(posedge clk) begin
    if (live) begin
      prev_high_reg <= s_data[31:16];
      if (s_sof) whole_reg <= 1'b0;
      if (in_payload) begin
        case (word_reg)
          WORD_VERSION: version_ok_reg <= ({word[3:0], word[15:8]} <= 12'd1);
          WORD_TLV: begin
            tlv_ok_reg       <= ((word[7:0] == TLV_HSR) | (word[7:0] == TLV_PRP)) &
                                (word[15:8] == TLV_LENGTH);
            mac_reg[47:32] <= {word[23:16], word[31:24]};
          end
          WORD_MAC: begin
            mac_reg[31:0] <= {word[7:0], word[15:8], word[23:16], word[31:24]};
            whole_reg     <= word_whole;
            redbox_ok_reg <= 1'b0;
          end
          WORD_REDBOX_TLV: begin
            redbox_ok_reg         <= (word[7:0] == TLV_REDBOX) & (word[15:8] == TLV_LENGTH);
            redbox_mac_reg[47:32] <= {word[23:16], word[31:24]};
          end
          WORD_REDBOX_MAC: begin
            redbox_mac_reg[31:0] <= {word[7:0], word[15:8], word[23:16], word[31:24]};
            if (!word_whole) redbox_ok_reg <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Verdict, the cycle after the last beat
  // ===========================================================================
  // The EtherType makes a supervision frame, so a wrong destination is one of
  // the faults that count it malformed.
  reg ended_reg;
  reg ended_da_reg;

  always @(posedge clk) begin
    if (rst) ended_reg <= 1'b0;
    else ended_reg <= live & s_eof & (found_reg | found_half | found_full) &
                      (s_status == {`TM_STAT_W{1'b0}});
  end

  always @(posedge clk) begin
    if (live && s_eof) ended_da_reg <= da_now;
  end

  wire well_formed = ended_da_reg & version_ok_reg & tlv_ok_reg & whole_reg;

  assign rx_take      = ended_reg & well_formed;
  // the node's own proxy frames come back with its MAC in the RedBox TLV
  assign rx_own       = (mac_reg == cfg_own_mac) |
                        (redbox_ok_reg & (redbox_mac_reg == cfg_own_mac));
  assign rx_malformed = ended_reg & !well_formed;
  assign rx_mac       = mac_reg;

endmodule
