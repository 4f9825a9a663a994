// =============================================================================
// tm_axis_tx.v : internal egress stream to AXI4-Stream master
// =============================================================================
`include "tm_defs.vh"

module tm_axis_tx #(
    parameter HOST   = 0,
    parameter USER_W = HOST ? `TM_HRX_W : `TM_IL_TUSER_W
) (
    input wire clk,
    input wire rst,

    // mode sweep
    input wire sweep_start,
    input wire init_done,

    // internal egress stream, descriptor and timestamp on the first beat
    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_DESC_W-1:0] s_desc,
    input  wire [`TM_TIME_W-1:0] s_ts,

    // AXI4-Stream master
    output wire [`TM_DATA_W-1:0] m_axis_tdata,
    output wire [`TM_KEEP_W-1:0] m_axis_tkeep,
    output wire                  m_axis_tlast,
    output wire [    USER_W-1:0] m_axis_tuser,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,

    // counter events
    output wire                  ev_tx,
    output wire [`TM_NCLASS-1:0] ev_drop
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam DEPTH = 2;
  localparam COUNT_W = 2;
  localparam ENTRY_W = `TM_CLASS_W + USER_W + 1 + `TM_KEEP_W + `TM_DATA_W;
  localparam LAST_BIT = `TM_DATA_W + `TM_KEEP_W;
  localparam USER_LSB = LAST_BIT + 1;

  // ===========================================================================
  // Sideband
  // ===========================================================================
  wire [`TM_IL_TUSER_W-1:0] flags = {s_eof & (s_status != {`TM_STAT_W{1'b0}}), s_sof};
  wire [        USER_W-1:0] user;

  generate
    if (HOST) begin : g_host
      wire [`TM_PORT_W-1:0] ingress = s_desc[`TM_DESC_INGRESS];
      wire from_ring = (ingress == `TM_PORT_A) | (ingress == `TM_PORT_B);
      reg [3:0] kind;

      // An untagged ring frame reaches the host as a peer-delay frame, except
      // on the LANs of DANP, whose PTP (other than peer-delay messages) and
      // supervision frames carry no tag either.
      wire [3:0] ptp_type = s_desc[`TM_DESC_PTP_TYPE];
      wire pdelay_type = ptp_type == `TM_PTP_PDELAY_REQ || ptp_type == `TM_PTP_PDELAY_RESP ||
          ptp_type == `TM_PTP_PDELAY_FU;
      wire own_kind = (s_desc[`TM_DESC_PTP] && !pdelay_type) || s_desc[`TM_DESC_SUP];
      always @(*) begin
        if (from_ring && !s_desc[`TM_DESC_HSR_IN] && !own_kind) kind = `TM_KIND_PDELAY;
        else if (s_desc[`TM_DESC_PTP]) kind = `TM_KIND_PTP;
        else if (s_desc[`TM_DESC_SUP]) kind = `TM_KIND_SUP;
        else kind = `TM_KIND_OTHER;
      end

      assign user = s_sof ? {s_ts, kind, ingress, flags} : {{(USER_W - `TM_IL_TUSER_W) {1'b0}}, flags};
    end else begin : g_interlink
      assign user = flags;
    end
  endgenerate

  // ===========================================================================
  // Mode sweep gate
  // ===========================================================================
  // From the cycle after an accepted mode write until init_done rises, a first
  // beat that was not offered before is taken off the queue unsent, with the
  // rest of its frame. The egress commits to a frame several cycles before its
  // first beat gets here, so such a frame can still arrive after the write.
  reg [ENTRY_W-1:0] entry0_reg;
  reg [ENTRY_W-1:0] entry1_reg;
  reg [COUNT_W-1:0] count_reg;
  reg sweep_reg;
  reg held_reg;
  reg drop_reg;
  reg [`TM_CLASS_W-1:0] drop_class_reg;
  reg drop_good_reg;

  wire head_sof = entry0_reg[USER_LSB+`TM_TUSER_SOF];
  wire head_bad = entry0_reg[USER_LSB+`TM_TUSER_BAD];
  wire head_last = entry0_reg[LAST_BIT];
  wire [`TM_CLASS_W-1:0] head_class = entry0_reg[ENTRY_W-1-:`TM_CLASS_W];
  wire has_entry = (count_reg != 2'd0);
  wire hide = drop_reg || (sweep_reg && head_sof && !held_reg);
  wire discard = has_entry && hide;

  // ===========================================================================
  // Output queue
  // ===========================================================================
  reg ready_reg;
  reg ev_tx_reg;

  wire push = s_valid & ready_reg;
  wire take = m_axis_tvalid & m_axis_tready;
  wire pop = take | discard;
  wire [ENTRY_W-1:0] push_entry = {s_desc[`TM_DESC_CLASS], user, s_eof, s_keep, s_data};
  wire [COUNT_W-1:0] count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
                                  {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (rst) begin
      count_reg     <= {COUNT_W{1'b0}};
      ready_reg     <= 1'b0;
      ev_tx_reg     <= 1'b0;
      sweep_reg     <= 1'b0;
      held_reg      <= 1'b0;
      drop_reg      <= 1'b0;
      drop_good_reg <= 1'b0;
    end else begin
      count_reg     <= count_next;
      ready_reg     <= (count_next < DEPTH);
      ev_tx_reg     <= take & m_axis_tlast;
      sweep_reg     <= sweep_start | (sweep_reg & ~init_done);
      held_reg      <= m_axis_tvalid & ~m_axis_tready;
      drop_good_reg <= discard & head_last & ~head_bad;
      if (discard) drop_reg <= !head_last;
    end
  end

  always @(posedge clk) begin
    if (discard && !drop_reg) drop_class_reg <= head_class;
  end

  always @(posedge clk) begin
    if (pop) begin
      entry0_reg <= (count_reg == 2'd2) ? entry1_reg : push_entry;
      if (push && count_reg == 2'd2) entry1_reg <= push_entry;
    end else if (push) begin
      if (count_reg == 2'd0) entry0_reg <= push_entry;
      else entry1_reg <= push_entry;
    end
  end

  assign s_ready       = ready_reg;
  assign m_axis_tvalid = (count_reg != 2'd0) & ~hide;
  assign m_axis_tdata  = entry0_reg[`TM_DATA_W-1:0];
  assign m_axis_tkeep  = entry0_reg[`TM_DATA_W+:`TM_KEEP_W];
  assign m_axis_tlast  = entry0_reg[LAST_BIT];
  assign m_axis_tuser  = entry0_reg[USER_LSB+:USER_W];
  assign ev_tx         = ev_tx_reg;

  // a discarded frame that ended good counts as a tail drop of its class
  assign ev_drop = drop_good_reg ? ({{(`TM_NCLASS - 1) {1'b0}}, 1'b1} << drop_class_reg) :
                                   {`TM_NCLASS{1'b0}};

endmodule
