// =============================================================================
// tm_head_fifo.v : ingress head FIFO with cut-through bypass port
// =============================================================================
`include "tm_defs.vh"

module tm_head_fifo #(
    parameter BYPASS = 1
) (
    input wire clk,
    input wire rst,

    // ingress beats
    input  wire                  in_valid,
    input  wire [`TM_DATA_W-1:0] in_data,
    input  wire [`TM_KEEP_W-1:0] in_keep,
    input  wire                  in_sof,
    input  wire                  in_eof,
    input  wire [`TM_STAT_W-1:0] in_status,
    input  wire [         159:0] in_meta,
    output wire                  in_full,
    output wire                  in_last,

    // cell writer side
    output wire                  w_valid,
    output wire [`TM_DATA_W-1:0] w_data,
    output wire [`TM_KEEP_W-1:0] w_keep,
    output wire                  w_sof,
    output wire                  w_eof,
    output wire [`TM_STAT_W-1:0] w_status,
    output wire                  w_held,
    output wire [           2:0] w_tag,
    output wire [         159:0] w_meta,
    input  wire                  w_pop,

    // bypass side: the held frame stays in the FIFO until its decision
    output wire                  bp_holding,
    output wire [           2:0] bp_tag,
    output wire [         159:0] bp_meta,
    input  wire                  bp_go,
    input  wire                  bp_drop,
    output wire                  b_valid,
    output wire [`TM_DATA_W-1:0] b_data,
    output wire [`TM_KEEP_W-1:0] b_keep,
    output wire                  b_eof,
    output wire [`TM_STAT_W-1:0] b_status,
    input  wire                  b_pop
);

  // A ring FIFO holds a frame's start for the bypass. A stream ingress is
  // flow controlled, so its FIFO only covers the writer's slot.
  localparam DEPTH = BYPASS ? 32 : 8;
  localparam PTR_W = 6;
  localparam IDX_W = BYPASS ? 5 : 3;
  localparam HOLD_MAX = 28;
  localparam CHAIN_LAG = 22;
  localparam BEAT_W = `TM_DATA_W + `TM_KEEP_W + 2 + `TM_STAT_W + 4;
  localparam META_DEPTH = 4;

  localparam BP_IDLE = 2'd0;
  localparam BP_HOLD = 2'd1;
  localparam BP_ACTIVE = 2'd2;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  reg  [BEAT_W-1:0] mem                                                   [     0:DEPTH-1];
  reg  [ PTR_W-1:0] wp_reg;
  reg  [ PTR_W-1:0] rp_reg;
  reg  [ PTR_W-1:0] bp_ptr_reg;
  reg  [       1:0] bp_state_reg;
  reg  [       2:0] bp_tag_reg;
  reg  [       2:0] tag_reg;
  reg               pend_reg;
  reg               pend_go_reg;
  reg  [ PTR_W-1:0] pend_ptr_reg;
  reg  [       2:0] pend_tag_reg;
  reg               last_held_reg;

  reg  [     159:0] meta_mem                                              [0:META_DEPTH-1];
  reg  [       2:0] meta_wp_reg;
  reg  [       2:0] meta_rp_reg;

  wire [ PTR_W-1:0] used_w = wp_reg - rp_reg;
  wire [ PTR_W-1:0] used_b = wp_reg - bp_ptr_reg;
  wire              bp_keep = (bp_state_reg != BP_IDLE);
  wire [ PTR_W-1:0] used = (bp_keep && used_b > used_w) ? used_b : used_w;
  wire [       2:0] meta_used = meta_wp_reg - meta_rp_reg;
  wire              meta_full = (meta_used == META_DEPTH);

  assign in_full = (used == DEPTH) || meta_full;
  assign in_last = (used >= DEPTH - 1);

  wire push = in_valid && !in_full;
  wire [2:0] tag_next = tag_reg + 1'b1;

  // The frame behind the held or bypassed one can take a second hold, so it
  // may follow on the bypass. It must be the very next frame, because the
  // bypass reads on across the boundary, so a frame that missed the hold ends
  // the chain until the FIFO is idle again.
  wire [PTR_W-1:0] used_p = wp_reg - pend_ptr_reg;
  wire pend_go = (bp_state_reg == BP_ACTIVE) && bp_go;
  wire pend_drop = pend_reg && (((bp_state_reg == BP_ACTIVE) && bp_drop) || used_p >= HOLD_MAX);
  wire pend_live = pend_reg && !pend_drop;
  wire bp_last = b_pop && b_valid && b_eof;
  wire first_end = (bp_state_reg == BP_HOLD) ? (bp_go ? bp_last : (bp_drop || used_b >= HOLD_MAX)) :
                   (bp_state_reg == BP_ACTIVE) && bp_last;
  wire new_sof = BYPASS && push && in_sof;
  wire start_hold = new_sof && ((bp_state_reg == BP_IDLE) || (first_end && !pend_live));
  wire start_pend = new_sof && (bp_state_reg != BP_IDLE) && last_held_reg && !pend_drop &&
                    (pend_reg ? first_end : !first_end);
  wire [BEAT_W-1:0] in_beat = {
    tag_next, start_hold || start_pend, in_status, in_eof, in_sof, in_keep, in_data
  };

  // ---------------------------------------------------------------------------
  // Writer port
  // ---------------------------------------------------------------------------
  wire [BEAT_W-1:0] w_beat = mem[rp_reg[IDX_W-1:0]];
  assign w_valid  = (used_w != 0);
  assign w_data   = w_beat[`TM_DATA_W-1:0];
  assign w_keep   = w_beat[`TM_DATA_W+:`TM_KEEP_W];
  assign w_sof    = w_beat[`TM_DATA_W+`TM_KEEP_W];
  assign w_eof    = w_beat[`TM_DATA_W+`TM_KEEP_W+1];
  assign w_status = w_beat[`TM_DATA_W+`TM_KEEP_W+2+:`TM_STAT_W];
  assign w_held   = w_beat[BEAT_W-4];
  assign w_tag    = w_beat[BEAT_W-1-:3];
  assign w_meta   = meta_mem[meta_rp_reg[1:0]];

  // ---------------------------------------------------------------------------
  // Bypass port
  // ---------------------------------------------------------------------------
  wire [BEAT_W-1:0] b_beat = mem[bp_ptr_reg[IDX_W-1:0]];
  assign b_valid    = ((bp_state_reg == BP_ACTIVE) || (bp_state_reg == BP_HOLD && bp_go)) && (used_b != 0);
  assign b_data = b_beat[`TM_DATA_W-1:0];
  assign b_keep = b_beat[`TM_DATA_W+:`TM_KEEP_W];
  assign b_eof = b_beat[`TM_DATA_W+`TM_KEEP_W+1];
  assign b_status = b_beat[`TM_DATA_W+`TM_KEEP_W+2+:`TM_STAT_W];
  // One beat of margin for the cycle in which the admission registers its go.
  // The second hold is offered only once the first frame streams and while
  // the bypass read lagged the write by fewer than CHAIN_LAG words. The lag
  // then grows only in the egress gap, and a gap of up to 8 cycles keeps the
  // last word free for a frame end.
  reg chain_room_reg;
  reg bp_flowing_reg;
  assign bp_holding = (bp_state_reg == BP_HOLD) ? (used_b < HOLD_MAX - 1) :
                      (bp_state_reg == BP_ACTIVE) && pend_reg && !pend_go_reg && bp_flowing_reg &&
                      chain_room_reg;
  assign bp_tag = (bp_state_reg == BP_HOLD) ? bp_tag_reg : pend_tag_reg;

  // held frame timestamps, only where a bypass exists
  generate
    if (BYPASS) begin : g_bp_meta
      reg [159:0] bp_meta_reg;
      reg [159:0] pend_meta_reg;
      always @(posedge clk) begin
        if (first_end && pend_live) bp_meta_reg <= pend_meta_reg;
        if (start_hold) bp_meta_reg <= in_meta;
        if (start_pend) pend_meta_reg <= in_meta;
      end
      assign bp_meta = (bp_state_reg == BP_HOLD) ? bp_meta_reg : pend_meta_reg;
    end else begin : g_no_bp_meta
      assign bp_meta = 160'd0;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pointers and hold state
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (push) mem[wp_reg[IDX_W-1:0]] <= in_beat;
    if (push && in_sof) meta_mem[meta_wp_reg[1:0]] <= in_meta;
  end

  always @(posedge clk) begin
    if (rst) begin
      wp_reg         <= {PTR_W{1'b0}};
      rp_reg         <= {PTR_W{1'b0}};
      bp_ptr_reg     <= {PTR_W{1'b0}};
      bp_state_reg   <= BP_IDLE;
      bp_tag_reg     <= 3'd0;
      tag_reg        <= 3'd0;
      pend_reg       <= 1'b0;
      pend_go_reg    <= 1'b0;
      pend_ptr_reg   <= {PTR_W{1'b0}};
      pend_tag_reg   <= 3'd0;
      last_held_reg  <= 1'b0;
      chain_room_reg <= 1'b0;
      bp_flowing_reg <= 1'b0;
      meta_wp_reg    <= 3'd0;
      meta_rp_reg    <= 3'd0;
    end else begin
      if (push) wp_reg <= wp_reg + 1'b1;
      if (push && in_sof) meta_wp_reg <= meta_wp_reg + 1'b1;
      if (w_pop && w_valid) begin
        rp_reg <= rp_reg + 1'b1;
        if (w_sof) meta_rp_reg <= meta_rp_reg + 1'b1;
      end

      if (new_sof) begin
        last_held_reg <= start_hold || start_pend;
        if (start_hold || start_pend) tag_reg <= tag_next;
      end else if (pend_drop) last_held_reg <= 1'b0;

      // lag of the bypass read
      chain_room_reg <= (used_b < CHAIN_LAG);
      if (b_pop && b_valid) bp_flowing_reg <= 1'b1;
      if (first_end || start_hold) bp_flowing_reg <= 1'b0;

      // first hold
      if (b_pop && b_valid) bp_ptr_reg <= bp_ptr_reg + 1'b1;
      if (bp_state_reg == BP_HOLD && bp_go) bp_state_reg <= BP_ACTIVE;
      if (first_end) begin
        bp_state_reg <= BP_IDLE;
        if (pend_live) begin
          bp_state_reg <= (pend_go_reg || pend_go) ? BP_ACTIVE : BP_HOLD;
          bp_ptr_reg   <= pend_ptr_reg;
          bp_tag_reg   <= pend_tag_reg;
        end
      end
      if (start_hold) begin
        bp_state_reg <= BP_HOLD;
        bp_ptr_reg   <= wp_reg;
        bp_tag_reg   <= tag_next;
      end

      // second hold
      if (pend_go) pend_go_reg <= 1'b1;
      if (pend_drop || first_end) begin
        pend_reg    <= 1'b0;
        pend_go_reg <= 1'b0;
      end
      if (start_pend) begin
        pend_reg     <= 1'b1;
        pend_go_reg  <= 1'b0;
        pend_ptr_reg <= wp_reg;
        pend_tag_reg <= tag_next;
      end
    end
  end

endmodule
