// =============================================================================
// tm_cover_tc_edit.sv : correctionField editor cover points
// =============================================================================
`include "tm_defs.vh"

module tm_cover_tc_edit (
    input wire                  clk,
    input wire                  rst,
    input wire                  s_valid,
    input wire                  s_ready,
    input wire                  s_sof,
    input wire [`TM_DESC_W-1:0] s_desc,
    input wire                  tbl_fill_valid,
    input wire                  tbl_rd_valid
);

  wire                   first_in = s_valid && s_ready && s_sof;
  wire [`TM_TC_OP_W-1:0] op = s_desc[`TM_DESC_TC_OP];

  // ---------------------------------------------------------------------------
  // Edits of each kind
  // ---------------------------------------------------------------------------
  c_tc_one_step_sync :
  cover property (@(posedge clk) disable iff (rst) first_in && op == `TM_TC_SYNC1);

  c_tc_two_step_fill :
  cover property (@(posedge clk) disable iff (rst) tbl_fill_valid);

  c_tc_follow_up_add :
  cover property (@(posedge clk) disable iff (rst) tbl_rd_valid);

  c_tc_local_pdelay_resp :
  cover property (@(posedge clk) disable iff (rst) first_in && op == `TM_TC_LOCAL);

endmodule

bind tm_tc_edit tm_cover_tc_edit u_cover (
    .clk           (clk),
    .rst           (rst),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_sof         (s_sof),
    .s_desc        (s_desc),
    .tbl_fill_valid(tbl_fill_valid),
    .tbl_rd_valid  (tbl_rd_valid)
);
