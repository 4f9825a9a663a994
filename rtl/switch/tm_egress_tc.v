// =============================================================================
// tm_egress_tc.v : transparent-clock commit rules of a ring egress
// =============================================================================
`include "tm_defs.vh"

module tm_egress_tc #(
    parameter EG = 0
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [15:0] cfg_age,
    input wire        flush,

    // prefetch registers, and a descriptor loading into one
    input  wire [2*`TM_DESC_DEC_W-1:0] pf_desc,
    input  wire [                 1:0] pf_load,
    input  wire [  `TM_DESC_DEC_W-1:0] load_desc,
    input  wire                        sel_pf,
    output wire                        sp_orphan,
    output wire [                 1:0] pf_orphan_end,
    output wire [                 1:0] pf_orphan_run,
    output wire [                 6:0] sp_fields,

    // bypass and local frames
    input  wire [`TM_DESC_DEC_W-1:0] byp_desc,
    output wire                      byp_orphan,
    output wire [               6:0] byp_fields,
    input  wire [               7:0] loc_tag,
    input  wire                      loc_ts_req,
    input  wire                      loc_edit,
    output reg  [    `TM_DESC_W-1:0] loc_desc,

    // commits and the frame end
    input wire                  go_pf,
    input wire                  go_byp,
    input wire                  go_loc,
    input wire                  go_orphan,
    input wire                  frame_end,
    input wire [`TM_STAT_W-1:0] end_status,

    // residence of two-step Syncs, from the editor
    input  wire                      fill_valid,
    input  wire [  `TM_TC_IDX_W-1:0] fill_idx,
    input  wire [`TM_TC_DELTA_W-1:0] fill_delta,
    input  wire                      rd_valid,
    input  wire [  `TM_TC_IDX_W-1:0] rd_idx,
    output wire [`TM_TC_DELTA_W-1:0] rd_delta,

    output reg  ev_orphan,
    output wire ev_replace
);

  localparam RING = (EG < 2);
  localparam DEC_W = `TM_DESC_DEC_W;
  localparam KW = `TM_TC_KEY_W;

  function [KW-1:0] key_of;
    input [DEC_W-1:0] desc;
    key_of = {desc[`TM_DESC_PTP_DOMAIN], desc[`TM_DESC_PTP_SEQ], desc[`TM_DESC_PTP_SRC]};
  endfunction

  // PTP frame forwarded from a ring port with its HSR tag
  function ring_ptp;
    input [DEC_W-1:0] desc;
    ring_ptp = RING && (desc[`TM_DESC_INGRESS] == `TM_PORT_A || desc[`TM_DESC_INGRESS] == `TM_PORT_B) &&
        desc[`TM_DESC_PTP] && desc[`TM_DESC_HSR_IN];
  endfunction

  reg cur_sync2_reg;

  // table requests and answers
  wire alloc_valid;
  wire [KW-1:0] alloc_key;
  wire [`TM_TC_IDX_W-1:0] alloc_idx;
  wire mark_valid;
  wire [`TM_TC_IDX_W-1:0] mark_idx;
  wire mark_good;
  wire look_valid;
  wire byp_hit;
  wire pre_hit;
  wire [1:0] pre_hit_plain;
  wire [1:0] pre_hit_mark;
  wire [`TM_TC_IDX_W-1:0] look_idx;

  // ---------------------------------------------------------------------------
  // Candidate and bypass frames
  // ---------------------------------------------------------------------------
  wire [DEC_W-1:0] pf0 = pf_desc[0+:DEC_W];
  wire [DEC_W-1:0] pf1 = pf_desc[DEC_W+:DEC_W];
  wire [DEC_W-1:0] sp = sel_pf ? pf1 : pf0;
  wire [DEC_W-1:0] byp = byp_desc;
  wire [2*KW-1:0] pre_key = {key_of(pf1), key_of(pf0)};

  wire sp_sync = ring_ptp(sp) && sp[`TM_DESC_PTP_TYPE] == `TM_PTP_SYNC;
  wire sp_follow = ring_ptp(sp) && sp[`TM_DESC_PTP_TYPE] == `TM_PTP_FOLLOW_UP;
  wire byp_sync = ring_ptp(byp) && byp[`TM_DESC_PTP_TYPE] == `TM_PTP_SYNC;
  wire byp_follow = ring_ptp(byp) && byp[`TM_DESC_PTP_TYPE] == `TM_PTP_FOLLOW_UP;

  wire sp_look = cfg_enable && sp_follow;
  wire sp_alloc = cfg_enable && sp_sync && sp[`TM_DESC_TWO_STEP];
  wire byp_look = cfg_enable && byp_follow;
  wire byp_alloc = cfg_enable && byp_sync && byp[`TM_DESC_TWO_STEP];

  assign sp_orphan  = sp_look && !pre_hit;
  assign byp_orphan = byp_look && !byp_hit;

  // The answer of each prefetch register for a frame end in this cycle and
  // for none. The egress picks one with its register select and its late
  // ready, so neither the mark nor the select reaches the table.
  wire [1:0] pf_look = {cfg_enable && ring_ptp(pf1) && pf1[`TM_DESC_PTP_TYPE] == `TM_PTP_FOLLOW_UP,
                        cfg_enable && ring_ptp(pf0) && pf0[`TM_DESC_PTP_TYPE] == `TM_PTP_FOLLOW_UP};
  assign pf_orphan_end = pf_look & ~(pre_hit_plain | ({2{cur_sync2_reg}} & pre_hit_mark));
  assign pf_orphan_run = pf_look & ~pre_hit_plain;

  // {LOCAL, TC_IDX, TC_OP}
  wire [2:0] sp_op = !cfg_enable ? `TM_TC_NONE : sp_alloc ? `TM_TC_SYNC2 : sp_sync ? `TM_TC_SYNC1 :
                     sp_follow ? `TM_TC_FOLLOW : `TM_TC_NONE;
  wire [2:0] byp_op = !cfg_enable ? `TM_TC_NONE : byp_alloc ? `TM_TC_SYNC2 : byp_sync ? `TM_TC_SYNC1 :
                      byp_follow ? `TM_TC_FOLLOW : `TM_TC_NONE;
  assign sp_fields  = {1'b0, sp_follow ? look_idx : alloc_idx, sp_op};
  assign byp_fields = {1'b0, byp_follow ? look_idx : alloc_idx, byp_op};

  always @(*) begin
    loc_desc                    = {`TM_DESC_W{1'b0}};
    loc_desc[`TM_DESC_PATH]     = EG;
    loc_desc[`TM_DESC_LOCAL]    = 1'b1;
    loc_desc[`TM_DESC_TS_REQ]   = loc_ts_req;
    loc_desc[`TM_DESC_HOST_TAG] = loc_tag;
    loc_desc[`TM_DESC_TC_OP]    = loc_edit ? `TM_TC_LOCAL : `TM_TC_NONE;
  end

  // ---------------------------------------------------------------------------
  // Table requests
  // ---------------------------------------------------------------------------
  reg [`TM_TC_IDX_W-1:0] cur_idx_reg;

  assign alloc_valid = (go_pf && sp_alloc) || (go_byp && byp_alloc);
  assign alloc_key   = go_byp ? key_of(byp) : key_of(sp);
  assign look_valid  = (go_pf && sp_look) || (go_byp && byp_look);
  assign mark_valid  = frame_end && cur_sync2_reg;
  assign mark_idx    = cur_idx_reg;
  assign mark_good   = (end_status == {`TM_STAT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      cur_sync2_reg <= 1'b0;
      ev_orphan     <= 1'b0;
    end else begin
      ev_orphan <= go_orphan;
      if (frame_end) cur_sync2_reg <= 1'b0;
      if (go_pf || go_byp || go_loc) cur_sync2_reg <= alloc_valid;
      if (alloc_valid) cur_idx_reg <= alloc_idx;
    end
  end

  generate
    if (RING) begin : g_table
      // a mode change frees every entry as the enable's low cycle does
      tm_tc_table u_tc_table (
          .clk        (clk),
          .rst        (rst),
          .cfg_enable (cfg_enable & ~flush),
          .cfg_age    (cfg_age),
          .pre_key    (pre_key),
          .pre_load   (pf_load),
          .load_key   (key_of(load_desc)),
          .byp_key    (key_of(byp)),
          .byp_sel    (go_byp),
          .pre_sel    (sel_pf),
          .alloc_valid(alloc_valid),
          .alloc_key  (alloc_key),
          .alloc_idx  (alloc_idx),
          .mark_valid (mark_valid),
          .mark_idx   (mark_idx),
          .mark_good  (mark_good),
          .look_valid (look_valid),
          .byp_hit    (byp_hit),
          .pre_hit    (pre_hit),
          .pre_hit_plain(pre_hit_plain),
          .pre_hit_mark (pre_hit_mark),
          .look_idx   (look_idx),
          .fill_valid (fill_valid),
          .fill_idx   (fill_idx),
          .fill_delta (fill_delta),
          .rd_valid   (rd_valid),
          .rd_idx     (rd_idx),
          .rd_delta   (rd_delta),
          .ev_replace (ev_replace)
      );
    end else begin : g_none
      wire tc_unused = &{1'b0, cfg_age, flush, fill_valid, fill_idx, fill_delta, rd_valid, rd_idx, pre_key, pf_load,
                         load_desc, alloc_valid, alloc_key, mark_valid, mark_idx, mark_good, look_valid};
      assign alloc_idx  = {`TM_TC_IDX_W{1'b0}};
      assign byp_hit    = 1'b0;
      assign pre_hit    = 1'b0;
      assign pre_hit_plain = 2'b00;
      assign pre_hit_mark  = 2'b00;
      assign look_idx   = {`TM_TC_IDX_W{1'b0}};
      assign rd_delta   = {`TM_TC_DELTA_W{1'b0}};
      assign ev_replace = 1'b0;
    end
  endgenerate

endmodule
