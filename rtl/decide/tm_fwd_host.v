// =============================================================================
// tm_fwd_host.v : decisions for frames the host sends
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_host (
    input wire clk,
    input wire rst,

    // configuration
    input wire [`TM_MODE_W-1:0] cfg_mode,
    input wire [ `TM_NPORT-1:0] cfg_port_enable,

    // host ingress
    input wire                  host_start,
    input wire [ `TM_HTX_W-1:0] host_side,
    input wire                  host_beat,
    input wire                  host_beat_sof,
    input wire [`TM_DATA_W-1:0] host_data,
    input wire                  host_end_valid,
    input wire [`TM_STAT_W-1:0] host_end_status,
    input wire [ `TM_LEN_W-1:0] host_end_len,

    // decision at the frame end
    output reg                  dec_valid,
    output reg [`TM_DESC_W-1:0] dec_desc
);

  reg  [`TM_HTX_W-1:0] side_reg;
  wire [`TM_HTX_W-1:0] side = host_start ? host_side : side_reg;

  // ---------------------------------------------------------------------------
  // EtherType of the frame
  // ---------------------------------------------------------------------------
  // Host frames have no parser. Beat 3 holds bytes 12 to 15, and beat 4 the
  // EtherType behind a VLAN tag. The beats are seen as the switch takes them,
  // a cycle ahead of host_start, and the flag is ready by the end.
  localparam [2:0] BEAT_ETYPE = 3'd3;

  reg  [          2:0] beat_reg;
  reg                  vlan_reg;
  reg                  ptp_reg;
  wire [          2:0] beat = host_beat_sof ? 3'd0 : beat_reg;
  wire [         15:0] etype = {host_data[7:0], host_data[15:8]};
  wire                 at_etype = host_beat && (beat == BEAT_ETYPE || (beat == BEAT_ETYPE + 3'd1 && vlan_reg));

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= 3'd0;
      vlan_reg <= 1'b0;
      ptp_reg  <= 1'b0;
    end else begin
      if (host_beat && beat != 3'd7) beat_reg <= beat + 3'd1;
      if (host_beat && host_beat_sof) begin
        vlan_reg <= 1'b0;
        ptp_reg  <= 1'b0;
      end
      if (host_beat && beat == BEAT_ETYPE) vlan_reg <= etype == `TM_ETYPE_VLAN;
      if (at_etype) ptp_reg <= etype == `TM_ETYPE_PTP;
    end
  end

  // A redundant PTP frame in DANP leaves without a trailer.
  wire mode_danp = cfg_mode == `TM_MODE_DANP;

  wire                 good = host_end_status == {`TM_STAT_W{1'b0}};
  wire                 redundant = side[`TM_HTX_REDUNDANT];
  wire [          3:0] port_mask = side[`TM_HTX_MASK];

  reg  [`TM_NPORT-1:0] dest;
  always @(*) begin
    dest = {`TM_NPORT{1'b0}};
    if (good && redundant) begin
      dest[`TM_DEST_A] = cfg_port_enable[`TM_DEST_A];
      dest[`TM_DEST_B] = cfg_port_enable[`TM_DEST_B];
    end else if (good) begin
      dest[`TM_DEST_A]  = port_mask[`TM_DEST_A] && cfg_port_enable[`TM_DEST_A];
      dest[`TM_DEST_B]  = port_mask[`TM_DEST_B] && cfg_port_enable[`TM_DEST_B];
      dest[`TM_DEST_IL] = port_mask[`TM_DEST_IL] && cfg_port_enable[`TM_DEST_IL];
    end
  end

  reg [`TM_DESC_W-1:0] desc;
  always @(*) begin
    desc                    = {`TM_DESC_W{1'b0}};
    desc[`TM_DESC_INGRESS]  = `TM_PORT_HOST;
    desc[`TM_DESC_CLASS]    = side[`TM_HTX_CLASS];
    desc[`TM_DESC_DEST]     = dest;
    desc[`TM_DESC_TAG_NEW]  = redundant && !(mode_danp && ptp_reg);
    desc[`TM_DESC_SEQ_NEW]  = redundant && !(mode_danp && ptp_reg);
    desc[`TM_DESC_RAW]      = !redundant;
    desc[`TM_DESC_HOST_TAG] = side[`TM_HTX_TAG];
    desc[`TM_DESC_TS_REQ]   = side[`TM_HTX_TS_REQ];
    desc[`TM_DESC_LEN]      = host_end_len;
  end

  always @(posedge clk) begin
    if (rst) dec_valid <= 1'b0;
    else dec_valid <= host_end_valid;
  end

  always @(posedge clk) begin
    if (host_start) side_reg <= host_side;
    if (host_end_valid) dec_desc <= desc;
  end

  // start and bad bits belong to the stream, port mask bit 3 is ignored
  wire unused_side = &{1'b0, host_data[31:16], side[`TM_TUSER_SOF], side[`TM_TUSER_BAD], port_mask[3], cfg_port_enable[3]};

endmodule
