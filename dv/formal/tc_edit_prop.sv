// =============================================================================
// tc_edit_prop.sv : constant delay and no own gap of the editor
// =============================================================================
`include "tm_defs.vh"

module tc_edit_prop (
    input wire clk,
    input wire rst,

    input wire [`TM_LAT_W-1:0] in_link_delay,
    input wire [`TM_LAT_W-1:0] in_asym,

    input wire                  s_valid,
    input wire [`TM_DATA_W-1:0] s_data,
    input wire [`TM_KEEP_W-1:0] s_keep,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [`TM_STAT_W-1:0] s_status,
    input wire [`TM_DESC_W-1:0] s_desc,
    input wire [ `TM_RAW_W-1:0] s_raw,

    input wire                      m_ready,
    input wire                      mac_ts_valid,
    input wire [     `TM_RAW_W-1:0] mac_ts_raw,
    input wire [`TM_TC_DELTA_W-1:0] tbl_rd_delta
);

  localparam D = 5;

  wire                  s_ready;
  wire                  m_valid;
  wire [`TM_DATA_W-1:0] m_data;
  wire [`TM_KEEP_W-1:0] m_keep;
  wire                  m_sof;
  wire                  m_eof;
  wire [`TM_STAT_W-1:0] m_status;
  wire [`TM_DESC_W-1:0] m_desc;

  tm_tc_edit dut (
      .clk           (clk),
      .rst           (rst),
      .in_link_delay (in_link_delay),
      .in_asym       (in_asym),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (s_data),
      .s_keep        (s_keep),
      .s_sof         (s_sof),
      .s_eof         (s_eof),
      .s_status      (s_status),
      .s_desc        (s_desc),
      .s_raw         (s_raw),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .m_keep        (m_keep),
      .m_sof         (m_sof),
      .m_eof         (m_eof),
      .m_status      (m_status),
      .m_desc        (m_desc),
      .mac_ts_valid  (mac_ts_valid),
      .mac_ts_raw    (mac_ts_raw),
      .tbl_fill_valid(),
      .tbl_fill_idx  (),
      .tbl_fill_delta(),
      .tbl_rd_valid  (),
      .tbl_rd_idx    (),
      .tbl_rd_delta  (tbl_rd_delta)
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, the MAC holds only a first beat
  // ---------------------------------------------------------------------------
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg)
      assume (rst);
      else assume (!rst);
    if (m_valid && !m_sof) assume (m_ready);
  end

  // ---------------------------------------------------------------------------
  // Reference line of D stages that moves whenever its last stage is free or
  // taken
  // ---------------------------------------------------------------------------
  reg [D-1:0] ref_valid_reg;
  reg [D-1:0] ref_sof_reg;
  reg [D-1:0] ref_eof_reg;
  reg [`TM_KEEP_W-1:0] ref_keep_reg[0:D-1];
  reg [`TM_STAT_W-1:0] ref_status_reg[0:D-1];
  reg [`TM_DESC_W-1:0] ref_desc_reg[0:D-1];

  wire ref_move = !ref_valid_reg[D-1] || m_ready;
  integer k;

  always @(posedge clk) begin
    if (rst) begin
      ref_valid_reg <= {D{1'b0}};
    end else if (ref_move) begin
      ref_valid_reg <= {ref_valid_reg[D-2:0], s_valid};
    end
    if (ref_move) begin
      ref_sof_reg       <= {ref_sof_reg[D-2:0], s_sof};
      ref_eof_reg       <= {ref_eof_reg[D-2:0], s_eof};
      ref_keep_reg[0]   <= s_keep;
      ref_status_reg[0] <= s_status;
      ref_desc_reg[0]   <= s_desc;
      for (k = 1; k < D; k = k + 1) begin
        ref_keep_reg[k]   <= ref_keep_reg[k-1];
        ref_status_reg[k] <= ref_status_reg[k-1];
        ref_desc_reg[k]   <= ref_desc_reg[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties: every beat leaves D moves after it entered, so the output has
  // a gap inside a frame only where the input had one; the input is held only
  // while the MAC holds a first beat
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (started_reg && !rst) begin
      assert (s_ready == ref_move);
      assert (s_ready || (m_valid && m_sof));
      assert (m_valid == ref_valid_reg[D-1]);
      if (m_valid) begin
        assert (m_sof == ref_sof_reg[D-1]);
        assert (m_eof == ref_eof_reg[D-1]);
        assert (m_keep == ref_keep_reg[D-1]);
        assert (m_status == ref_status_reg[D-1]);
      end

      // induction strengthening: the line stages
      assert (dut.line_valid_reg == ref_valid_reg);
      for (k = 0; k < D; k = k + 1)
      if (ref_valid_reg[k]) begin
        assert (dut.line_sof_reg[k] == ref_sof_reg[k]);
        assert (dut.line_eof_reg[k] == ref_eof_reg[k]);
        assert (dut.line_keep_reg[k] == ref_keep_reg[k]);
        assert (dut.line_status_reg[k] == ref_status_reg[k]);
      end
    end
  end

endmodule
