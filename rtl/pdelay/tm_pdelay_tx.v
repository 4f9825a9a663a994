// =============================================================================
// tm_pdelay_tx.v : peer-delay frame builder on the local stream
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_tx #(
    parameter [15:0] PORT_NUMBER = 16'd1
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [          47:0] cfg_own_mac,
    input  wire [          63:0] cfg_clock_id,
    input  wire [           7:0] cfg_domain,
    input  wire [           3:0] cfg_sdo_id,
    input  wire [           7:0] cfg_log_interval,
    // responder frames
    input  wire                  resp_go,
    input  wire [           1:0] resp_kind,
    input  wire [           3:0] resp_sdo,
    input  wire [           7:0] resp_domain,
    input  wire [          15:0] resp_seq,
    input  wire [          63:0] resp_corr,
    input  wire [          47:0] resp_sec,
    input  wire [          31:0] resp_ns,
    input  wire [          79:0] resp_requester,
    output wire                  resp_ack,
    output wire                  resp_sent,
    input  wire                  resp_abandon,
    // initiator requests
    input  wire                  init_go,
    input  wire [          15:0] init_seq,
    output wire                  init_ack,
    // local stream
    output wire                  m_loc_valid,
    input  wire                  m_loc_ready,
    output wire [`TM_DATA_W-1:0] m_loc_data,
    output wire [`TM_KEEP_W-1:0] m_loc_keep,
    output wire                  m_loc_sof,
    output wire                  m_loc_eof,
    output wire [           7:0] m_loc_tag,
    output wire                  m_loc_ts_req,
    output wire                  m_loc_edit
);

  // ---------------------------------------------------------------------------
  // Frame kinds and constants
  // ---------------------------------------------------------------------------
  localparam [1:0] KIND_REQ = 2'd0;
  localparam [1:0] KIND_RESP_ONE = 2'd1;
  localparam [1:0] KIND_RESP_TWO = 2'd2;
  localparam [1:0] KIND_FOLLOW = 2'd3;

  localparam [4:0] LAST_BEAT = 5'd16;
  localparam [15:0] MESSAGE_LENGTH = 16'd54;
  localparam [7:0] VERSION_PTP = 8'h02;
  localparam [7:0] CONTROL_OTHER = 8'h05;
  localparam [7:0] LOG_INTERVAL_RESP = 8'h7F;

  // ---------------------------------------------------------------------------
  // Arbitration and field latch
  // ---------------------------------------------------------------------------
  reg         active_reg;
  reg  [ 4:0] beat_reg;
  reg         owner_resp_reg;
  reg  [ 1:0] kind_reg;
  reg  [ 3:0] sdo_reg;
  reg  [ 7:0] domain_reg;
  reg  [15:0] seq_reg;
  reg  [63:0] corr_reg;
  reg  [47:0] sec_reg;
  reg  [31:0] ns_reg;
  reg  [79:0] requester_reg;
  reg  [ 7:0] log_reg;
  reg  [47:0] mac_reg;
  reg  [63:0] clock_reg;

  wire        take_resp = !active_reg && resp_go;
  wire        take_init = !active_reg && !resp_go && init_go;
  wire        beat_take = active_reg && m_loc_ready;
  wire        last_take = beat_take && (beat_reg == LAST_BEAT);

  // an abandoned response is withdrawn only before its first beat is taken
  wire        resp_waiting = active_reg && owner_resp_reg && (beat_reg == 5'd0);
  wire        withdraw = resp_waiting && resp_abandon && !m_loc_ready;

  assign resp_ack  = take_resp;
  assign init_ack  = take_init;
  assign resp_sent = last_take && owner_resp_reg;

  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= 1'b0;
      beat_reg       <= 5'd0;
      owner_resp_reg <= 1'b0;
      kind_reg       <= KIND_REQ;
    end else begin
      if (take_resp || take_init) begin
        active_reg     <= 1'b1;
        beat_reg       <= 5'd0;
        owner_resp_reg <= take_resp;
        kind_reg       <= take_resp ? resp_kind : KIND_REQ;
      end else if (withdraw) begin
        active_reg <= 1'b0;
      end else if (beat_take) begin
        if (beat_reg == LAST_BEAT) active_reg <= 1'b0;
        beat_reg <= beat_reg + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_resp || take_init) begin
      mac_reg   <= cfg_own_mac;
      clock_reg <= cfg_clock_id;
    end
    if (take_resp) begin
      sdo_reg       <= resp_sdo;
      domain_reg    <= resp_domain;
      seq_reg       <= resp_seq;
      corr_reg      <= resp_corr;
      sec_reg       <= resp_sec;
      ns_reg        <= resp_ns;
      requester_reg <= resp_requester;
      log_reg       <= LOG_INTERVAL_RESP;
    end
    if (take_init) begin
      sdo_reg       <= cfg_sdo_id;
      domain_reg    <= cfg_domain;
      seq_reg       <= init_seq;
      corr_reg      <= 64'd0;
      sec_reg       <= 48'd0;
      ns_reg        <= 32'd0;
      requester_reg <= 80'd0;
      log_reg       <= cfg_log_interval;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame table
  // ---------------------------------------------------------------------------
  // Wire bytes in order, byte 0 first. Beat n carries bytes 4n to 4n + 3.
  wire [ 3:0] message_type = (kind_reg == KIND_REQ) ? `TM_PTP_PDELAY_REQ :
                             (kind_reg == KIND_FOLLOW) ? `TM_PTP_PDELAY_FU : `TM_PTP_PDELAY_RESP;
  wire [7:0] flags_high = (kind_reg == KIND_RESP_TWO) ? 8'h02 : 8'h00;
  wire [47:0] pdelay_da = `TM_MAC_PDELAY;
  wire [15:0] ether_type = `TM_ETYPE_PTP;

  wire [543:0] frame_bytes = {
    requester_reg[7:0],
    requester_reg[15:8],
    requester_reg[23:16],
    requester_reg[31:24],
    requester_reg[39:32],
    requester_reg[47:40],
    requester_reg[55:48],
    requester_reg[63:56],
    requester_reg[71:64],
    requester_reg[79:72],
    ns_reg[7:0],
    ns_reg[15:8],
    ns_reg[23:16],
    ns_reg[31:24],
    sec_reg[7:0],
    sec_reg[15:8],
    sec_reg[23:16],
    sec_reg[31:24],
    sec_reg[39:32],
    sec_reg[47:40],
    log_reg,
    CONTROL_OTHER,
    seq_reg[7:0],
    seq_reg[15:8],
    PORT_NUMBER[7:0],
    PORT_NUMBER[15:8],
    clock_reg[7:0],
    clock_reg[15:8],
    clock_reg[23:16],
    clock_reg[31:24],
    clock_reg[39:32],
    clock_reg[47:40],
    clock_reg[55:48],
    clock_reg[63:56],
    32'd0,
    corr_reg[7:0],
    corr_reg[15:8],
    corr_reg[23:16],
    corr_reg[31:24],
    corr_reg[39:32],
    corr_reg[47:40],
    corr_reg[55:48],
    corr_reg[63:56],
    8'h00,
    flags_high,
    8'h00,
    domain_reg,
    MESSAGE_LENGTH[7:0],
    MESSAGE_LENGTH[15:8],
    VERSION_PTP,
    sdo_reg,
    message_type,
    ether_type[7:0],
    ether_type[15:8],
    mac_reg[7:0],
    mac_reg[15:8],
    mac_reg[23:16],
    mac_reg[31:24],
    mac_reg[39:32],
    mac_reg[47:40],
    pdelay_da[7:0],
    pdelay_da[15:8],
    pdelay_da[23:16],
    pdelay_da[31:24],
    pdelay_da[39:32],
    pdelay_da[47:40]
  };

  // padded to 32 beats so that every beat number selects a defined word
  wire [1023:0] frame_words = {480'd0, frame_bytes};

  assign m_loc_valid  = active_reg;
  assign m_loc_data   = frame_words[beat_reg*`TM_DATA_W+:`TM_DATA_W];
  assign m_loc_keep   = {`TM_KEEP_W{1'b1}};
  assign m_loc_sof    = (beat_reg == 5'd0);
  assign m_loc_eof    = (beat_reg == LAST_BEAT);
  assign m_loc_tag    = {kind_reg == KIND_RESP_TWO, seq_reg[6:0]};
  assign m_loc_ts_req = (kind_reg == KIND_REQ) || (kind_reg == KIND_RESP_TWO);
  assign m_loc_edit   = (kind_reg == KIND_RESP_ONE);

endmodule
