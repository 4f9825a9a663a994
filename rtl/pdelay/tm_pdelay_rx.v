// =============================================================================
// tm_pdelay_rx.v : peer-delay frame capture from the receive stream
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_rx (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  s_valid,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_TIME_W-1:0] s_ts,
    input  wire [ `TM_RAW_W-1:0] s_raw,
    output wire                  rx_valid,
    output wire [           3:0] rx_type,
    output wire [           3:0] rx_sdo,
    output wire [           7:0] rx_domain,
    output wire                  rx_two_step,
    output wire [          63:0] rx_corr,
    output wire [          79:0] rx_source,
    output wire [          15:0] rx_seq,
    output wire [          47:0] rx_stamp_sec,
    output wire [          31:0] rx_stamp_ns,
    output wire [          79:0] rx_requester,
    output wire [          79:0] rx_time,
    output wire [ `TM_RAW_W-1:0] rx_raw
);

  // ---------------------------------------------------------------------------
  // Beat position
  // ---------------------------------------------------------------------------
  reg  [ 4:0] beat_reg;
  reg         vlan_reg;
  reg         match_reg;
  reg         whole_reg;

  wire [ 4:0] beat = s_sof ? 5'd0 : beat_reg;
  wire [ 7:0] lane0 = s_data[7:0];
  wire [ 7:0] lane1 = s_data[15:8];
  wire [ 7:0] lane2 = s_data[23:16];
  wire [ 7:0] lane3 = s_data[31:24];

  // A VLAN tag shifts the PTP message by exactly one beat, so the fields are
  // taken by their position counted without the tag.
  wire        vlan_beat = (beat == 5'd3) && ({lane0, lane1} == `TM_ETYPE_VLAN);
  wire        vlan_now = vlan_reg && !s_sof;
  wire [ 4:0] position = beat - {4'd0, vlan_now};
  wire        field_beat = s_valid && !vlan_beat;

  // ---------------------------------------------------------------------------
  // Header checks
  // ---------------------------------------------------------------------------
  wire [47:0] pdelay_da = `TM_MAC_PDELAY;
  reg         match_now;

  always @(*) begin
    match_now = (beat == 5'd0) ? 1'b1 : match_reg;
    if (field_beat) begin
      case (position)
        5'd0: match_now = ({lane0, lane1, lane2, lane3} == pdelay_da[47:16]);
        5'd1: match_now = match_now && ({lane0, lane1} == pdelay_da[15:0]);
        5'd3:
        match_now = match_now && ({lane0, lane1} == `TM_ETYPE_PTP) && (lane3[3:0] == 4'd2) &&
            ((lane2[3:0] == `TM_PTP_PDELAY_REQ) || (lane2[3:0] == `TM_PTP_PDELAY_RESP) ||
             (lane2[3:0] == `TM_PTP_PDELAY_FU));
        default: ;
      endcase
    end
  end

  wire whole_now = (field_beat && (position == 5'd16) &&
                    ((s_keep == {`TM_KEEP_W{1'b1}}) || !s_eof)) ||
                   (whole_reg && !s_sof);

  // ---------------------------------------------------------------------------
  // Field capture
  // ---------------------------------------------------------------------------
  reg [3:0] type_reg;
  reg [3:0] sdo_reg;
  reg [7:0] domain_reg;
  reg two_step_reg;
  reg [63:0] corr_reg;
  reg [79:0] source_reg;
  reg [15:0] seq_reg;
  reg [47:0] sec_reg;
  reg [31:0] ns_reg;
  reg [79:0] requester_reg;
  reg [79:0] time_reg;
  reg [`TM_RAW_W-1:0] raw_reg;
  reg valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg  <= 5'd0;
      vlan_reg  <= 1'b0;
      match_reg <= 1'b0;
      whole_reg <= 1'b0;
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= 1'b0;
      if (s_valid) begin
        beat_reg  <= (beat == 5'd31) ? beat : beat + 5'd1;
        match_reg <= match_now;
        vlan_reg  <= vlan_now || vlan_beat;
        whole_reg <= whole_now;
        if (s_eof) valid_reg <= match_now && whole_now && (s_status == 0);
      end
    end
  end

  // fields are overwritten by the next frame, never cleared
  always @(posedge clk) begin
    if (s_valid && s_sof) begin
      time_reg <= s_ts[`TM_TIME_W-1:16];
      raw_reg  <= s_raw;
    end
    if (field_beat) begin
      case (position)
        5'd3: begin
          type_reg <= lane2[3:0];
          sdo_reg  <= lane2[7:4];
        end
        5'd4:    domain_reg <= lane2;
        5'd5: begin
          two_step_reg    <= lane0[1];
          corr_reg[63:48] <= {lane2, lane3};
        end
        5'd6:    corr_reg[47:16] <= {lane0, lane1, lane2, lane3};
        5'd7:    corr_reg[15:0] <= {lane0, lane1};
        5'd8:    source_reg[79:64] <= {lane2, lane3};
        5'd9:    source_reg[63:32] <= {lane0, lane1, lane2, lane3};
        5'd10:   source_reg[31:0] <= {lane0, lane1, lane2, lane3};
        5'd11:   seq_reg <= {lane0, lane1};
        5'd12:   sec_reg[47:16] <= {lane0, lane1, lane2, lane3};
        5'd13: begin
          sec_reg[15:0] <= {lane0, lane1};
          ns_reg[31:16] <= {lane2, lane3};
        end
        5'd14: begin
          ns_reg[15:0]         <= {lane0, lane1};
          requester_reg[79:64] <= {lane2, lane3};
        end
        5'd15:   requester_reg[63:32] <= {lane0, lane1, lane2, lane3};
        5'd16:   requester_reg[31:0] <= {lane0, lane1, lane2, lane3};
        default: ;
      endcase
    end
  end

  assign rx_valid     = valid_reg;
  assign rx_type      = type_reg;
  assign rx_sdo       = sdo_reg;
  assign rx_domain    = domain_reg;
  assign rx_two_step  = two_step_reg;
  assign rx_corr      = corr_reg;
  assign rx_source    = source_reg;
  assign rx_seq       = seq_reg;
  assign rx_stamp_sec = sec_reg;
  assign rx_stamp_ns  = ns_reg;
  assign rx_requester = requester_reg;
  assign rx_time      = time_reg;
  assign rx_raw       = raw_reg;

endmodule
