// =============================================================================
// tm_axis_rx_chk.sv : assertions for the AXI4-Stream ingress adapter
// =============================================================================
`include "tm_defs.vh"

module tm_axis_rx_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  init_done,
    input wire [ `TM_LEN_W-1:0] cfg_max_len,
    input wire                  s_axis_tvalid,
    input wire                  s_axis_tready,
    input wire [`TM_KEEP_W-1:0] s_axis_tkeep,
    input wire                  s_axis_tlast,
    input wire                  m_valid,
    input wire                  m_ready,
    input wire [`TM_DATA_W-1:0] m_data,
    input wire [`TM_KEEP_W-1:0] m_keep,
    input wire                  m_sof,
    input wire                  m_eof,
    input wire [`TM_STAT_W-1:0] m_status,
    input wire                  start_valid,
    input wire                  end_valid,
    input wire                  ev_rx,
    input wire                  ev_fcs_error,
    input wire                  ev_runt,
    input wire                  ev_oversize,
    input wire                  ev_bad_preamble,
    input wire [           1:0] count_reg,
    input wire                  sof_beat,
    input wire                  frame_open,
    input wire                  discard,
    input wire                  start_token,
    input wire                  start_wait,
    input wire                  token_held,
    input wire [           1:0] owed_count,
    input wire                  start_grant,
    input wire                  held_first,
    input wire                  next_first,
    input wire                  start_cancel,
    input wire                  start_return
);

  // ---------------------------------------------------------------------------
  // Output frame tracking
  // ---------------------------------------------------------------------------
  reg open_reg;
  always @(posedge clk) begin
    if (rst) open_reg <= 1'b0;
    else if (m_valid && m_ready) open_reg <= ~m_eof;
  end

  reg report_open_reg;
  always @(posedge clk) begin
    if (rst) report_open_reg <= 1'b0;
    else if (start_valid || end_valid) report_open_reg <= start_valid & ~end_valid;
  end

  // ---------------------------------------------------------------------------
  // Ingress handshake
  // ---------------------------------------------------------------------------
  // the ready register follows a reset from its first edge, and the check
  // waits for one real edge after a random start
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_ready_in_reset :
  assert property (@(posedge clk) clocked && rst |=> !s_axis_tready);

  a_ready_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_axis_tready);

  // a first beat outside a frame is taken only with a start grant
  a_first_beat_granted :
  assert property (@(posedge clk) disable iff (rst)
      s_axis_tvalid && s_axis_tready && sof_beat && !frame_open && !discard |-> start_token);

  // a request or held grant never stands beside an owed grant, so a grant
  // that arrives is the waiting first beat's own
  a_claim_not_owed :
  assert property (@(posedge clk) disable iff (rst) start_wait || token_held |-> owed_count == 2'd0);

  // The buffer takes a first beat only with a grant, so every frame that owes
  // its grant keeps its first beat in the held beat or the output queue until
  // the grant comes. The owed count therefore never passes the first beats
  // stored there, and never wraps. A bench that takes a first beat with no
  // grant standing ends the storage check for the rest of its run.
  wire [1:0] first_beats = {1'b0, held_first} + {1'b0, count_reg != 2'd0 && m_sof} +
                           {1'b0, count_reg == 2'd2 && next_first};
  wire [2:0] grants_spent = {2'd0, m_valid && m_ready && m_sof} + {2'd0, start_return};

  logic [2:0] grants_standing_reg;
  logic       ungranted_reg;
  always @(posedge clk) begin
    if (rst) begin
      grants_standing_reg <= 3'd0;
      ungranted_reg       <= 1'b0;
    end else if (grants_spent > grants_standing_reg) begin
      grants_standing_reg <= {2'd0, start_grant};
      ungranted_reg       <= 1'b1;
    end else begin
      grants_standing_reg <= grants_standing_reg + {2'd0, start_grant} - grants_spent;
    end
  end

  a_owed_first_beats_stored :
  assert property (@(posedge clk) disable iff (rst) !ungranted_reg |-> owed_count <= first_beats);

  a_owed_no_wrap :
  assert property (@(posedge clk) disable iff (rst)
      owed_count == 2'd3 && s_axis_tvalid && s_axis_tready && sof_beat && !start_token |-> start_grant);

  // a grant is returned only with its cancel, and nothing is kept after it
  a_return_with_cancel :
  assert property (@(posedge clk) disable iff (rst) start_return |-> start_cancel);

  a_cancel_leaves_nothing :
  assert property (@(posedge clk) disable iff (rst) start_cancel |-> !start_wait && !token_held);

  // A claim ends at a MAX_LEN write, so the first beat of a grant is taken
  // under the value its precharge was sized with.
  logic [`TM_LEN_W-1:0] max_len_reg;
  always @(posedge clk) max_len_reg <= cfg_max_len;

  a_claim_ends_at_max_len :
  assert property (@(posedge clk) disable iff (rst)
      clocked && (start_wait || token_held) && cfg_max_len != max_len_reg |=> !start_wait && !token_held);

  // ---------------------------------------------------------------------------
  // Internal stream
  // ---------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      {m_data, m_keep, m_sof, m_eof, m_status}
  ));

  a_sof_opens :
  assert property (@(posedge clk) disable iff (rst) m_valid && !open_reg |-> m_sof);

  a_no_sof_inside :
  assert property (@(posedge clk) disable iff (rst) m_valid && open_reg |-> !m_sof);

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_eof |-> m_keep == 4'hF);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && m_eof |-> m_keep inside {4'h1, 4'h3, 4'h7, 4'hF});

  a_status_on_eof :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_eof |-> m_status == 0);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) count_reg <= 2);

  // ---------------------------------------------------------------------------
  // Reports and events
  // ---------------------------------------------------------------------------
  a_rx_per_end :
  assert property (@(posedge clk) disable iff (rst) ev_rx == end_valid);

  a_one_reason :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {ev_fcs_error, ev_runt, ev_oversize, ev_bad_preamble}
  ));

  a_reason_needs_end :
  assert property (@(posedge clk) disable iff (rst)
      (ev_fcs_error | ev_runt | ev_oversize | ev_bad_preamble) |-> end_valid);

  a_start_when_closed :
  assert property (@(posedge clk) disable iff (rst) start_valid |-> !report_open_reg);

  a_end_when_open :
  assert property (@(posedge clk) disable iff (rst) end_valid |-> report_open_reg || start_valid);

endmodule

bind tm_axis_rx tm_axis_rx_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .init_done      (init_done),
    .cfg_max_len    (cfg_max_len),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tkeep   (s_axis_tkeep),
    .s_axis_tlast   (s_axis_tlast),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_data         (m_data),
    .m_keep         (m_keep),
    .m_sof          (m_sof),
    .m_eof          (m_eof),
    .m_status       (m_status),
    .start_valid    (start_valid),
    .end_valid      (end_valid),
    .ev_rx          (ev_rx),
    .ev_fcs_error   (ev_fcs_error),
    .ev_runt        (ev_runt),
    .ev_oversize    (ev_oversize),
    .ev_bad_preamble(ev_bad_preamble),
    .sof_beat       (s_axis_tuser[`TM_TUSER_SOF]),
    .frame_open     (open_reg),
    .discard        (discard_reg),
    .start_token    (token_now),
    .start_wait     (start_wait),
    .token_held     (token_reg),
    .owed_count     (owed_reg),
    .start_grant    (start_grant),
    .held_first     (held_valid_reg & held_reg[`TM_DATA_W+`TM_KEEP_W]),
    .next_first     (entry1_reg[`TM_DATA_W+`TM_KEEP_W]),
    .start_cancel   (start_cancel),
    .start_return   (start_return),
    .count_reg      (count_reg)
);
