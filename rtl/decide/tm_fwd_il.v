// =============================================================================
// tm_fwd_il.v : decisions for interlink ingress frames
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_il (
    input wire clk,
    input wire rst,

    // configuration
    input wire [ `TM_MODE_W-1:0] cfg_mode,
    input wire [            2:0] cfg_netid,
    input wire                   cfg_redbox_lan,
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
    input wire [ `TM_RCT_W-1:0] end_rct,

    // interlink requester of the duplicate table
    output reg                   lk_valid,
    input  wire                  lk_ready,
    output wire [          47:0] lk_src,
    output wire [          15:0] lk_seq,
    input  wire                  vd_valid,
    input  wire [  `TM_VD_W-1:0] vd_code,
    input  wire [`TM_PORT_W-1:0] vd_wait_port,
    input  wire [ `TM_GEN_W-1:0] vd_wait_gen,
    input  wire                  dt_settle_valid,
    input  wire [`TM_PORT_W-1:0] dt_settle_port,
    input  wire [ `TM_GEN_W-1:0] dt_settle_gen,
    input  wire                  dt_settle_ok,

    // decisions in frame order
    output reg                  dec_valid,
    output reg [`TM_DESC_W-1:0] dec_desc,

    // counter events
    output reg ev_unique,
    output reg ev_duplicate,
    output reg ev_stale,
    output reg ev_untagged,
    output reg ev_wrong_lan,
    output reg ev_no_trailer
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // The switch grants at most four interlink frames that are not yet decided,
  // so four queue entries never overflow.
  localparam DEPTH = 4;
  localparam PTR_W = 3;
  localparam KEY_W = 64;

  // The switch registers two decisions of a port ahead of its admission, and
  // serves a stream port after the rings, so decisions leave 8 cycles apart.
  localparam GAP_W = 3;
  localparam [GAP_W-1:0] GAP_WAIT = 3'd7;

  // head state
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] HEAD_IDLE = 3'd0;
  localparam [STATE_W-1:0] HEAD_ASK = 3'd1;
  localparam [STATE_W-1:0] HEAD_VERDICT = 3'd2;
  localparam [STATE_W-1:0] HEAD_SETTLE = 3'd3;
  localparam [STATE_W-1:0] HEAD_SEND = 3'd4;
  localparam [STATE_W-1:0] HEAD_DROP = 3'd5;

  // ---------------------------------------------------------------------------
  // Header of the open frame
  // ---------------------------------------------------------------------------
  reg                    short_reg;
  reg                    vlan_reg;
  reg  [            2:0] pcp_reg;
  reg                    hsr_reg;
  reg                    ptp_reg;
  reg                    sup_reg;
  reg                    pdelay_reg;
  reg  [           47:0] src_reg;
  reg  [           15:0] seq_reg;
  reg  [            3:0] path_reg;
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
  wire                   pdelay_now = hdr_valid ? hdr[`TM_HDR_PDELAY] : pdelay_reg;
  wire [           47:0] src_now = hdr_valid ? hdr[`TM_HDR_SA] : src_reg;
  wire [           15:0] seq_now = hdr_valid ? hdr[`TM_HDR_SEQ] : seq_reg;
  wire [            3:0] path_now = hdr_valid ? hdr[`TM_HDR_PATH] : path_reg;
  wire [            3:0] ptp_type_now = hdr_valid ? hdr[`TM_HDR_PTP_TYPE] : ptp_type_reg;
  wire [            7:0] ptp_domain_now = hdr_valid ? hdr[`TM_HDR_PTP_DOMAIN] : ptp_domain_reg;
  wire                   two_step_now = hdr_valid ? hdr[`TM_HDR_TWO_STEP] : two_step_reg;
  wire [           15:0] ptp_seq_now = ptp_valid ? ptp_seq_id : ptp_seq_reg;
  wire [           15:0] ptp_src_now = ptp_valid ? ptp_src_crc : ptp_src_reg;

  // ---------------------------------------------------------------------------
  // Rules at the frame end
  // ---------------------------------------------------------------------------
  wire                   mode_danp = cfg_mode == `TM_MODE_DANP;
  wire                   mode_prp_box = cfg_mode == `TM_MODE_REDBOX_PRP;
  wire                   mode_quad = cfg_mode == `TM_MODE_QUADBOX;

  reg  [`TM_CLASS_W-1:0] frame_class;
  always @(*) begin
    if (ptp_now) frame_class = cfg_ptp_class;
    else if (sup_now) frame_class = cfg_sup_class;
    else if (vlan_now) frame_class = cfg_pcp_map[3*pcp_now+:3];
    else frame_class = cfg_pcp_map[26:24];
  end

  wire       good = end_status == {`TM_STAT_W{1'b0}} && !short_now;
  wire       trailer = end_rct[`TM_RCT_VALID];
  wire [3:0] box_lan = cfg_redbox_lan ? `TM_RCT_LAN_B : `TM_RCT_LAN_A;

  // HSR-PRP RedBox takes a trailer frame's number, QuadBox a tagged frame's,
  // and both look it up. Every other frame gets the node's own number.
  wire       by_trailer = mode_prp_box && good && trailer;
  wire       by_tag = mode_quad && good && hsr_now;
  wire       lookup = by_trailer || by_tag;
  wire       dropped = mode_quad && !hsr_now;
  wire       untagged = mode_quad && !hsr_now && !short_now;
  wire       no_trailer = mode_prp_box && good && !trailer && !ptp_now && !pdelay_now;
  wire       wrong_lan = by_trailer && end_rct[`TM_RCT_LAN] != box_lan;

  // A PTP frame never carries a trailer on a PRP LAN.
  wire       tag_new = !by_tag && !(mode_danp && ptp_now);

  reg [`TM_NPORT-1:0] dest;
  always @(*) begin
    dest             = {`TM_NPORT{1'b0}};
    dest[`TM_DEST_A] = good && !dropped && cfg_port_enable[`TM_DEST_A];
    dest[`TM_DEST_B] = good && !dropped && cfg_port_enable[`TM_DEST_B];
  end

  reg [`TM_DESC_W-1:0] desc;
  always @(*) begin
    desc                      = {`TM_DESC_W{1'b0}};
    desc[`TM_DESC_INGRESS]    = `TM_PORT_IL;
    desc[`TM_DESC_CLASS]      = frame_class;
    desc[`TM_DESC_DEST]       = dest;
    desc[`TM_DESC_HSR_IN]     = hsr_now;
    desc[`TM_DESC_VLAN_IN]    = vlan_now;
    desc[`TM_DESC_TAG_NEW]    = tag_new;
    desc[`TM_DESC_SEQ_NEW]    = tag_new && !by_trailer;
    desc[`TM_DESC_SEQ]        = by_trailer ? end_rct[`TM_RCT_SEQ] : by_tag ? seq_now : 16'd0;
    desc[`TM_DESC_PATH]       = by_trailer ? {cfg_netid, cfg_redbox_lan} : by_tag ? path_now : 4'd0;
    desc[`TM_DESC_RCT]        = by_trailer;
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
  // Frame queue
  // ---------------------------------------------------------------------------
  reg  [`TM_DESC_W-1:0] queue_desc        [0:DEPTH-1];
  reg  [     KEY_W-1:0] queue_key         [0:DEPTH-1];
  reg  [     DEPTH-1:0] queue_lookup;
  reg  [     PTR_W-1:0] head_ptr_reg;
  reg  [     PTR_W-1:0] tail_ptr_reg;

  wire [     PTR_W-2:0] head = head_ptr_reg[PTR_W-2:0];
  wire [     PTR_W-2:0] tail = tail_ptr_reg[PTR_W-2:0];
  wire                  queued = head_ptr_reg != tail_ptr_reg;

  assign lk_src = queue_key[head][KEY_W-1:16];
  assign lk_seq = queue_key[head][15:0];

  // ---------------------------------------------------------------------------
  // Head frame: lookup, verdict and settlement
  // ---------------------------------------------------------------------------
  reg  [   STATE_W-1:0] state_reg;
  reg  [     GAP_W-1:0] gap_reg;
  reg  [`TM_PORT_W-1:0] wait_port_reg;
  reg  [ `TM_GEN_W-1:0] wait_gen_reg;

  wire                  verdict_in = state_reg == HEAD_VERDICT && vd_valid;
  wire                  verdict_new = vd_code == `TM_VD_NEW;
  wire                  verdict_defer = vd_code == `TM_VD_DEFER;

  // The settlement of a DEFER is matched from the registered wait key, and
  // also in the verdict's own cycle, which the table does not promise to avoid.
  wire                  settle_late = state_reg == HEAD_SETTLE && dt_settle_port == wait_port_reg &&
      dt_settle_gen == wait_gen_reg;
  wire                  settle_early = verdict_in && verdict_defer && dt_settle_port == vd_wait_port &&
      dt_settle_gen == vd_wait_gen;
  wire                  settled = dt_settle_valid && (settle_late || settle_early);

  // A frame without lookup behind an empty queue is decided at its end, as in
  // DANH, and never enters the queue.
  wire                  gap_ok = gap_reg == {GAP_W{1'b0}};
  wire                  direct = end_valid && !queued && !lookup && gap_ok;
  wire                  plain = queued && state_reg == HEAD_IDLE && !queue_lookup[head];
  wire                  resolved = state_reg == HEAD_SEND || state_reg == HEAD_DROP;
  wire                  pop = gap_ok && (plain || resolved);
  wire                  decide_now = direct || pop;
  wire                  send = plain || state_reg == HEAD_SEND;

  // outcome of the head's lookup: sent when new, or when the frame it waited for failed
  wire                  outcome = (verdict_in && !verdict_defer) ? verdict_new : !dt_settle_ok;

  reg  [`TM_DESC_W-1:0] head_desc;
  always @(*) begin
    head_desc = queue_desc[head];
    if (!send) head_desc[`TM_DESC_DEST] = {`TM_NPORT{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      head_ptr_reg  <= {PTR_W{1'b0}};
      tail_ptr_reg  <= {PTR_W{1'b0}};
      state_reg     <= HEAD_IDLE;
      gap_reg       <= {GAP_W{1'b0}};
      lk_valid      <= 1'b0;
      dec_valid     <= 1'b0;
      ev_unique     <= 1'b0;
      ev_duplicate  <= 1'b0;
      ev_stale      <= 1'b0;
      ev_untagged   <= 1'b0;
      ev_wrong_lan  <= 1'b0;
      ev_no_trailer <= 1'b0;
    end else begin
      if (end_valid && !direct) tail_ptr_reg <= tail_ptr_reg + 3'd1;
      if (pop) head_ptr_reg <= head_ptr_reg + 3'd1;

      case (state_reg)
        HEAD_IDLE:
        if (queued && queue_lookup[head]) begin
          state_reg <= HEAD_ASK;
          lk_valid  <= 1'b1;
        end
        HEAD_ASK:
        if (lk_ready) begin
          state_reg <= HEAD_VERDICT;
          lk_valid  <= 1'b0;
        end
        HEAD_VERDICT:
        if (vd_valid) begin
          if (verdict_defer && !settled) state_reg <= HEAD_SETTLE;
          else state_reg <= outcome ? HEAD_SEND : HEAD_DROP;
        end
        HEAD_SETTLE: if (settled) state_reg <= outcome ? HEAD_SEND : HEAD_DROP;
        default: if (pop) state_reg <= HEAD_IDLE;
      endcase

      if (decide_now) gap_reg <= GAP_WAIT;
      else if (!gap_ok) gap_reg <= gap_reg - 1'b1;

      dec_valid     <= decide_now;
      ev_unique     <= (verdict_in && verdict_new) || (settled && !dt_settle_ok);
      ev_duplicate  <= (verdict_in && vd_code == `TM_VD_DUP) || (settled && dt_settle_ok);
      ev_stale      <= verdict_in && vd_code == `TM_VD_STALE;
      ev_untagged   <= end_valid && untagged;
      ev_wrong_lan  <= end_valid && wrong_lan;
      ev_no_trailer <= end_valid && no_trailer;
    end
  end

  always @(posedge clk) begin
    if (hdr_valid) begin
      short_reg      <= hdr[`TM_HDR_SHORT];
      vlan_reg       <= hdr[`TM_HDR_VLAN];
      pcp_reg        <= hdr[`TM_HDR_PCP];
      hsr_reg        <= hdr[`TM_HDR_HSR];
      ptp_reg        <= hdr[`TM_HDR_PTP];
      sup_reg        <= hdr[`TM_HDR_SUP];
      pdelay_reg     <= hdr[`TM_HDR_PDELAY];
      src_reg        <= hdr[`TM_HDR_SA];
      seq_reg        <= hdr[`TM_HDR_SEQ];
      path_reg       <= hdr[`TM_HDR_PATH];
      ptp_type_reg   <= hdr[`TM_HDR_PTP_TYPE];
      ptp_domain_reg <= hdr[`TM_HDR_PTP_DOMAIN];
      two_step_reg   <= hdr[`TM_HDR_TWO_STEP];
    end
    if (ptp_valid) begin
      ptp_seq_reg <= ptp_seq_id;
      ptp_src_reg <= ptp_src_crc;
    end
    if (end_valid) begin
      queue_desc[tail]   <= desc;
      queue_key[tail]    <= {src_now, desc[`TM_DESC_SEQ]};
      queue_lookup[tail] <= lookup;
    end
    if (vd_valid) begin
      wait_port_reg <= vd_wait_port;
      wait_gen_reg  <= vd_wait_gen;
    end
    if (decide_now) dec_desc <= direct ? desc : head_desc;
  end

  // addresses, VLAN id, EtherType and the trailer's size play no part here
  wire unused_fields = &{
    1'b0,
    hdr[`TM_HDR_DA],
    hdr[`TM_HDR_VID],
    hdr[`TM_HDR_SIZE],
    hdr[`TM_HDR_ETYPE],
    end_rct[`TM_RCT_SUFFIX],
    end_rct[`TM_RCT_SIZE],
    cfg_port_enable[3:2]
  };

endmodule
