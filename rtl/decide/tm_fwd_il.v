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
    output reg  [          47:0] lk_src,
    output reg  [          15:0] lk_seq,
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
  // so four queue entries never overflow, and at most four can be deferred.
  localparam DEPTH = `TM_IL_DEFER;
  localparam PTR_W = 3;
  localparam IDX_W = 2;
  localparam KEY_W = 64;

  // The switch registers two decisions of a port ahead of its admission, and
  // serves a stream port after the rings, so decisions leave 8 cycles apart.
  localparam GAP_W = 3;
  localparam [GAP_W-1:0] GAP_WAIT = 3'd7;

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
  reg [`TM_DESC_W-1:0] queue_desc[0:DEPTH-1];
  reg [KEY_W-1:0] queue_key[0:DEPTH-1];
  reg [DEPTH-1:0] queue_lookup;
  reg [PTR_W-1:0] head_ptr_reg;
  reg [PTR_W-1:0] ask_ptr_reg;
  reg [PTR_W-1:0] tail_ptr_reg;

  wire [IDX_W-1:0] head = head_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] ask = ask_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] tail = tail_ptr_reg[IDX_W-1:0];
  wire queued = head_ptr_reg != tail_ptr_reg;
  wire ask_any = ask_ptr_reg != tail_ptr_reg;

  // ---------------------------------------------------------------------------
  // Lookup requests in frame order
  // ---------------------------------------------------------------------------
  // The request register is loaded again in the cycle its request is taken,
  // so a later frame asks while earlier ones wait for verdicts or settlements.
  wire ask_skip = ask_any && !queue_lookup[ask];
  wire issue = ask_any && queue_lookup[ask] && (!lk_valid || lk_ready);

  // entries whose verdicts are due, in request order
  reg [IDX_W-1:0] asked_reg[0:DEPTH-1];
  reg [PTR_W-1:0] asked_head_reg;
  reg [PTR_W-1:0] asked_tail_reg;
  wire [IDX_W-1:0] verdict_entry = asked_reg[asked_head_reg[IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Verdicts and settlements
  // ---------------------------------------------------------------------------
  reg [DEPTH-1:0] entry_done_reg;  // the outcome is known
  reg [DEPTH-1:0] entry_defer_reg;  // waiting for its settlement
  reg [DEPTH-1:0] entry_send_reg;
  reg [DEPTH-1:0] entry_stale_reg;
  reg [`TM_PORT_W-1:0] entry_wait_port_reg[0:DEPTH-1];
  reg [`TM_GEN_W-1:0] entry_wait_gen_reg[0:DEPTH-1];

  wire verdict_defer = vd_code == `TM_VD_DEFER;

  // The table may settle a DEFER in the verdict's own cycle, so the verdict's
  // wait key is compared as well as the registered ones.
  wire settle_early = dt_settle_valid && vd_valid && verdict_defer && dt_settle_port == vd_wait_port &&
      dt_settle_gen == vd_wait_gen;

  reg [DEPTH-1:0] settle_hit;
  integer k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      settle_hit[k] = dt_settle_valid && entry_defer_reg[k] && dt_settle_port == entry_wait_port_reg[k] &&
          dt_settle_gen == entry_wait_gen_reg[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Decisions in frame order
  // ---------------------------------------------------------------------------
  // A frame without lookup behind an empty queue is decided at its end, as in
  // DANH, and never enters the queue.
  reg [GAP_W-1:0] gap_reg;
  wire gap_ok = gap_reg == {GAP_W{1'b0}};
  wire direct = end_valid && !queued && !lookup && gap_ok;
  wire head_ready = !queue_lookup[head] || entry_done_reg[head];
  wire pop = queued && head_ready && gap_ok;
  wire decide_now = direct || pop;
  wire head_counted = pop && queue_lookup[head];
  wire send = !queue_lookup[head] || entry_send_reg[head];

  reg [`TM_DESC_W-1:0] head_desc;
  always @(*) begin
    head_desc = queue_desc[head];
    if (!send) head_desc[`TM_DESC_DEST] = {`TM_NPORT{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      head_ptr_reg    <= {PTR_W{1'b0}};
      ask_ptr_reg     <= {PTR_W{1'b0}};
      tail_ptr_reg    <= {PTR_W{1'b0}};
      asked_head_reg  <= {PTR_W{1'b0}};
      asked_tail_reg  <= {PTR_W{1'b0}};
      entry_done_reg  <= {DEPTH{1'b0}};
      entry_defer_reg <= {DEPTH{1'b0}};
      gap_reg         <= {GAP_W{1'b0}};
      lk_valid        <= 1'b0;
      dec_valid       <= 1'b0;
      ev_unique       <= 1'b0;
      ev_duplicate    <= 1'b0;
      ev_stale        <= 1'b0;
      ev_untagged     <= 1'b0;
      ev_wrong_lan    <= 1'b0;
      ev_no_trailer   <= 1'b0;
    end else begin
      // queue
      if (end_valid && !direct) tail_ptr_reg <= tail_ptr_reg + 3'd1;
      if (pop) begin
        head_ptr_reg         <= head_ptr_reg + 3'd1;
        entry_done_reg[head] <= 1'b0;
      end

      // requests
      if (issue || ask_skip) ask_ptr_reg <= ask_ptr_reg + 3'd1;
      if (issue) begin
        lk_valid       <= 1'b1;
        asked_tail_reg <= asked_tail_reg + 3'd1;
      end else if (lk_ready) begin
        lk_valid <= 1'b0;
      end

      // verdicts
      if (vd_valid) begin
        asked_head_reg <= asked_head_reg + 3'd1;
        entry_done_reg[verdict_entry] <= !verdict_defer || settle_early;
        entry_defer_reg[verdict_entry] <= verdict_defer && !settle_early;
      end
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (settle_hit[k]) begin
          entry_done_reg[k]  <= 1'b1;
          entry_defer_reg[k] <= 1'b0;
        end
      end

      if (decide_now) gap_reg <= GAP_WAIT;
      else if (!gap_ok) gap_reg <= gap_reg - 1'b1;

      // A looked-up frame is counted at its decision, one event per decision,
      // so a verdict and a settlement of two frames in one cycle lose nothing.
      dec_valid     <= decide_now;
      ev_unique     <= head_counted && entry_send_reg[head];
      ev_duplicate  <= head_counted && !entry_send_reg[head] && !entry_stale_reg[head];
      ev_stale      <= head_counted && entry_stale_reg[head];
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

    if (issue) begin
      lk_src                               <= queue_key[ask][KEY_W-1:16];
      lk_seq                               <= queue_key[ask][15:0];
      asked_reg[asked_tail_reg[IDX_W-1:0]] <= ask;
    end

    // outcome: sent when new, or when the frame it waited for failed
    if (vd_valid) begin
      entry_send_reg[verdict_entry]      <= vd_code == `TM_VD_NEW || (settle_early && !dt_settle_ok);
      entry_stale_reg[verdict_entry]     <= vd_code == `TM_VD_STALE;
      entry_wait_port_reg[verdict_entry] <= vd_wait_port;
      entry_wait_gen_reg[verdict_entry]  <= vd_wait_gen;
    end
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (settle_hit[k]) entry_send_reg[k] <= !dt_settle_ok;
    end

    // a direct decision finds the queue empty, so the registered queue state selects
    if (decide_now) dec_desc <= queued ? head_desc : desc;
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
