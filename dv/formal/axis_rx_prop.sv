// =============================================================================
// axis_rx_prop.sv : AXI4-Stream slave handshake of tm_axis_rx
// =============================================================================
`include "tm_defs.vh"

module axis_rx_prop (
    input wire clk,
    input wire rst,

    input wire                  cfg_enable,
    input wire                  init_done,
    input wire                  sweep_start,
    input wire [ `TM_LEN_W-1:0] cfg_max_len,
    input wire [`TM_DATA_W-1:0] s_axis_tdata,
    input wire [`TM_KEEP_W-1:0] s_axis_tkeep,
    input wire                  s_axis_tlast,
    input wire [ `TM_HTX_W-1:0] s_axis_tuser,
    input wire                  s_axis_tvalid,
    input wire                  m_ready,
    input wire                  start_grant
);

  localparam BEAT_W = `TM_DATA_W + `TM_KEEP_W + 2 + `TM_STAT_W;

  wire                  s_axis_tready;
  wire                  m_valid;
  wire [`TM_DATA_W-1:0] m_data;
  wire [`TM_KEEP_W-1:0] m_keep;
  wire                  m_sof;
  wire                  m_eof;
  wire [`TM_STAT_W-1:0] m_status;
  wire                  start_valid;
  wire [ `TM_HTX_W-1:0] start_side;
  wire                  end_valid;
  wire [`TM_STAT_W-1:0] end_status;
  wire [ `TM_LEN_W-1:0] end_len;
  wire                  ev_rx;
  wire                  ev_fcs_error;
  wire                  ev_runt;
  wire                  ev_oversize;
  wire                  ev_bad_preamble;
  wire                  start_wait;
  wire                  start_cancel;
  wire                  start_return;

  tm_axis_rx dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_enable     (cfg_enable),
      .init_done      (init_done),
      .sweep_start    (sweep_start),
      .cfg_max_len    (cfg_max_len),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .m_valid        (m_valid),
      .m_ready        (m_ready),
      .m_data         (m_data),
      .m_keep         (m_keep),
      .m_sof          (m_sof),
      .m_eof          (m_eof),
      .m_status       (m_status),
      .start_valid    (start_valid),
      .start_side     (start_side),
      .end_valid      (end_valid),
      .end_status     (end_status),
      .end_len        (end_len),
      .ev_rx          (ev_rx),
      .ev_fcs_error   (ev_fcs_error),
      .ev_runt        (ev_runt),
      .ev_oversize    (ev_oversize),
      .ev_bad_preamble(ev_bad_preamble),
      .start_wait     (start_wait),
      .start_grant    (start_grant),
      .start_cancel   (start_cancel),
      .start_return   (start_return)
  );

  // ---------------------------------------------------------------------------
  // Reset from the first cycle
  // ---------------------------------------------------------------------------
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (rst);

  // init_done is cleared by reset and falls otherwise only in the cycle
  // after a sweep start, as the top's sweep guard makes it
  reg rst_reg = 1'b1;
  reg init_reg = 1'b0;
  reg sweep_reg = 1'b0;
  always @(posedge clk) begin
    rst_reg   <= rst;
    init_reg  <= init_done;
    sweep_reg <= sweep_start;
  end
  always @(*) begin
    if (rst_reg) assume (!init_done);
    else if (init_reg && !sweep_reg) assume (init_done);
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  wire [BEAT_W-1:0] beat = {m_status, m_eof, m_sof, m_keep, m_data};
  reg               held_reg = 1'b0;
  reg  [BEAT_W-1:0] beat_reg;

  // MAX_LEN of the previous cycle, and the frame limit of a value
  reg  [`TM_LEN_W-1:0] max_len_reg;
  wire                 moved = cfg_max_len != max_len_reg;

  function [`TM_LEN_W-1:0] limit_of(input [`TM_LEN_W-1:0] value);
    limit_of = (value < 4) ? {`TM_LEN_W{1'b0}} : value - 4;
  endfunction

  function [`TM_LEN_W-1:0] smaller(input [`TM_LEN_W-1:0] a, input [`TM_LEN_W-1:0] b);
    smaller = (a < b) ? a : b;
  endfunction

  // a request or grant whose first beat is no longer offered to a ready
  // port, or that sees a MAX_LEN write before its first beat is taken
  wire first_there = init_done && cfg_enable && !sweep_start && s_axis_tvalid && s_axis_tuser[`TM_TUSER_SOF];
  wire first_taken = s_axis_tvalid && s_axis_tready && s_axis_tuser[`TM_TUSER_SOF];
  wire claim = start_wait || dut.token_reg;
  wire gone = claim && !first_taken && (!first_there || moved);
  wire delivered = dut.token_reg || (start_grant && !dut.owing);
  reg  gone_reg = 1'b0;
  reg  delivered_reg = 1'b0;

  // MAX_LEN unmoved since the claim of the previous cycle began
  reg  claim_reg = 1'b0;
  reg  steady_reg = 1'b0;

  // smallest frame limit since the first beat of a frame that owes its grant
  reg  [`TM_LEN_W-1:0] owed_bound_reg;

  always @(posedge clk) begin
    held_reg      <= !rst && m_valid && !m_ready;
    beat_reg      <= beat;
    gone_reg      <= !rst && gone;
    delivered_reg <= delivered;
    max_len_reg   <= cfg_max_len;
    claim_reg     <= !rst && claim;
    steady_reg    <= !rst && claim && !moved && (claim_reg ? steady_reg : 1'b1);
    if (first_taken && !delivered)
      owed_bound_reg <= smaller(limit_of(max_len_reg), limit_of(cfg_max_len));
    else if (dut.owe_left)
      owed_bound_reg <= smaller(owed_bound_reg, limit_of(cfg_max_len));
  end

  // ---------------------------------------------------------------------------
  // Buffer side
  // ---------------------------------------------------------------------------
  // The buffer holds one grant at most, gives none while it holds one, and
  // takes a first beat only with the grant it holds.
  localparam SOF_BIT = `TM_DATA_W + `TM_KEEP_W;

  reg  [2:0] grants_standing_reg = 3'd0;
  wire [2:0] grants_spent = {2'd0, m_valid && m_ready && m_sof} + {2'd0, start_return};
  wire [1:0] first_beats = {1'b0, dut.held_valid_reg && dut.held_reg[SOF_BIT]} +
                           {1'b0, m_valid && m_sof} +
                           {1'b0, dut.count_reg == 2'd2 && dut.entry1_reg[SOF_BIT]};

  always @(posedge clk) begin
    if (rst) grants_standing_reg <= 3'd0;
    else grants_standing_reg <= grants_standing_reg + {2'd0, start_grant} - grants_spent;
  end
  always @(*) begin
    if (!rst) assume (grants_spent <= grants_standing_reg);
    if (!rst && start_grant) assume (grants_standing_reg == 3'd0);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    // no beat accepted from the first edge of a reset or before the buffer
    // is initialized
    if (started_reg && rst_reg) assert (!s_axis_tready);
    if (started_reg && !init_done) assert (!s_axis_tready);

    // internal valid held until ready, payload stable
    if (held_reg && !rst) assert (m_valid && beat == beat_reg);

    // A withdrawn first beat is cancelled in the next cycle, with a return
    // exactly when a grant had reached it, and leaves no request or grant.
    // A request never stands beside an owed grant.
    if (started_reg && !rst && !rst_reg) begin
      assert (start_cancel == gone_reg);
      if (gone_reg) assert (start_return == delivered_reg && !start_wait && !dut.token_reg);
      assert (!start_return || start_cancel);
      assert (!(claim && dut.owing));
    end

    // A claim lasts only while MAX_LEN stands still, so a first beat taken
    // with its grant has the value its precharge was sized with. A frame
    // that owes its grant never has a limit above any value written since
    // the cycle before its first beat.
    if (started_reg && !rst && !rst_reg) begin
      assert (dut.max_len_last_reg == max_len_reg && dut.limit_reg == limit_of(max_len_reg));
      if (claim && claim_reg) assert (steady_reg);
      if (dut.owing) assert (dut.frame_limit_reg <= owed_bound_reg);
    end

    // Every frame that owes its grant keeps its first beat in the adapter
    // until the grant, so at most three are owed and the count never wraps.
    // The buffer's grant belongs to a stored first beat, the held grant or
    // the return under way.
    if (started_reg && !rst) begin
      assert (dut.count_reg <= 2'd2);
      assert (grants_standing_reg <= 3'd1);
      assert ({1'b0, first_beats} + {2'd0, dut.token_reg} + {2'd0, start_return} ==
              {1'b0, dut.owed_reg} + grants_standing_reg);
      assert (dut.owed_reg <= first_beats);
      if (dut.owed_reg == 2'd3 && first_taken && !delivered) assert (start_grant);
    end
  end

endmodule
