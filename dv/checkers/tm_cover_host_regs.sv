// =============================================================================
// tm_cover_host_regs.sv : interrupt cover points
// =============================================================================

module tm_cover_host_regs (
    input wire       clk,
    input wire       rst,
    input wire [9:0] irq_status
);

  reg [9:0] last_reg;

  always @(posedge clk) begin
    if (rst) last_reg <= 10'd0;
    else last_reg <= irq_status;
  end

  // every status bit set by its event and cleared by a write
  c_irq_init_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[0] && irq_status[0]);

  c_irq_init_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[0] && !irq_status[0]);

  c_irq_ts_ready_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[1] && irq_status[1]);

  c_irq_ts_ready_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[1] && !irq_status[1]);

  c_irq_ts_overflow_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[2] && irq_status[2]);

  c_irq_ts_overflow_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[2] && !irq_status[2]);

  c_irq_evict_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[3] && irq_status[3]);

  c_irq_evict_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[3] && !irq_status[3]);

  c_irq_tail_drop_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[4] && irq_status[4]);

  c_irq_tail_drop_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[4] && !irq_status[4]);

  c_irq_cap_ready_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[5] && irq_status[5]);

  c_irq_cap_ready_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[5] && !irq_status[5]);

  c_irq_cap_overflow_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[6] && irq_status[6]);

  c_irq_cap_overflow_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[6] && !irq_status[6]);

  c_irq_pd_fault_a_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[7] && irq_status[7]);

  c_irq_pd_fault_a_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[7] && !irq_status[7]);

  c_irq_pd_fault_b_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[8] && irq_status[8]);

  c_irq_pd_fault_b_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[8] && !irq_status[8]);

  c_irq_orphan_raised :
  cover property (@(posedge clk) disable iff (rst) !last_reg[9] && irq_status[9]);

  c_irq_orphan_cleared :
  cover property (@(posedge clk) disable iff (rst) last_reg[9] && !irq_status[9]);

endmodule

bind tm_host_regs tm_cover_host_regs u_cover (
    .clk       (clk),
    .rst       (rst),
    .irq_status(irq_status_reg)
);
