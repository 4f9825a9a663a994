// =============================================================================
// head_fifo_prop.sv : no overflow or underflow of tm_head_fifo
// =============================================================================
`include "tm_defs.vh"

module head_fifo_prop #(
    parameter BYPASS = 1,
    parameter META   = 0
) (
    input wire clk,
    input wire rst,

    input wire                  in_valid,
    input wire [`TM_DATA_W-1:0] in_data,
    input wire [`TM_KEEP_W-1:0] in_keep,
    input wire                  in_sof,
    input wire                  in_eof,
    input wire [`TM_STAT_W-1:0] in_status,
    input wire [         159:0] in_meta,
    input wire                  w_pop,
    input wire                  bp_go,
    input wire                  bp_drop,
    input wire                  b_pop
);

  localparam DEPTH = BYPASS ? 32 : 8;
  localparam IDX_W = BYPASS ? 5 : 3;
  localparam SOF_BIT = `TM_DATA_W + `TM_KEEP_W;

  wire                  in_full;
  wire                  in_last;
  wire                  w_valid;
  wire [`TM_DATA_W-1:0] w_data;
  wire [`TM_KEEP_W-1:0] w_keep;
  wire                  w_sof;
  wire                  w_eof;
  wire [`TM_STAT_W-1:0] w_status;
  wire                  w_held;
  wire [           2:0] w_tag;
  wire [         159:0] w_meta;
  wire                  bp_holding;
  wire [           2:0] bp_tag;
  wire [         159:0] bp_meta;
  wire                  b_valid;
  wire [`TM_DATA_W-1:0] b_data;
  wire [`TM_KEEP_W-1:0] b_keep;
  wire                  b_eof;
  wire [`TM_STAT_W-1:0] b_status;

  tm_head_fifo #(
      .BYPASS(BYPASS)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_keep   (in_keep),
      .in_sof    (in_sof),
      .in_eof    (in_eof),
      .in_status (in_status),
      .in_meta   (in_meta),
      .in_full   (in_full),
      .in_last   (in_last),
      .w_valid   (w_valid),
      .w_data    (w_data),
      .w_keep    (w_keep),
      .w_sof     (w_sof),
      .w_eof     (w_eof),
      .w_status  (w_status),
      .w_held    (w_held),
      .w_tag     (w_tag),
      .w_meta    (w_meta),
      .w_pop     (w_pop),
      .bp_holding(bp_holding),
      .bp_tag    (bp_tag),
      .bp_meta   (bp_meta),
      .bp_go     (bp_go),
      .bp_drop   (bp_drop),
      .b_valid   (b_valid),
      .b_data    (b_data),
      .b_keep    (b_keep),
      .b_eof     (b_eof),
      .b_status  (b_status),
      .b_pop     (b_pop)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  // admission gives its go only for a frame it sees held
  always @(*) begin
    if (!started_reg) assume (rst);
    if (bp_go) assume (bp_holding);
  end

  // ---------------------------------------------------------------------------
  // Occupancy as the pointers give it
  // ---------------------------------------------------------------------------
  wire [5:0] used_w = dut.wp_reg - dut.rp_reg;
  wire [5:0] used_b = dut.wp_reg - dut.bp_ptr_reg;
  wire       bp_keep = dut.bp_state_reg != 2'd0;
  wire [2:0] meta_used = dut.meta_wp_reg - dut.meta_rp_reg;
  wire       push = in_valid && !in_full;
  wire       pop = w_pop && w_valid;

  // start-of-frame beats between the read and write pointers
  reg  [5:0] sofs;
  reg  [IDX_W-1:0] k;
  integer i;
  always @(*) begin
    sofs = 6'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      k = dut.rp_reg[IDX_W-1:0] + i[IDX_W-1:0];
      if (i < used_w && dut.mem[k][SOF_BIT]) sofs = sofs + 6'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst) begin
      // writer side never holds more than the depth, nor goes below empty
      assert (used_w <= DEPTH);
      // the bypass pointer stays inside what is written
      if (bp_keep) assert (used_b <= DEPTH);
      // a write never lands on a word either reader still needs
      if (push) assert (used_w < DEPTH && (!bp_keep || used_b < DEPTH));
      // a bypass read only of written words
      if (b_pop && b_valid) assert (used_b != 6'd0);
      if (BYPASS == 0) assert (!bp_keep && !b_valid);
      // the timestamp FIFO holds one entry per frame start in the word FIFO
      if (META) begin
        assert (meta_used <= 3'd4);
        assert ({3'd0, meta_used} == sofs);
        if (push && in_sof && !(pop && w_sof)) assert (meta_used < 3'd4);
        if (pop && w_sof) assert (meta_used != 3'd0);
      end
    end
  end

endmodule
