// =============================================================================
// tm_host_regs_chk.sv : assertions for the AXI4-Lite register block
// =============================================================================

module tm_host_regs_chk (
    input wire        clk,
    input wire        rst,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        irq,
    input wire [14:0] irq_status_reg,
    input wire [14:0] irq_enable_reg,
    input wire [ 4:0] ts_count,
    input wire [ 8:0] cap_count,
    input wire [ 2:0] cap_pop,
    input wire [ 1:0] pd_restart,
    input wire        write_fire,
    input wire        rd_issue
);

  // outstanding transfers seen at the pins
  reg [1:0] writes_reg;
  reg [1:0] reads_reg;
  reg [1:0] data_reg;

  wire aw_take = s_axil_awvalid & s_axil_awready;
  wire w_take = s_axil_wvalid & s_axil_wready;
  wire b_take = s_axil_bvalid & s_axil_bready;
  wire ar_take = s_axil_arvalid & s_axil_arready;
  wire r_take = s_axil_rvalid & s_axil_rready;

  always @(posedge clk) begin
    if (rst) begin
      writes_reg <= 2'd0;
      data_reg   <= 2'd0;
      reads_reg  <= 2'd0;
    end else begin
      writes_reg <= writes_reg + aw_take - b_take;
      data_reg   <= data_reg + w_take - b_take;
      reads_reg  <= reads_reg + ar_take - r_take;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // A simulator that starts from random state may see an edge at time zero
  // before the testbench drives reset, so the check waits for one real edge.
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_ready_after_reset :
  assert property (@(posedge clk) clocked && rst |=> rst || (s_axil_awready && s_axil_wready && s_axil_arready));

  a_no_response_after_reset :
  assert property (@(posedge clk) clocked && rst |=> !s_axil_bvalid && !s_axil_rvalid);

  // ---------------------------------------------------------------------------
  // AXI4-Lite slave rules
  // ---------------------------------------------------------------------------
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_okay :
  assert property (@(posedge clk) disable iff (rst)
      (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> writes_reg != 0 && data_reg != 0);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> reads_reg != 0);

  // A request waits in its holding register while the one ahead of it is in
  // flight or has its response waiting, so two of each can be open at the pins.
  a_two_writes_outstanding :
  assert property (@(posedge clk) disable iff (rst) writes_reg <= 2'd2 && data_reg <= 2'd2);

  a_two_reads_outstanding :
  assert property (@(posedge clk) disable iff (rst) reads_reg <= 2'd2);

  // ---------------------------------------------------------------------------
  // Interrupt and FIFO
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status_reg & irq_enable_reg));

  a_ts_bound :
  assert property (@(posedge clk) disable iff (rst) ts_count <= 5'd16);

  a_ts_flag :
  assert property (@(posedge clk) disable iff (rst) ts_count != 0 |=> irq_status_reg[1]);

  // ---------------------------------------------------------------------------
  // Capture FIFOs and peer-delay restarts
  // ---------------------------------------------------------------------------
  a_cap_flag :
  assert property (@(posedge clk) disable iff (rst) cap_count != 0 |=> irq_status_reg[5]);

  a_cap_one_pop :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cap_pop));

  a_cap_pop_is_read :
  assert property (@(posedge clk) disable iff (rst) cap_pop != 0 |-> $past(rd_issue, 2));

  a_restart_one_cycle :
  assert property (@(posedge clk) disable iff (rst) pd_restart != 0 |=> pd_restart == 0);

  a_restart_is_write :
  assert property (@(posedge clk) disable iff (rst) pd_restart != 0 |-> $past(write_fire));

endmodule

bind tm_host_regs tm_host_regs_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq           (irq),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .ts_count      (ts_count),
    .cap_count     (cap_count),
    .cap_pop       (cap_pop),
    .pd_restart    (pd_restart),
    .write_fire    (write_fire),
    .rd_issue      (rd_issue)
);
