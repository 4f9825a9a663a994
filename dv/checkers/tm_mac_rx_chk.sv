// =============================================================================
// tm_mac_rx_chk.sv : receive stream rules
// =============================================================================
`include "tm_defs.vh"

module tm_mac_rx_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  m_valid,
    input wire [           3:0] m_keep,
    input wire                  m_sof,
    input wire                  m_eof,
    input wire [`TM_STAT_W-1:0] m_status,
    input wire [`TM_TIME_W-1:0] m_ts,
    input wire                  ev_frame
);

  reg in_frame;
  reg armed;
  initial begin
    in_frame = 1'b0;
    armed = 1'b0;
  end

  always @(posedge clk) begin
    armed <= armed || rst;
    if (rst) in_frame <= 1'b0;
    else if (m_valid && m_eof) in_frame <= 1'b0;
    else if (m_valid && m_sof) in_frame <= 1'b1;
  end

  // no gap from sof to eof
  ap_no_gap :
  assert property (@(posedge clk) disable iff (rst || !armed) in_frame |-> m_valid)
  else $error("tm_mac_rx: gap inside a frame");

  ap_sof_outside :
  assert property (@(posedge clk) disable iff (rst || !armed) m_valid && in_frame |-> !m_sof)
  else $error("tm_mac_rx: sof inside an open frame");

  ap_beat_in_frame :
  assert property (@(posedge clk) disable iff (rst || !armed) m_valid && !in_frame |-> m_sof)
  else $error("tm_mac_rx: beat outside a frame");

  ap_keep_full :
  assert property (@(posedge clk) disable iff (rst || !armed) m_valid && !m_eof |-> m_keep == 4'b1111)
  else $error("tm_mac_rx: partial keep before the last beat");

  ap_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_valid && m_eof |-> m_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("tm_mac_rx: keep %b not contiguous from lane 0", m_keep);

  ap_status_last :
  assert property (@(posedge clk) disable iff (rst || !armed) !(m_valid && m_eof) |-> m_status == 0)
  else $error("tm_mac_rx: status outside the last beat");

  ap_frame_event :
  assert property (@(posedge clk) disable iff (rst || !armed) ev_frame == (m_valid && m_eof))
  else $error("tm_mac_rx: ev_frame not with the last beat");

  ap_ts_held :
  assert property (@(posedge clk) disable iff (rst || !armed) in_frame && !m_sof |-> $stable(m_ts))
  else $error("tm_mac_rx: timestamp changed inside a frame");

endmodule

bind tm_mac_rx tm_mac_rx_chk u_chk (
    .clk     (clk),
    .rst     (rst),
    .m_valid (m_valid),
    .m_keep  (m_keep),
    .m_sof   (m_sof),
    .m_eof   (m_eof),
    .m_status(m_status),
    .m_ts    (m_ts),
    .ev_frame(ev_frame)
);
