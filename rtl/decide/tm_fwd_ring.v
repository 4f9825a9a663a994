// =============================================================================
// tm_fwd_ring.v : decisions for one ring or LAN ingress port
// =============================================================================
`include "tm_defs.vh"

module tm_fwd_ring #(
    parameter [`TM_PORT_W-1:0] PORT = `TM_PORT_A
) (
    input wire clk,
    input wire rst,

    // configuration
    input wire [ `TM_MODE_W-1:0] cfg_mode,
    input wire [            2:0] cfg_netid,
    input wire [  `TM_NPORT-1:0] cfg_port_enable,
    input wire [           47:0] cfg_own_mac,
    input wire [       4*49-1:0] cfg_host_addr,
    input wire [           26:0] cfg_pcp_map,
    input wire [`TM_CLASS_W-1:0] cfg_ptp_class,
    input wire [`TM_CLASS_W-1:0] cfg_sup_class,

    // MAX_LEN taken by the MAC at the frame's Start, held to the next frame
    input wire [`TM_LEN_W-1:0] frame_max_len,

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

    // duplicate table
    output reg                   lk_valid,
    input  wire                  lk_ready,
    output reg  [          47:0] lk_src,
    output reg  [          15:0] lk_seq,
    output reg                   lk_final,
    input  wire                  vd_valid,
    input  wire [  `TM_VD_W-1:0] vd_code,
    input  wire                  vd_forward,
    input  wire [ `TM_GEN_W-1:0] vd_gen,
    input  wire [`TM_PORT_W-1:0] vd_wait_port,
    input  wire [ `TM_GEN_W-1:0] vd_wait_gen,
    output reg                   fate_valid,
    output reg                   fate_ok,
    input  wire                  dt_settle_valid,
    input  wire [`TM_PORT_W-1:0] dt_settle_port,
    input  wire [ `TM_GEN_W-1:0] dt_settle_gen,
    input  wire                  dt_settle_ok,

    // switch
    output reg                   dec_valid,
    output reg  [`TM_DESC_W-1:0] dec_desc,
    input  wire                  adm_valid,
    input  wire [ `TM_NPORT-1:0] adm_drop,
    input  wire                  charge_valid,
    input  wire                  charge_cut,

    // a deferred verdict waits for its decision
    output wire hold_settle,

    // counter events
    output reg ev_unique,
    output reg ev_duplicate,
    output reg ev_stale,
    output reg ev_untagged,
    output reg ev_own,
    output reg ev_suppressed,
    output reg ev_length_error,
    output reg ev_wrong_lan,
    output reg ev_no_trailer
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam SLOTS = 4;
  localparam PTR_W = 3;  // slot index and wrap bit
  localparam ADM_DEPTH = 8;
  localparam ADM_W = 4;
  localparam WAIT_DEPTH = 4;
  localparam WAIT_W = 3;
  localparam CHG_DEPTH = 8;
  localparam CHG_W = 4;

  localparam [`TM_PORT_W-1:0] OTHER = (PORT == `TM_PORT_A) ? `TM_PORT_B : `TM_PORT_A;

  // frame kinds
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_DROP = 3'd0;  // ended before byte 32 or cut inside a tag
  localparam [KIND_W-1:0] KIND_UNTAGGED = 3'd1;
  localparam [KIND_W-1:0] KIND_OWN = 3'd2;
  localparam [KIND_W-1:0] KIND_HOST = 3'd3;  // untagged peer delay, and PTP in DANP
  localparam [KIND_W-1:0] KIND_LOOKUP = 3'd4;  // HSR tag, looked up at the header except in DANP
  localparam [KIND_W-1:0] KIND_PRP = 3'd5;  // DANP, decided at the frame end

  localparam [3:0] OWN_LAN = (PORT == `TM_PORT_A) ? `TM_RCT_LAN_A : `TM_RCT_LAN_B;

  localparam [`TM_LEN_W-1:0] HEAD_LEN = 14'd32;
  localparam [`TM_LEN_W-1:0] MIN_LEN = 14'd60;
  localparam [11:0] MIN_LSDU = 12'd6;

  // ---------------------------------------------------------------------------
  // Header classification, sampled once per frame
  // ---------------------------------------------------------------------------
  wire [47:0] dest_addr = hdr[`TM_HDR_DA];
  wire [47:0] source_addr = hdr[`TM_HDR_SA];
  wire multicast = dest_addr[40];

  reg host_addr_hit;
  integer n;
  always @(*) begin
    host_addr_hit = 1'b0;
    for (n = 0; n < 4; n = n + 1) begin
      if (cfg_host_addr[49*n+48] && cfg_host_addr[49*n+:48] == dest_addr) host_addr_hit = 1'b1;
    end
  end

  wire to_node = dest_addr == cfg_own_mac || host_addr_hit;
  wire from_node = source_addr == cfg_own_mac;
  wire short_frame = hdr[`TM_HDR_SHORT] || (end_valid && end_len < HEAD_LEN);

  // operating mode
  wire mode_danp = cfg_mode == `TM_MODE_DANP;
  wire mode_danh = cfg_mode == `TM_MODE_DANH;
  wire mode_prp_box = cfg_mode == `TM_MODE_REDBOX_PRP;

  // In DANP, PTP frames stay on their LAN and go to the host only. An
  // HSR-tagged frame to the peer-delay address is an ordinary HSR frame.
  reg [KIND_W-1:0] kind;
  always @(*) begin
    if (short_frame) kind = KIND_DROP;
    else if (hdr[`TM_HDR_PDELAY] && !hdr[`TM_HDR_HSR]) kind = KIND_HOST;
    else if (mode_danp && hdr[`TM_HDR_PTP]) kind = KIND_HOST;
    else if (!hdr[`TM_HDR_HSR]) kind = mode_danp ? KIND_PRP : KIND_UNTAGGED;
    else if (from_node) kind = KIND_OWN;
    else kind = KIND_LOOKUP;
  end

  reg [`TM_CLASS_W-1:0] frame_class;
  always @(*) begin
    if (hdr[`TM_HDR_PTP]) frame_class = cfg_ptp_class;
    else if (hdr[`TM_HDR_SUP]) frame_class = cfg_sup_class;
    else if (hdr[`TM_HDR_VLAN]) frame_class = cfg_pcp_map[3*hdr[`TM_HDR_PCP]+:3];
    else frame_class = cfg_pcp_map[26:24];
  end

  reg [`TM_DESC_W-1:0] base_desc;
  always @(*) begin
    base_desc                      = {`TM_DESC_W{1'b0}};
    base_desc[`TM_DESC_INGRESS]    = PORT;
    base_desc[`TM_DESC_CLASS]      = frame_class;
    base_desc[`TM_DESC_HSR_IN]     = hdr[`TM_HDR_HSR];
    base_desc[`TM_DESC_VLAN_IN]    = hdr[`TM_HDR_VLAN];
    base_desc[`TM_DESC_SEQ]        = hdr[`TM_HDR_SEQ];
    base_desc[`TM_DESC_PTP]        = hdr[`TM_HDR_PTP];
    base_desc[`TM_DESC_SUP]        = hdr[`TM_HDR_SUP];
    base_desc[`TM_DESC_PTP_TYPE]   = hdr[`TM_HDR_PTP_TYPE];
    base_desc[`TM_DESC_PTP_DOMAIN] = hdr[`TM_HDR_PTP_DOMAIN];
    base_desc[`TM_DESC_TWO_STEP]   = hdr[`TM_HDR_TWO_STEP];
    base_desc[`TM_DESC_PATH]       = hdr[`TM_HDR_PATH];
  end

  // length stated by the HSR tag, 0 when it states none or exceeds MAX_LEN - 4
  wire [`TM_LEN_W-1:0] lsdu_len = {2'b00, hdr[`TM_HDR_SIZE]} + (hdr[`TM_HDR_VLAN] ? 14'd18 : 14'd14);
  wire [`TM_LEN_W-1:0] stated_len = (lsdu_len < MIN_LEN) ? MIN_LEN : lsdu_len;
  wire stated_ok = hdr[`TM_HDR_HSR] && hdr[`TM_HDR_SIZE] >= MIN_LSDU &&
      {1'b0, stated_len} + 15'd4 <= {1'b0, frame_max_len};

  // longest frame the MAC lets through, without FCS
  wire [`TM_LEN_W-1:0] frame_limit = (frame_max_len < 14'd4) ? {`TM_LEN_W{1'b0}} : frame_max_len - 14'd4;

  // DANH and DANP deliver what is addressed to the node, the RedBox and
  // QuadBox modes what is not. HSR-PRP RedBox also keeps frames of its own
  // PRP network off the interlink.
  wire unicast_to_node = to_node && !multicast;
  wire address_ok = (mode_danh || mode_danp) ? (multicast || to_node) : !unicast_to_node;
  wire [3:0] path = hdr[`TM_HDR_PATH];
  wire own_network = mode_prp_box && path[3:1] == cfg_netid;
  wire unused_lan = path[0];
  wire forward_ok = !mode_danp && !unicast_to_node && cfg_port_enable[OTHER];
  wire deliver_ok = address_ok && !hdr[`TM_HDR_SUP] && !own_network && cfg_port_enable[`TM_DEST_IL];
  wire host_copy = (hdr[`TM_HDR_PTP] || hdr[`TM_HDR_SUP] || kind == KIND_HOST) && cfg_port_enable[`TM_DEST_HOST];
  wire host_new = !mode_danh && !mode_danp && unicast_to_node && !hdr[`TM_HDR_PTP] && !hdr[`TM_HDR_SUP] &&
      cfg_port_enable[`TM_DEST_HOST];

  // ---------------------------------------------------------------------------
  // Frame slots
  // ---------------------------------------------------------------------------
  reg [`TM_DESC_W-1:0] slot_desc[0:SLOTS-1];
  reg [47:0] slot_src[0:SLOTS-1];
  reg [KIND_W-1:0] slot_kind[0:SLOTS-1];
  reg [SLOTS-1:0] slot_forward;
  reg [SLOTS-1:0] slot_deliver;
  reg [SLOTS-1:0] slot_host;
  reg [SLOTS-1:0] slot_host_new;
  reg [SLOTS-1:0] slot_ring;
  reg [15:0] slot_rct_seq[0:SLOTS-1];
  reg [SLOTS-1:0] slot_ptp_wait;
  reg [15:0] slot_ptp_seq[0:SLOTS-1];
  reg [15:0] slot_ptp_src[0:SLOTS-1];
  reg [SLOTS-1:0] slot_end;
  reg [SLOTS-1:0] slot_end_ok;
  reg [SLOTS-1:0] slot_end_runt;
  reg [SLOTS-1:0] slot_end_long;
  reg [`TM_LEN_W-1:0] slot_len[0:SLOTS-1];
  reg [`TM_LEN_W-1:0] slot_stated[0:SLOTS-1];
  reg [`TM_LEN_W-1:0] slot_limit[0:SLOTS-1];
  reg [SLOTS-1:0] slot_done;

  // DANP frames that may take a LOOKUP are looked up at their end, final at issue
  reg [SLOTS-1:0] slot_at_end;
  reg [SLOTS-1:0] slot_ask;
  reg [SLOTS-1:0] slot_vd;
  reg [`TM_VD_W-1:0] slot_code[0:SLOTS-1];
  reg [SLOTS-1:0] slot_vd_forward;

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] decide_ptr_reg;
  reg [PTR_W-1:0] retire_ptr_reg;

  wire [PTR_W-2:0] write_slot = write_ptr_reg[PTR_W-2:0];
  wire [PTR_W-2:0] newest_slot = write_slot - 2'd1;
  wire [PTR_W-2:0] decide_slot = decide_ptr_reg[PTR_W-2:0];
  wire [PTR_W-2:0] retire_slot = retire_ptr_reg[PTR_W-2:0];
  wire slots_full = (write_ptr_reg ^ retire_ptr_reg) == 3'b100;
  wire decide_any = decide_ptr_reg != write_ptr_reg;
  wire retire_any = retire_ptr_reg != decide_ptr_reg;
  wire [PTR_W-2:0] end_slot = hdr_valid ? write_slot : newest_slot;
  wire at_end = mode_danp && (kind == KIND_PRP || kind == KIND_LOOKUP);

  // ---------------------------------------------------------------------------
  // Active lookup
  // ---------------------------------------------------------------------------
  // One frame at a time holds the lookup, from its request until its fate.
  reg act_busy_reg;
  reg [PTR_W-2:0] act_slot_reg;
  reg act_verdict_reg;
  reg [`TM_VD_W-1:0] act_code_reg;
  reg act_forward_reg;
  reg [`TM_PORT_W-1:0] act_wait_port_reg;
  reg [`TM_GEN_W-1:0] act_wait_gen_reg;
  reg act_wait_reg;
  reg [WAIT_W-2:0] act_wait_slot_reg;
  reg act_decided_reg;
  reg act_il_reg;  // the frame has a delivery copy, whose admission its fate waits for
  reg act_host_reg;  // that copy goes to the host (a unicast to a RedBox or QuadBox)
  reg act_adm_reg;
  reg act_adm_ok_reg;
  reg act_charge_reg;
  reg act_cut_reg;

  // deferred verdicts waiting for their settlement
  reg [WAIT_DEPTH-1:0] wait_valid_reg;
  reg [WAIT_DEPTH-1:0] wait_resolved_reg;
  reg [WAIT_DEPTH-1:0] wait_ok_reg;
  reg [WAIT_DEPTH-1:0] wait_counted_reg;
  reg [`TM_PORT_W-1:0] wait_port_reg[0:WAIT_DEPTH-1];
  reg [`TM_GEN_W-1:0] wait_gen_reg[0:WAIT_DEPTH-1];
  reg [WAIT_W-1:0] wait_count_reg;
  reg [WAIT_W-2:0] wait_head_reg;
  reg [WAIT_W-2:0] wait_tail_reg;

  // admission results still owed, and whether each belongs to the active frame
  reg [ADM_DEPTH-1:0] adm_mark_reg;
  reg [ADM_W-1:0] adm_head_reg;
  reg [ADM_W-1:0] adm_tail_reg;

  // charge reports still owed, one per decision, and whether each belongs to
  // the active frame
  reg [CHG_DEPTH-1:0] chg_mark_reg;
  reg [CHG_W-1:0] chg_head_reg;
  reg [CHG_W-1:0] chg_tail_reg;

  wire fate_now = act_busy_reg && act_decided_reg && slot_end[act_slot_reg] && act_charge_reg &&
      (!act_il_reg || act_adm_reg);
  wire act_free = !act_busy_reg || fate_now;

  // ---------------------------------------------------------------------------
  // Length error
  // ---------------------------------------------------------------------------
  // A frame that ends longer than its stated length has failed, whatever the
  // time of its decision. A frame that ends with its header is under 33 bytes,
  // so it is never longer than the 60 bytes a tag states at least. Only frames
  // that take a verdict are counted.
  wire [`TM_LEN_W-1:0] end_stated = slot_stated[newest_slot];
  wire end_long = end_valid && !hdr_valid && end_stated != {`TM_LEN_W{1'b0}} && end_len > end_stated;
  wire count_long = end_long && slot_kind[newest_slot] == KIND_LOOKUP;

  // ---------------------------------------------------------------------------
  // Header lookups of the HSR modes
  // ---------------------------------------------------------------------------
  // The new header is looked up in its own cycle when nothing is queued ahead of it.
  wire req_free = !lk_valid || lk_ready;
  wire decide_at_end = slot_at_end[decide_slot];
  wire act_on_decide = act_busy_reg && act_slot_reg == decide_slot;
  wire queued_lookup = decide_any && !decide_at_end && slot_kind[decide_slot] == KIND_LOOKUP && !act_on_decide;
  wire direct_lookup = !decide_any && hdr_valid && kind == KIND_LOOKUP && !mode_danp;
  wire wait_room = wait_count_reg < WAIT_DEPTH;
  // A DANP request still held back blocks a header lookup only across a mode change.
  wire issue = act_free && wait_room && !lk_valid && (queued_lookup || direct_lookup);
  wire [PTR_W-2:0] issue_slot = queued_lookup ? decide_slot : write_slot;

  // requests whose verdicts are due, in order, with their slot and kind
  reg [PTR_W-1:0] asked_reg[0:SLOTS-1];
  reg [PTR_W-1:0] asked_head_reg;
  reg [PTR_W-1:0] asked_tail_reg;
  wire [PTR_W-1:0] asked_head = asked_reg[asked_head_reg[PTR_W-2:0]];
  wire vd_final = asked_head[PTR_W-1];
  wire [PTR_W-2:0] vd_slot = asked_head[PTR_W-2:0];
  wire vd_act = vd_valid && !vd_final;

  // ---------------------------------------------------------------------------
  // Lookups at the end in DANP
  // ---------------------------------------------------------------------------
  // A DANP frame asks at its end, in frame order, once it has ended good with
  // a valid trailer or an HSR tag. Its outcome is final then, so it owes no
  // fate and the next frame does not wait for one.
  reg [PTR_W-1:0] final_ptr_reg;
  wire [PTR_W-2:0] final_slot = final_ptr_reg[PTR_W-2:0];
  wire final_any = final_ptr_reg != write_ptr_reg;

  // A frame that ends with its header is not yet in its slot. It is a runt on
  // a ring port, and asks from its slot a cycle later if it asks at all.
  wire end_at_end = hdr_valid ? at_end : slot_at_end[end_slot];
  wire end_tagged = hdr_valid ? kind == KIND_LOOKUP : slot_kind[end_slot] == KIND_LOOKUP;
  wire end_ask = end_valid && end_at_end && end_status == {`TM_STAT_W{1'b0}} && !end_long &&
      (end_tagged || end_rct[`TM_RCT_VALID]);

  wire final_end_now = end_valid && end_slot == final_slot;
  wire final_ended = slot_end[final_slot] || final_end_now;
  wire final_wants = final_end_now ? end_ask : slot_ask[final_slot];
  // The table takes the next final LOOKUP of a port only after the verdict
  // of the one before, so a port asking for older numbers cannot hold the
  // other port's newer number past the verdict bound.
  wire asked_none = asked_head_reg == asked_tail_reg;
  wire final_go = final_any && slot_at_end[final_slot] && final_ended && final_wants && req_free &&
      asked_none;
  wire final_skip = final_any && (!slot_at_end[final_slot] || (final_ended && !final_wants));
  wire final_issue = final_go && !issue;

  wire [15:0] final_rct_seq = final_end_now ? end_rct[`TM_RCT_SEQ] : slot_rct_seq[final_slot];
  wire [15:0] final_seq = (slot_kind[final_slot] == KIND_LOOKUP) ? slot_desc[final_slot][`TM_DESC_SEQ] :
      final_rct_seq;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  wire [KIND_W-1:0] decide_kind = slot_kind[decide_slot];
  wire decide_lookup = decide_at_end ? slot_ask[decide_slot] : decide_kind == KIND_LOOKUP;
  wire ptp_ready = !slot_ptp_wait[decide_slot];
  wire verdict_ready = decide_at_end ? slot_vd[decide_slot] :
      act_busy_reg && act_verdict_reg && !act_decided_reg && act_slot_reg == decide_slot;
  // The switch registers two decisions of a port ahead of its admission, which
  // takes one every few cycles. Frames queued behind a late verdict, which
  // DANP makes common, therefore leave at least 4 cycles apart.
  reg [1:0] gap_reg;
  wire gap_ok = gap_reg == 2'd0;
  wire end_ready = !decide_at_end || slot_end[decide_slot];
  wire decide_now = decide_any && ptp_ready && end_ready && (!decide_lookup || verdict_ready) && gap_ok;

  wire [`TM_VD_W-1:0] code = decide_at_end ? slot_code[decide_slot] : act_code_reg;
  wire code_forward = decide_at_end ? slot_vd_forward[decide_slot] : act_forward_reg;
  wire code_new = code == `TM_VD_NEW;
  wire code_dup = code == `TM_VD_DUP;
  wire code_stale = code == `TM_VD_STALE;
  wire code_defer = code == `TM_VD_DEFER;

  // A frame that ended bad before its decision has not started on any egress,
  // so it is dropped like a stored frame. A runt is also kept out of the verdict
  // counters, because it is counted as a runt only.
  wire ended_bad = slot_end[decide_slot] && !slot_end_ok[decide_slot];
  wire ended_runt = slot_end[decide_slot] && slot_end_runt[decide_slot];

  reg [`TM_NPORT-1:0] dest;
  reg hold;
  always @(*) begin
    dest = {`TM_NPORT{1'b0}};
    hold = 1'b0;
    if (decide_lookup) begin
      dest[OTHER]         = code_forward && slot_forward[decide_slot] && !ended_bad;
      dest[`TM_DEST_IL]   = (code_new || code_defer) && slot_deliver[decide_slot] && !ended_bad;
      // A deferred unicast to a RedBox or QuadBox holds its host copy, which
      // the switch then treats as it treats a held interlink copy.
      dest[`TM_DEST_HOST] = (slot_host[decide_slot] || (slot_host_new[decide_slot] && (code_new || code_defer))) &&
          !ended_bad;
      hold = !decide_at_end && code_defer && (slot_deliver[decide_slot] || slot_host_new[decide_slot]) &&
          !ended_bad;
    end else if (decide_kind == KIND_PRP) begin
      // no valid trailer, or ended bad: delivered as it is, without duplicate discard
      dest[`TM_DEST_IL]   = slot_deliver[decide_slot] && !ended_bad;
      dest[`TM_DEST_HOST] = slot_host[decide_slot] && !ended_bad;
    end else if (decide_kind == KIND_HOST) begin
      dest[`TM_DEST_HOST] = slot_host[decide_slot];
    end
  end

  reg [`TM_DESC_W-1:0] desc;
  always @(*) begin
    desc = slot_desc[decide_slot];
    desc[`TM_DESC_DEST] = dest;
    desc[`TM_DESC_META] = dest[`TM_DEST_HOST] || slot_desc[decide_slot][`TM_DESC_PTP];
    desc[`TM_DESC_HOLD] = hold;
    desc[`TM_DESC_RCT] = decide_kind == KIND_PRP && decide_lookup;
    if (desc[`TM_DESC_RCT]) desc[`TM_DESC_SEQ] = slot_rct_seq[decide_slot];
    desc[`TM_DESC_HOLD_PORT] = hold ? act_wait_port_reg : {`TM_PORT_W{1'b0}};
    desc[`TM_DESC_HOLD_GEN] = hold ? act_wait_gen_reg : {`TM_GEN_W{1'b0}};
    desc[`TM_DESC_PTP_SEQ]   = slot_desc[decide_slot][`TM_DESC_PTP] ? slot_ptp_seq[decide_slot] : 16'd0;
    desc[`TM_DESC_PTP_SRC]   = slot_desc[decide_slot][`TM_DESC_PTP] ? slot_ptp_src[decide_slot] : 16'd0;
    desc[`TM_DESC_LEN] = (slot_stated[decide_slot] != {`TM_LEN_W{1'b0}}) ? slot_stated[decide_slot] :
        slot_end[decide_slot] ? slot_len[decide_slot] : slot_limit[decide_slot];
  end

  wire lookup_decided = decide_now && decide_lookup;
  wire header_decided = lookup_decided && !decide_at_end;
  wire lookup_counted = lookup_decided && !ended_runt;
  wire count_unique = lookup_counted && code_new;
  wire count_duplicate = lookup_counted && code_dup;

  // ---------------------------------------------------------------------------
  // Settlement of deferred verdicts
  // ---------------------------------------------------------------------------
  wire [WAIT_W-2:0] wait_head = wait_head_reg;
  wire wait_pop = wait_valid_reg[wait_head] && wait_resolved_reg[wait_head] && !count_unique && !count_duplicate;
  wire wait_push = vd_act && vd_code == `TM_VD_DEFER;

  // runt end of the active frame, known now or already
  wire act_end_now = end_valid && act_busy_reg && end_slot == act_slot_reg;
  wire act_runt = (slot_end[act_slot_reg] && slot_end_runt[act_slot_reg]) ||
      (act_end_now && end_status[`TM_STAT_RUNT]);

  assign hold_settle = act_busy_reg && act_verdict_reg && !act_decided_reg && act_code_reg == `TM_VD_DEFER;

  // ---------------------------------------------------------------------------
  // Admission tracking
  // ---------------------------------------------------------------------------
  wire adm_push = decide_now && dest != {`TM_NPORT{1'b0}};
  wire deliver_host = dest[`TM_DEST_HOST] && slot_host_new[decide_slot];
  wire adm_mark = header_decided && (dest[`TM_DEST_IL] || deliver_host);
  wire adm_for_act = adm_valid && adm_mark_reg[adm_head_reg[ADM_W-2:0]];

  // ---------------------------------------------------------------------------
  // Charge reports
  // ---------------------------------------------------------------------------
  // The switch reports, for every decision in order, whether the frame's
  // buffered copies were cut. A cut frame has failed, like a bad FCS.
  wire [CHG_W-2:0] chg_head = chg_head_reg[CHG_W-2:0];
  wire chg_for_act = charge_valid && chg_mark_reg[chg_head];

  // ---------------------------------------------------------------------------
  // Trailer events
  // ---------------------------------------------------------------------------
  // Only a DANP frame that ends good is judged by its trailer. A frame that
  // ends with its header is short and never of that kind.
  wire prp_end_good = end_valid && !hdr_valid && slot_kind[newest_slot] == KIND_PRP &&
      end_status == {`TM_STAT_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  integer k;
  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg   <= {PTR_W{1'b0}};
      decide_ptr_reg  <= {PTR_W{1'b0}};
      retire_ptr_reg  <= {PTR_W{1'b0}};
      slot_done       <= {SLOTS{1'b0}};
      slot_ptp_wait   <= {SLOTS{1'b0}};
      slot_end        <= {SLOTS{1'b0}};
      act_busy_reg    <= 1'b0;
      act_verdict_reg <= 1'b0;
      act_decided_reg <= 1'b0;
      act_il_reg      <= 1'b0;
      act_adm_reg     <= 1'b0;
      act_charge_reg  <= 1'b0;
      act_wait_reg    <= 1'b0;
      final_ptr_reg   <= {PTR_W{1'b0}};
      asked_head_reg  <= {PTR_W{1'b0}};
      asked_tail_reg  <= {PTR_W{1'b0}};
      slot_vd         <= {SLOTS{1'b0}};
      lk_valid        <= 1'b0;
      fate_valid      <= 1'b0;
      dec_valid       <= 1'b0;
      gap_reg         <= 2'd0;
      wait_valid_reg  <= {WAIT_DEPTH{1'b0}};
      wait_count_reg  <= {WAIT_W{1'b0}};
      wait_head_reg   <= {(WAIT_W - 1) {1'b0}};
      wait_tail_reg   <= {(WAIT_W - 1) {1'b0}};
      adm_head_reg    <= {ADM_W{1'b0}};
      adm_tail_reg    <= {ADM_W{1'b0}};
      chg_head_reg    <= {CHG_W{1'b0}};
      chg_tail_reg    <= {CHG_W{1'b0}};
      ev_unique       <= 1'b0;
      ev_duplicate    <= 1'b0;
      ev_stale        <= 1'b0;
      ev_untagged     <= 1'b0;
      ev_own          <= 1'b0;
      ev_suppressed   <= 1'b0;
      ev_length_error <= 1'b0;
      ev_wrong_lan    <= 1'b0;
      ev_no_trailer   <= 1'b0;
    end else begin
      // header into a slot
      if (hdr_valid && !slots_full) begin
        write_ptr_reg             <= write_ptr_reg + 3'd1;
        slot_done[write_slot]     <= 1'b0;
        slot_ptp_wait[write_slot] <= hdr[`TM_HDR_PTP] && !ptp_valid;
        slot_end[write_slot]      <= 1'b0;
        slot_vd[write_slot]       <= 1'b0;
      end

      // PTP sequenceId and frame end of the newest frame
      if (ptp_valid) slot_ptp_wait[end_slot] <= 1'b0;
      if (end_valid) slot_end[end_slot] <= 1'b1;

      // lookup request
      if (issue || final_issue) begin
        lk_valid       <= 1'b1;
        asked_tail_reg <= asked_tail_reg + 3'd1;
      end else if (lk_ready) begin
        lk_valid <= 1'b0;
      end
      if (final_issue || final_skip) final_ptr_reg <= final_ptr_reg + 3'd1;
      if (vd_valid) asked_head_reg <= asked_head_reg + 3'd1;
      if (vd_valid && vd_final) slot_vd[vd_slot] <= 1'b1;

      if (issue) begin
        act_busy_reg    <= 1'b1;
        act_verdict_reg <= 1'b0;
        act_decided_reg <= 1'b0;
        act_il_reg      <= 1'b0;
        act_adm_reg     <= 1'b0;
        act_charge_reg  <= 1'b0;
        act_wait_reg    <= 1'b0;
      end else if (fate_now) begin
        act_busy_reg <= 1'b0;
      end
      if (vd_act) act_verdict_reg <= 1'b1;

      // fate of the active frame
      fate_valid <= fate_now;

      // decision
      dec_valid  <= decide_now;
      if (decide_now) gap_reg <= 2'd3;
      else if (!gap_ok) gap_reg <= gap_reg - 2'd1;
      if (decide_now) begin
        decide_ptr_reg <= decide_ptr_reg + 3'd1;
        if (header_decided) begin
          act_decided_reg <= 1'b1;
          act_il_reg      <= dest[`TM_DEST_IL] || deliver_host;
          act_host_reg    <= deliver_host;
        end else begin
          slot_done[decide_slot] <= 1'b1;
        end
      end
      if (fate_now) slot_done[act_slot_reg] <= 1'b1;

      // retire in order
      if (retire_any && slot_done[retire_slot]) retire_ptr_reg <= retire_ptr_reg + 3'd1;

      // admission results
      if (adm_push) adm_tail_reg <= adm_tail_reg + 4'd1;
      if (adm_valid) adm_head_reg <= adm_head_reg + 4'd1;
      if (adm_for_act) act_adm_reg <= 1'b1;

      // charge reports
      if (decide_now) chg_tail_reg <= chg_tail_reg + 4'd1;
      if (charge_valid) chg_head_reg <= chg_head_reg + 4'd1;
      if (chg_for_act) act_charge_reg <= 1'b1;

      // deferred verdicts
      for (k = 0; k < WAIT_DEPTH; k = k + 1) begin
        if (dt_settle_valid && wait_valid_reg[k] && !wait_resolved_reg[k] &&
            wait_port_reg[k] == dt_settle_port && wait_gen_reg[k] == dt_settle_gen)
          wait_resolved_reg[k] <= 1'b1;
      end
      if (wait_push) begin
        wait_valid_reg[wait_tail_reg]    <= 1'b1;
        wait_resolved_reg[wait_tail_reg] <= 1'b0;
        wait_tail_reg                    <= wait_tail_reg + 2'd1;
        act_wait_reg                     <= 1'b1;
      end
      if (wait_pop) begin
        wait_valid_reg[wait_head] <= 1'b0;
        wait_head_reg             <= wait_head_reg + 2'd1;
      end
      wait_count_reg <= wait_count_reg + {2'd0, wait_push} - {2'd0, wait_pop};

      // counter events
      ev_unique      <= count_unique || (wait_pop && wait_counted_reg[wait_head] && !wait_ok_reg[wait_head]);
      ev_duplicate   <= count_duplicate || (wait_pop && wait_counted_reg[wait_head] && wait_ok_reg[wait_head]);
      ev_stale <= lookup_counted && code_stale;
      ev_suppressed <= lookup_counted && !code_forward && slot_ring[decide_slot];
      ev_untagged <= decide_now && decide_kind == KIND_UNTAGGED;
      ev_own <= decide_now && decide_kind == KIND_OWN;
      ev_length_error <= count_long;
      ev_wrong_lan <= prp_end_good && end_rct[`TM_RCT_VALID] && end_rct[`TM_RCT_LAN] != OWN_LAN;
      ev_no_trailer <= prp_end_good && !end_rct[`TM_RCT_VALID];
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (hdr_valid && !slots_full) begin
      slot_desc[write_slot]    <= base_desc;
      slot_src[write_slot]     <= source_addr;
      slot_kind[write_slot]    <= kind;
      slot_forward[write_slot] <= forward_ok;
      slot_deliver[write_slot] <= deliver_ok;
      slot_host[write_slot]    <= host_copy;
      slot_host_new[write_slot] <= host_new;
      slot_ring[write_slot]    <= !mode_danp;
      slot_at_end[write_slot]  <= at_end;
      slot_ask[write_slot]     <= 1'b0;
      slot_stated[write_slot]  <= stated_ok ? stated_len : {`TM_LEN_W{1'b0}};
      slot_limit[write_slot]   <= frame_limit;
    end
    if (ptp_valid) begin
      slot_ptp_seq[end_slot] <= ptp_seq_id;
      slot_ptp_src[end_slot] <= ptp_src_crc;
    end
    if (end_valid) begin
      slot_rct_seq[end_slot]  <= end_rct[`TM_RCT_SEQ];
      slot_end_ok[end_slot]   <= end_status == {`TM_STAT_W{1'b0}};
      slot_end_runt[end_slot] <= end_status[`TM_STAT_RUNT];
      slot_end_long[end_slot] <= end_long;
      slot_len[end_slot]      <= end_len;
      slot_ask[end_slot]      <= end_ask;
    end

    if (issue) begin
      act_slot_reg <= issue_slot;
      lk_src       <= queued_lookup ? slot_src[decide_slot] : source_addr;
      lk_seq       <= queued_lookup ? slot_desc[decide_slot][`TM_DESC_SEQ] : hdr[`TM_HDR_SEQ];
      lk_final     <= 1'b0;
    end else if (final_go) begin
      lk_src   <= slot_src[final_slot];
      lk_seq   <= final_seq;
      lk_final <= 1'b1;
    end
    if (issue) asked_reg[asked_tail_reg[PTR_W-2:0]] <= {1'b0, issue_slot};
    else if (final_issue) asked_reg[asked_tail_reg[PTR_W-2:0]] <= {1'b1, final_slot};

    if (vd_valid && vd_final) begin
      slot_code[vd_slot]       <= vd_code;
      slot_vd_forward[vd_slot] <= vd_forward;
    end

    if (vd_act) begin
      act_code_reg      <= vd_code;
      act_forward_reg   <= vd_forward;
      act_wait_port_reg <= vd_wait_port;
      act_wait_gen_reg  <= vd_wait_gen;
    end

    if (fate_now)
      fate_ok <= slot_end_ok[act_slot_reg] && !slot_end_long[act_slot_reg] && !act_cut_reg &&
          (!act_il_reg || act_adm_ok_reg);
    if (decide_now) dec_desc <= desc;

    if (adm_push) adm_mark_reg[adm_tail_reg[ADM_W-2:0]] <= adm_mark;
    if (adm_for_act) act_adm_ok_reg <= !adm_drop[act_host_reg ? `TM_DEST_HOST : `TM_DEST_IL];

    if (decide_now) chg_mark_reg[chg_tail_reg[CHG_W-2:0]] <= header_decided;
    if (chg_for_act) act_cut_reg <= charge_cut;

    for (k = 0; k < WAIT_DEPTH; k = k + 1) begin
      if (dt_settle_valid && wait_valid_reg[k] && !wait_resolved_reg[k] &&
          wait_port_reg[k] == dt_settle_port && wait_gen_reg[k] == dt_settle_gen)
        wait_ok_reg[k] <= dt_settle_ok;
    end
    if (wait_push) begin
      wait_port_reg[wait_tail_reg]    <= vd_wait_port;
      wait_gen_reg[wait_tail_reg]     <= vd_wait_gen;
      wait_counted_reg[wait_tail_reg] <= !act_runt;
      act_wait_slot_reg               <= wait_tail_reg;
    end
    if (act_end_now && end_status[`TM_STAT_RUNT] && act_wait_reg)
      wait_counted_reg[act_wait_slot_reg] <= 1'b0;
  end

  // only the delivery copy decides the fate
  wire unused_inputs = &{
    1'b0,
    adm_drop[`TM_DEST_B:`TM_DEST_A],
    vd_gen, hdr[`TM_HDR_VID], hdr[`TM_HDR_ETYPE], end_rct[`TM_RCT_SUFFIX], end_rct[`TM_RCT_SIZE]};

endmodule
