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

  reg  [     159:0] meta_mem                                              [0:META_DEPTH-1];
  reg  [       2:0] meta_wp_reg;
  reg  [       2:0] meta_rp_reg;

  wire [ PTR_W-1:0] used_w = wp_reg - rp_reg;
  wire [ PTR_W-1:0] used_b = wp_reg - bp_ptr_reg;
  wire              bp_keep = (bp_state_reg != BP_IDLE);
  wire [ PTR_W-1:0] used = (bp_keep && used_b > used_w) ? used_b : used_w;
  wire              meta_full = (meta_wp_reg - meta_rp_reg) == META_DEPTH;

  assign in_full = (used == DEPTH) || meta_full;

  wire push = in_valid && !in_full;
  wire start_hold = BYPASS && push && in_sof && (bp_state_reg == BP_IDLE);
  wire [2:0] tag_next = bp_tag_reg + 1'b1;
  wire [BEAT_W-1:0] in_beat = {tag_next, start_hold, in_status, in_eof, in_sof, in_keep, in_data};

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
  // one beat of margin for the cycle in which the admission registers its go
  assign bp_holding = (bp_state_reg == BP_HOLD) && (used_b < HOLD_MAX - 1);
  assign bp_tag = bp_tag_reg;

  // held frame timestamps, only where a bypass exists
  generate
    if (BYPASS) begin : g_bp_meta
      reg [159:0] bp_meta_reg;
      always @(posedge clk) begin
        if (start_hold) bp_meta_reg <= in_meta;
      end
      assign bp_meta = bp_meta_reg;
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
      wp_reg       <= {PTR_W{1'b0}};
      rp_reg       <= {PTR_W{1'b0}};
      bp_ptr_reg   <= {PTR_W{1'b0}};
      bp_state_reg <= BP_IDLE;
      bp_tag_reg   <= 3'd0;
      meta_wp_reg  <= 3'd0;
      meta_rp_reg  <= 3'd0;
    end else begin
      if (push) wp_reg <= wp_reg + 1'b1;
      if (push && in_sof) meta_wp_reg <= meta_wp_reg + 1'b1;
      if (w_pop && w_valid) begin
        rp_reg <= rp_reg + 1'b1;
        if (w_sof) meta_rp_reg <= meta_rp_reg + 1'b1;
      end

      case (bp_state_reg)
        BP_IDLE: begin
          if (start_hold) begin
            bp_state_reg <= BP_HOLD;
            bp_ptr_reg   <= wp_reg;
            bp_tag_reg   <= tag_next;
          end
        end
        BP_HOLD: begin
          if (bp_go) begin
            bp_state_reg <= BP_ACTIVE;
            if (b_pop && b_valid) begin
              bp_ptr_reg <= bp_ptr_reg + 1'b1;
              if (b_eof) bp_state_reg <= BP_IDLE;
            end
          end else if (bp_drop || used_b >= HOLD_MAX) bp_state_reg <= BP_IDLE;
        end
        default: begin
          if (b_pop && b_valid) begin
            bp_ptr_reg <= bp_ptr_reg + 1'b1;
            if (b_eof) bp_state_reg <= BP_IDLE;
          end
        end
      endcase
    end
  end

endmodule
