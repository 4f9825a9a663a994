// =============================================================================
// dup_lookup_prop.sv : only a final LOOKUP judged new writes the table
// =============================================================================
`include "tm_defs.vh"

module dup_lookup_prop (
    input wire clk,
    input wire rst,

    input wire [           15:0] cfg_aging,
    input wire [           15:0] cfg_suppress_age,
    input wire [   `TM_NREQ-1:0] lk_valid,
    input wire [`TM_NREQ*48-1:0] lk_src,
    input wire [`TM_NREQ*16-1:0] lk_seq,
    input wire [   `TM_NREQ-1:0] lk_final,
    input wire [   `TM_NREQ-1:0] fate_valid,
    input wire [   `TM_NREQ-1:0] fate_ok,
    input wire                   mk_valid,
    input wire [           47:0] mk_src,
    input wire [           15:0] mk_seq
);

  localparam [1:0] K_LOOKUP = 2'd0;

  tm_dup_table #(
      .SETS (2),
      .WAYS (1),
      .STASH(2),
      .WIN  (8)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (),
      .sweep_start     (1'b0),
      .cfg_aging       (cfg_aging),
      .cfg_suppress_age(cfg_suppress_age),
      .cfg_skew_time   (16'd0),
      .lk_valid        (lk_valid),
      .lk_ready        (),
      .lk_src          (lk_src),
      .lk_seq          (lk_seq),
      .lk_final        (lk_final),
      .vd_valid        (),
      .vd_code         (),
      .vd_forward      (),
      .vd_gen          (),
      .vd_wait_port    (),
      .vd_wait_gen     (),
      .fate_valid      (fate_valid),
      .fate_ok         (fate_ok),
      .settle_valid    (),
      .settle_port     (),
      .settle_gen      (),
      .settle_ok       (),
      .mk_valid        (mk_valid),
      .mk_ready        (),
      .mk_src          (mk_src),
      .mk_seq          (mk_seq),
      .ev_evict        (),
      .ev_window_restart()
  );

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (rst);

  // every row or stash write after the init sweep belongs to the operation in
  // stage 3, and that operation is not a LOOKUP unless it is final and new
  wire table_write = dut.wr_bank0 || dut.wr_bank1 || dut.st_wr;
  always @(posedge clk) begin
    if (!rst && started_reg && dut.init_reg && table_write)
      assert (dut.s3_valid_reg && (dut.s3_kind_reg != K_LOOKUP || (dut.s3_final_reg && dut.final_new)));
  end

endmodule
