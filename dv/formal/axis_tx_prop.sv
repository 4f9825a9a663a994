// =============================================================================
// axis_tx_prop.sv : AXI4-Stream master handshake of tm_axis_tx
// =============================================================================
`include "tm_defs.vh"

module axis_tx_prop #(
    parameter HOST = 1
) (
    input wire clk,
    input wire rst,

    input wire                  sweep_start,
    input wire                  init_done,
    input wire                  s_valid,
    input wire [`TM_DATA_W-1:0] s_data,
    input wire [`TM_KEEP_W-1:0] s_keep,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [`TM_STAT_W-1:0] s_status,
    input wire [`TM_DESC_W-1:0] s_desc,
    input wire [`TM_TIME_W-1:0] s_ts,
    input wire                  m_axis_tready
);

  localparam USER_W = HOST ? `TM_HRX_W : `TM_IL_TUSER_W;
  localparam BEAT_W = `TM_DATA_W + `TM_KEEP_W + 1 + USER_W;

  wire                  s_ready;
  wire [`TM_DATA_W-1:0] m_axis_tdata;
  wire [`TM_KEEP_W-1:0] m_axis_tkeep;
  wire                  m_axis_tlast;
  wire [    USER_W-1:0] m_axis_tuser;
  wire                  m_axis_tvalid;
  wire                  ev_tx;
  wire [`TM_NCLASS-1:0] ev_drop;

  tm_axis_tx #(
      .HOST(HOST)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .sweep_start  (sweep_start),
      .init_done    (init_done),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_data       (s_data),
      .s_keep       (s_keep),
      .s_sof        (s_sof),
      .s_eof        (s_eof),
      .s_status     (s_status),
      .s_desc       (s_desc),
      .s_ts         (s_ts),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .ev_tx        (ev_tx),
      .ev_drop      (ev_drop)
  );

  // ---------------------------------------------------------------------------
  // Reset from the first cycle
  // ---------------------------------------------------------------------------
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (rst);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  wire [BEAT_W-1:0] beat = {m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata};
  reg               held_reg = 1'b0;
  reg  [BEAT_W-1:0] beat_reg;
  reg               rst_reg = 1'b0;
  reg               sweep_reg = 1'b0;

  always @(posedge clk) begin
    held_reg  <= !rst && m_axis_tvalid && !m_axis_tready;
    beat_reg  <= beat;
    rst_reg   <= rst;
    sweep_reg <= !rst && (sweep_start || (sweep_reg && !init_done));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    // valid held until ready, payload stable
    if (held_reg && !rst) assert (m_axis_tvalid && beat == beat_reg);

    // nothing offered or accepted from the first edge of a reset
    if (rst_reg) assert (!m_axis_tvalid);
    if (rst_reg) assert (!s_ready);

    // from the cycle after a mode write until init_done, no new first beat
    if (sweep_reg && m_axis_tvalid && m_axis_tuser[`TM_TUSER_SOF]) assert (held_reg);

    // induction strengthening
    if (started_reg) assert (dut.sweep_reg == sweep_reg && dut.held_reg == held_reg);
    if (started_reg) assert (!(dut.held_reg && dut.drop_reg));
  end

endmodule
