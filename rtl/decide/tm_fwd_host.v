// =============================================================================
// tm_fwd_host.v : decisions for frames the host sends
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_host (
    input wire clk,
    input wire rst,

    // configuration
    input wire [`TM_NPORT-1:0] cfg_port_enable,

    // host ingress
    input wire                  host_start,
    input wire [ `TM_HTX_W-1:0] host_side,
    input wire                  host_end_valid,
    input wire [`TM_STAT_W-1:0] host_end_status,
    input wire [ `TM_LEN_W-1:0] host_end_len,

    // decision at the frame end
    output reg                  dec_valid,
    output reg [`TM_DESC_W-1:0] dec_desc
);

  reg  [`TM_HTX_W-1:0] side_reg;
  wire [`TM_HTX_W-1:0] side = host_start ? host_side : side_reg;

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
    desc[`TM_DESC_TAG_NEW]  = redundant;
    desc[`TM_DESC_SEQ_NEW]  = redundant;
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
  wire unused_side = &{1'b0, side[`TM_TUSER_SOF], side[`TM_TUSER_BAD], port_mask[3], cfg_port_enable[3]};

endmodule
