// =============================================================================
// tm_fwd_il.v : DANH decisions for interlink ingress frames
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_il (
    input wire clk,
    input wire rst,

    // configuration
    input wire [  `TM_NPORT-1:0] cfg_port_enable,
    input wire [           26:0] cfg_pcp_map,
    input wire [`TM_CLASS_W-1:0] cfg_ptp_class,
    input wire [`TM_CLASS_W-1:0] cfg_sup_class,

    // parser
    input wire                  hdr_valid,
    input wire [ `TM_HDR_W-1:0] hdr,
    input wire                  ptp_valid,
    input wire [          15:0] ptp_seq_id,
    input wire [          15:0] ptp_src_crc,
    input wire                  end_valid,
    input wire [`TM_STAT_W-1:0] end_status,
    input wire [ `TM_LEN_W-1:0] end_len,

    // decision at the frame end
    output reg                  dec_valid,
    output reg [`TM_DESC_W-1:0] dec_desc
);

  // ---------------------------------------------------------------------------
  // Header of the open frame
  // ---------------------------------------------------------------------------
  reg                    short_reg;
  reg                    vlan_reg;
  reg  [            2:0] pcp_reg;
  reg                    hsr_reg;
  reg                    ptp_reg;
  reg                    sup_reg;
  reg  [            3:0] ptp_type_reg;
  reg  [            7:0] ptp_domain_reg;
  reg                    two_step_reg;
  reg  [           15:0] ptp_seq_reg;
  reg  [           15:0] ptp_src_reg;

  wire                   short_now = hdr_valid ? hdr[`TM_HDR_SHORT] : short_reg;
  wire                   vlan_now = hdr_valid ? hdr[`TM_HDR_VLAN] : vlan_reg;
  wire [            2:0] pcp_now = hdr_valid ? hdr[`TM_HDR_PCP] : pcp_reg;
  wire                   hsr_now = hdr_valid ? hdr[`TM_HDR_HSR] : hsr_reg;
  wire                   ptp_now = hdr_valid ? hdr[`TM_HDR_PTP] : ptp_reg;
  wire                   sup_now = hdr_valid ? hdr[`TM_HDR_SUP] : sup_reg;
  wire [            3:0] ptp_type_now = hdr_valid ? hdr[`TM_HDR_PTP_TYPE] : ptp_type_reg;
  wire [            7:0] ptp_domain_now = hdr_valid ? hdr[`TM_HDR_PTP_DOMAIN] : ptp_domain_reg;
  wire                   two_step_now = hdr_valid ? hdr[`TM_HDR_TWO_STEP] : two_step_reg;
  wire [           15:0] ptp_seq_now = ptp_valid ? ptp_seq_id : ptp_seq_reg;
  wire [           15:0] ptp_src_now = ptp_valid ? ptp_src_crc : ptp_src_reg;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  reg  [`TM_CLASS_W-1:0] frame_class;
  always @(*) begin
    if (ptp_now) frame_class = cfg_ptp_class;
    else if (sup_now) frame_class = cfg_sup_class;
    else if (vlan_now) frame_class = cfg_pcp_map[3*pcp_now+:3];
    else frame_class = cfg_pcp_map[26:24];
  end

  wire good = end_status == {`TM_STAT_W{1'b0}} && !short_now;

  reg [`TM_NPORT-1:0] dest;
  always @(*) begin
    dest             = {`TM_NPORT{1'b0}};
    dest[`TM_DEST_A] = good && cfg_port_enable[`TM_DEST_A];
    dest[`TM_DEST_B] = good && cfg_port_enable[`TM_DEST_B];
  end

  reg [`TM_DESC_W-1:0] desc;
  always @(*) begin
    desc                      = {`TM_DESC_W{1'b0}};
    desc[`TM_DESC_INGRESS]    = `TM_PORT_IL;
    desc[`TM_DESC_CLASS]      = frame_class;
    desc[`TM_DESC_DEST]       = dest;
    desc[`TM_DESC_HSR_IN]     = hsr_now;
    desc[`TM_DESC_VLAN_IN]    = vlan_now;
    desc[`TM_DESC_TAG_NEW]    = 1'b1;
    desc[`TM_DESC_SEQ_NEW]    = 1'b1;
    desc[`TM_DESC_PTP]        = ptp_now;
    desc[`TM_DESC_SUP]        = sup_now;
    desc[`TM_DESC_META]       = ptp_now;
    desc[`TM_DESC_PTP_TYPE]   = ptp_now ? ptp_type_now : 4'd0;
    desc[`TM_DESC_PTP_DOMAIN] = ptp_now ? ptp_domain_now : 8'd0;
    desc[`TM_DESC_TWO_STEP]   = ptp_now && two_step_now;
    desc[`TM_DESC_PTP_SEQ]    = ptp_now ? ptp_seq_now : 16'd0;
    desc[`TM_DESC_PTP_SRC]    = ptp_now ? ptp_src_now : 16'd0;
    desc[`TM_DESC_LEN]        = end_len;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) dec_valid <= 1'b0;
    else dec_valid <= end_valid;
  end

  always @(posedge clk) begin
    if (hdr_valid) begin
      short_reg      <= hdr[`TM_HDR_SHORT];
      vlan_reg       <= hdr[`TM_HDR_VLAN];
      pcp_reg        <= hdr[`TM_HDR_PCP];
      hsr_reg        <= hdr[`TM_HDR_HSR];
      ptp_reg        <= hdr[`TM_HDR_PTP];
      sup_reg        <= hdr[`TM_HDR_SUP];
      ptp_type_reg   <= hdr[`TM_HDR_PTP_TYPE];
      ptp_domain_reg <= hdr[`TM_HDR_PTP_DOMAIN];
      two_step_reg   <= hdr[`TM_HDR_TWO_STEP];
    end
    if (ptp_valid) begin
      ptp_seq_reg <= ptp_seq_id;
      ptp_src_reg <= ptp_src_crc;
    end
    if (end_valid) dec_desc <= desc;
  end

  // addresses, VLAN id, HSR fields and EtherType play no part in DANH
  wire unused_fields = &{
    1'b0,
    hdr[`TM_HDR_DA],
    hdr[`TM_HDR_SA],
    hdr[`TM_HDR_VID],
    hdr[`TM_HDR_PATH],
    hdr[`TM_HDR_SIZE],
    hdr[`TM_HDR_SEQ],
    hdr[`TM_HDR_ETYPE],
    hdr[`TM_HDR_PDELAY],
    cfg_port_enable[3:2]
  };

endmodule
