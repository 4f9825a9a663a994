// =============================================================================
// tm_switch_chk.sv : assertions for tm_switch
// =============================================================================
`include "tm_defs.vh"

module tm_switch_chk (
    input wire                   clk,
    input wire                   rst,
    input wire                   init_done,
    input wire [  `TM_CELL_W:0]  free_cells,
    input wire [ `TM_NPORT-1:0]  s_in_valid,
    input wire [ `TM_NPORT-1:0]  s_in_ready,
    input wire [ `TM_NPORT-1:0]  m_eg_valid,
    input wire [ `TM_NPORT-1:0]  dec_valid,
    input wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc,
    input wire [ `TM_NPORT-1:0]  adm_valid,
    input wire                   adm_pick,
    input wire [           1:0]  adm_port,
    input wire [ `TM_NPORT-1:0]  res_valid,
    input wire                   quiet
);

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------
  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> s_in_ready == 0)
  else $error("tm_switch_chk: ingress ready before initialization");

  a_no_egress_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> m_eg_valid == 0)
  else $error("tm_switch_chk: egress valid before initialization");

  // ---------------------------------------------------------------------------
  // One admission answer per decision with a destination, within 4 cycles
  // ---------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < `TM_NPORT; p = p + 1) begin : g_adm
      wire [3:0] dest = dec_desc[p*`TM_DESC_W+5+:4] & ~(4'b0001 << p);
      wire       asks = dec_valid[p] && dest != 4'd0;
      reg  [2:0] open_reg;
      reg  [2:0] age_reg;
      always @(posedge clk) begin
        if (rst) begin
          open_reg <= 3'd0;
          age_reg  <= 3'd0;
        end else begin
          open_reg <= open_reg + asks - adm_valid[p];
          if (open_reg + asks - adm_valid[p] == 0) age_reg <= 3'd0;
          else if (adm_valid[p]) age_reg <= 3'd0;
          else age_reg <= age_reg + 1'b1;
        end
      end
      a_adm_matched :
      assert property (@(posedge clk) disable iff (rst) adm_valid[p] |-> open_reg != 0 || asks)
      else $error("tm_switch_chk: admission answer without a decision on port %0d", p);
      a_adm_prompt :
      assert property (@(posedge clk) disable iff (rst) age_reg <= 3'd4)
      else $error("tm_switch_chk: admission answer later than 4 cycles on port %0d", p);
    end
  endgenerate

  // a port's next decision waits until its writer has taken the last result
  a_adm_fresh_record :
  assert property (@(posedge clk) disable iff (rst) adm_pick |-> !res_valid[adm_port])
  else $error("tm_switch_chk: port %0d admitted against a record already decided", adm_port);

  // ---------------------------------------------------------------------------
  // Cells conserved whenever nothing is in flight
  // ---------------------------------------------------------------------------
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) init_done && quiet |-> free_cells == `TM_NCELL)
  else $error("tm_switch_chk: %0d cells free with nothing held", free_cells);

endmodule

bind tm_switch tm_switch_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .init_done (init_done),
    .free_cells(free_cells),
    .s_in_valid(s_in_valid),
    .s_in_ready(s_in_ready),
    .m_eg_valid(m_eg_valid),
    .dec_valid (dec_valid),
    .dec_desc  (dec_desc),
    .adm_valid (adm_valid),
    .adm_pick  (u_admit.pick),
    .adm_port  (u_admit.pp),
    .res_valid (u_admit.res_valid),
    .quiet     (!(|fr_valid) && !(|rel_valid) && !(|enq_valid) && !(|dec_valid) &&
                (u_buffer.fq_count == 0) &&
                g_eg[0].q_empty && g_eg[1].q_empty && g_eg[2].q_empty && g_eg[3].q_empty &&
                (g_eg[0].u_egress.src_reg == 0) && (g_eg[1].u_egress.src_reg == 0) &&
                (g_eg[2].u_egress.src_reg == 0) && (g_eg[3].u_egress.src_reg == 0) &&
                (g_in[0].u_writer.rec_wp_reg == g_in[0].u_writer.rec_rp_reg) &&
                (g_in[1].u_writer.rec_wp_reg == g_in[1].u_writer.rec_rp_reg) &&
                (g_in[2].u_writer.rec_wp_reg == g_in[2].u_writer.rec_rp_reg) &&
                (g_in[3].u_writer.rec_wp_reg == g_in[3].u_writer.rec_rp_reg))
);
