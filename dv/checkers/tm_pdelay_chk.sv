// =============================================================================
// tm_pdelay_chk.sv : peer-delay stream, responder and serial-unit rules
// =============================================================================
`include "tm_defs.vh"

// -----------------------------------------------------------------------------
// Local stream and events
// -----------------------------------------------------------------------------
module tm_pdelay_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  m_loc_valid,
    input wire                  m_loc_ready,
    input wire [`TM_DATA_W-1:0] m_loc_data,
    input wire                  m_loc_sof,
    input wire                  m_loc_eof,
    input wire [           7:0] m_loc_tag,
    input wire                  m_loc_ts_req,
    input wire                  m_loc_edit,
    input wire                  resp_pending,
    input wire                  resp_abandon,
    input wire                  ev_busy,
    input wire                  ev_answered,
    input wire                  math_start,
    input wire                  math_busy
);

  reg armed;
  reg in_frame;
  initial begin
    armed = 1'b0;
    in_frame = 1'b0;
  end

  always @(posedge clk) begin
    armed <= armed || rst;
    if (rst) in_frame <= 1'b0;
    else if (m_loc_valid && m_loc_ready && m_loc_eof) in_frame <= 1'b0;
    else if (m_loc_valid && m_loc_ready && m_loc_sof) in_frame <= 1'b1;
  end

  ap_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (rst || !armed) in_frame |-> m_loc_valid && !m_loc_sof)
  else $error("tm_pdelay: local stream gap or restart inside a frame");

  // only an abandoned response may withdraw its untaken first beat
  ap_beat_held :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_loc_valid && !m_loc_ready && !(m_loc_sof && resp_abandon) |=> m_loc_valid &&
      $stable(m_loc_data) && $stable(m_loc_sof) && $stable(m_loc_eof))
  else $error("tm_pdelay: local beat withdrawn before it was taken");

  ap_sideband_stable :
  assert property (@(posedge clk) disable iff (rst || !armed)
      in_frame |-> $stable(m_loc_tag) && $stable(m_loc_ts_req) && $stable(m_loc_edit))
  else $error("tm_pdelay: tag or edit request changed inside a frame");

  ap_edit_without_report :
  assert property (@(posedge clk) disable iff (rst || !armed) m_loc_valid |-> !(m_loc_edit && m_loc_ts_req))
  else $error("tm_pdelay: one-step response asks for a report");

  ap_busy_only_when_pending :
  assert property (@(posedge clk) disable iff (rst || !armed) ev_busy |-> resp_pending)
  else $error("tm_pdelay: busy counted with no response outstanding");

  ap_answered_starts_pending :
  assert property (@(posedge clk) disable iff (rst || !armed) ev_answered |=> resp_pending)
  else $error("tm_pdelay: answered without a response outstanding");

  ap_math_start_idle :
  assert property (@(posedge clk) disable iff (rst || !armed) math_start |-> !math_busy)
  else $error("tm_pdelay: arithmetic started while busy");

endmodule

// -----------------------------------------------------------------------------
// Responder: one response outstanding
// -----------------------------------------------------------------------------
module tm_pdelay_resp_chk (
    input wire        clk,
    input wire        rst,
    input wire        accept,
    input wire [ 3:0] state_reg,
    input wire        tx_go,
    input wire        tx_ack,
    input wire        abandon,
    input wire        expire,
    input wire [19:0] wait_reg
);

  reg armed;
  initial armed = 1'b0;
  always @(posedge clk) armed <= armed || rst;

  ap_one_outstanding :
  assert property (@(posedge clk) disable iff (rst || !armed) accept |-> state_reg == 4'd0 || expire)
  else $error("tm_pdelay_resp: request accepted with a response outstanding");

  ap_go_held :
  assert property (@(posedge clk) disable iff (rst || !armed) tx_go && !tx_ack |=> tx_go || abandon)
  else $error("tm_pdelay_resp: frame request withdrawn before it was taken");

  ap_abandon_frees :
  assert property (@(posedge clk) disable iff (rst || !armed) abandon && !accept |=> state_reg == 4'd0)
  else $error("tm_pdelay_resp: abandoned response still outstanding");

  ap_expire_late :
  assert property (@(posedge clk) disable iff (rst || !armed) expire |-> wait_reg == 20'hFFFFF)
  else $error("tm_pdelay_resp: response abandoned before its time");

endmodule

// -----------------------------------------------------------------------------
// Serial divider and multiplier
// -----------------------------------------------------------------------------
module tm_pdelay_serial_chk #(
    parameter integer STEPS = 34
) (
    input wire clk,
    input wire rst,
    input wire start,
    input wire cancel,
    input wire busy_reg,
    input wire done
);

  reg       armed;
  reg [7:0] busy_cycles;
  initial begin
    armed = 1'b0;
    busy_cycles = 8'd0;
  end
  always @(posedge clk) begin
    armed <= armed || rst;
    if (rst || start) busy_cycles <= 8'd0;
    else if (busy_reg && busy_cycles != 8'hFF) busy_cycles <= busy_cycles + 8'd1;
  end

  ap_start_when_idle :
  assert property (@(posedge clk) disable iff (rst || !armed) start |-> !busy_reg)
  else $error("tm_pdelay: serial unit started while busy");

  ap_start_makes_busy :
  assert property (@(posedge clk) disable iff (rst || !armed) start |=> busy_reg)
  else $error("tm_pdelay: serial unit did not take its start");

  ap_done_ends_busy :
  assert property (@(posedge clk) disable iff (rst || !armed) done |-> !busy_reg && $past(busy_reg))
  else $error("tm_pdelay: done without a busy period");

  ap_busy_bounded :
  assert property (@(posedge clk) disable iff (rst || !armed) busy_cycles <= 2 * STEPS)
  else $error("tm_pdelay: serial unit busy longer than %0d steps", STEPS);

  ap_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (rst || !armed) $fell(busy_reg) |-> done || $past(cancel))
  else $error("tm_pdelay: serial unit went idle without done");

endmodule

bind tm_pdelay tm_pdelay_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .m_loc_valid (m_loc_valid),
    .m_loc_ready (m_loc_ready),
    .m_loc_data  (m_loc_data),
    .m_loc_sof   (m_loc_sof),
    .m_loc_eof   (m_loc_eof),
    .m_loc_tag   (m_loc_tag),
    .m_loc_ts_req(m_loc_ts_req),
    .m_loc_edit  (m_loc_edit),
    .resp_pending(resp_pending),
    .resp_abandon(resp_abandon),
    .ev_busy     (ev_busy),
    .ev_answered (ev_answered),
    .math_start  (math_start),
    .math_busy   (math_busy)
);

bind tm_pdelay_resp tm_pdelay_resp_chk u_chk (
    .clk      (clk),
    .rst      (rst),
    .accept   (accept),
    .state_reg(state_reg),
    .tx_go    (tx_go),
    .tx_ack   (tx_ack),
    .abandon  (abandon),
    .expire   (expire),
    .wait_reg (wait_reg)
);

bind tm_pdelay_div tm_pdelay_serial_chk #(
    .STEPS(34)
) u_chk (
    .clk     (clk),
    .rst     (rst),
    .start   (start),
    .cancel  (cancel),
    .busy_reg(busy_reg),
    .done    (done)
);

bind tm_pdelay_mul tm_pdelay_serial_chk #(
    .STEPS(32)
) u_chk (
    .clk     (clk),
    .rst     (rst),
    .start   (start),
    .cancel  (cancel),
    .busy_reg(busy_reg),
    .done    (done)
);
