// =============================================================================
// tm_frame_edit.v : HSR tag and PRP trailer edits on egress
// =============================================================================
`include "tm_defs.vh"

module tm_frame_edit #(
    parameter RING = 1,
    parameter HOST = 0
) (
    input wire clk,
    input wire rst,

    // operating mode, static while traffic flows
    input wire [`TM_MODE_W-1:0] cfg_mode,
    input wire                  cfg_prp_keep,
    input wire [           2:0] cfg_netid,
    input wire                  cfg_redbox_lan,

    // from the egress scheduler
    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_DESC_W-1:0] s_desc,
    input  wire [`TM_TIME_W-1:0] s_ts,
    input  wire [ `TM_RAW_W-1:0] s_raw,

    // to the MAC or stream adapter
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`TM_DATA_W-1:0] m_data,
    output wire [`TM_KEEP_W-1:0] m_keep,
    output wire                  m_sof,
    output wire                  m_eof,
    output wire [`TM_STAT_W-1:0] m_status,
    output wire [`TM_DESC_W-1:0] m_desc,
    output wire [`TM_TIME_W-1:0] m_ts,
    output wire [ `TM_RAW_W-1:0] m_raw
);

  // ---------------------------------------------------------------------------
  // Edit rules
  // ---------------------------------------------------------------------------
  // The rules are a function of the descriptor and the static mode, so each
  // stage applies them to the descriptor of the frame it is starting. A ring
  // egress writes its own port number into PATH.
  localparam EDIT_W = 4;
  localparam EDIT_STRIP = 0;  // remove the trailer
  localparam EDIT_INSERT = 1;  // insert an HSR tag
  localparam EDIT_REMOVE = 2;  // remove the HSR tag
  localparam EDIT_APPEND = 3;  // append a trailer

  wire redbox_prp = cfg_mode == `TM_MODE_REDBOX_PRP;
  wire danp = cfg_mode == `TM_MODE_DANP;
  wire quadbox = cfg_mode == `TM_MODE_QUADBOX;
  wire interlink = !RING && !HOST;

  // edits of this instance in this mode, each enabled by one descriptor bit
  localparam RULE_W = 6;
  localparam RULE_STRIP_NEW = 0;
  localparam RULE_STRIP_RCT = 1;
  localparam RULE_INSERT_NEW = 2;
  localparam RULE_APPEND_NEW = 3;
  localparam RULE_APPEND_HSR = 4;
  localparam RULE_REMOVE_HSR = 5;

  wire [RULE_W-1:0] rules;
  assign rules[RULE_STRIP_NEW]  = RING && redbox_prp;
  assign rules[RULE_STRIP_RCT]  = interlink && danp && !cfg_prp_keep;
  assign rules[RULE_INSERT_NEW] = RING && !danp;
  assign rules[RULE_APPEND_NEW] = RING && danp;
  assign rules[RULE_APPEND_HSR] = interlink && redbox_prp;
  assign rules[RULE_REMOVE_HSR] = !RING && (HOST || !quadbox);

  function [EDIT_W-1:0] edits_of;
    input [RULE_W-1:0] rule;
    input tag_new;
    input hsr_in;
    input rct;
    input ptp;
    begin
      edits_of[EDIT_STRIP] = rct && ((rule[RULE_STRIP_NEW] && tag_new) || rule[RULE_STRIP_RCT]);
      edits_of[EDIT_INSERT] = rule[RULE_INSERT_NEW] && tag_new;
      edits_of[EDIT_REMOVE] = rule[RULE_REMOVE_HSR] && hsr_in;
      edits_of[EDIT_APPEND] = (rule[RULE_APPEND_NEW] && tag_new) ||
          (rule[RULE_APPEND_HSR] && hsr_in && !ptp);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Trailer removal
  // ---------------------------------------------------------------------------
  wire [EDIT_W-1:0] cut_edits = edits_of(
      rules,
      s_desc[`TM_DESC_TAG_NEW],
      s_desc[`TM_DESC_HSR_IN],
      s_desc[`TM_DESC_RCT],
      s_desc[`TM_DESC_PTP]
  );

  wire cut_valid;
  wire cut_ready;
  wire [`TM_DATA_W-1:0] cut_data;
  wire [`TM_KEEP_W-1:0] cut_keep;
  wire cut_sof;
  wire cut_eof;
  wire [`TM_STAT_W-1:0] cut_status;
  wire [`TM_DESC_W-1:0] cut_desc;
  wire [`TM_TIME_W-1:0] cut_ts;
  wire [`TM_RAW_W-1:0] cut_raw;

  tm_frame_edit_cut u_cut (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_data  (s_data),
      .s_keep  (s_keep),
      .s_sof   (s_sof),
      .s_eof   (s_eof),
      .s_status(s_status),
      .s_desc  (s_desc),
      .s_ts    (s_ts),
      .s_raw   (s_raw),
      .s_strip (cut_edits[EDIT_STRIP]),
      .m_valid (cut_valid),
      .m_ready (cut_ready),
      .m_data  (cut_data),
      .m_keep  (cut_keep),
      .m_sof   (cut_sof),
      .m_eof   (cut_eof),
      .m_status(cut_status),
      .m_desc  (cut_desc),
      .m_ts    (cut_ts),
      .m_raw   (cut_raw)
  );

  // ---------------------------------------------------------------------------
  // Tag insertion and removal
  // ---------------------------------------------------------------------------
  // A trailer frame of HSR-PRP RedBox mode gets the path {NetId, LanId}, and
  // its LSDU size counts the frame without the trailer.
  wire [EDIT_W-1:0] tag_edits = edits_of(
      rules,
      cut_desc[`TM_DESC_TAG_NEW],
      cut_desc[`TM_DESC_HSR_IN],
      cut_desc[`TM_DESC_RCT],
      cut_desc[`TM_DESC_PTP]
  );
  wire tag_redbox = redbox_prp && cut_desc[`TM_DESC_RCT];
  wire [3:0] tag_path = tag_redbox ? {cfg_netid, cfg_redbox_lan} : cut_desc[`TM_DESC_PATH];
  wire [`TM_LEN_W-1:0] tag_len = cut_desc[`TM_DESC_LEN] - (tag_edits[EDIT_STRIP] ? 14'd6 : 14'd0);

  wire tag_valid;
  wire tag_ready;
  wire [`TM_DATA_W-1:0] tag_data;
  wire [`TM_KEEP_W-1:0] tag_keep;
  wire tag_sof;
  wire tag_eof;
  wire [`TM_STAT_W-1:0] tag_status;
  wire [`TM_DESC_W-1:0] tag_desc;
  wire [`TM_TIME_W-1:0] tag_ts;
  wire [`TM_RAW_W-1:0] tag_raw;

  tm_frame_edit_tag u_tag (
      .clk     (clk),
      .rst     (rst),
      .s_valid (cut_valid),
      .s_ready (cut_ready),
      .s_data  (cut_data),
      .s_keep  (cut_keep),
      .s_sof   (cut_sof),
      .s_eof   (cut_eof),
      .s_status(cut_status),
      .s_desc  (cut_desc),
      .s_ts    (cut_ts),
      .s_raw   (cut_raw),
      .s_insert(tag_edits[EDIT_INSERT]),
      .s_remove(tag_edits[EDIT_REMOVE]),
      .s_path  (tag_path),
      .s_len   (tag_len),
      .m_valid (tag_valid),
      .m_ready (tag_ready),
      .m_data  (tag_data),
      .m_keep  (tag_keep),
      .m_sof   (tag_sof),
      .m_eof   (tag_eof),
      .m_status(tag_status),
      .m_desc  (tag_desc),
      .m_ts    (tag_ts),
      .m_raw   (tag_raw)
  );

  // ---------------------------------------------------------------------------
  // Trailer append
  // ---------------------------------------------------------------------------
  // LAN A or B by the ring port in DANP, by the RedBox's LAN on the interlink
  wire [EDIT_W-1:0] rct_edits = edits_of(
      rules,
      tag_desc[`TM_DESC_TAG_NEW],
      tag_desc[`TM_DESC_HSR_IN],
      tag_desc[`TM_DESC_RCT],
      tag_desc[`TM_DESC_PTP]
  );
  wire rct_lan_b = RING ? tag_desc[`TM_DESC_PATH] == {2'b00, `TM_PORT_B} : cfg_redbox_lan;
  wire [3:0] rct_lan = rct_lan_b ? `TM_RCT_LAN_B : `TM_RCT_LAN_A;

  tm_frame_edit_rct u_rct (
      .clk     (clk),
      .rst     (rst),
      .s_valid (tag_valid),
      .s_ready (tag_ready),
      .s_data  (tag_data),
      .s_keep  (tag_keep),
      .s_sof   (tag_sof),
      .s_eof   (tag_eof),
      .s_status(tag_status),
      .s_desc  (tag_desc),
      .s_ts    (tag_ts),
      .s_raw   (tag_raw),
      .s_append(rct_edits[EDIT_APPEND]),
      .s_lan   (rct_lan),
      .s_seq   (tag_desc[`TM_DESC_SEQ]),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_data  (m_data),
      .m_keep  (m_keep),
      .m_sof   (m_sof),
      .m_eof   (m_eof),
      .m_status(m_status),
      .m_desc  (m_desc),
      .m_ts    (m_ts),
      .m_raw   (m_raw)
  );

endmodule
