// =============================================================================
// tm_cover_pdelay.sv : peer-delay responder and initiator cover points
// =============================================================================

module tm_cover_pdelay (
    input wire       clk,
    input wire       rst,
    input wire       resp_ack,
    input wire [1:0] resp_kind,
    input wire       math_start,
    input wire       ex_two_step,
    input wire       math_restart,
    input wire       delay_load,
    input wire       ratio_load,
    input wire       delay_valid,
    input wire       nrr_valid,
    input wire       ev_lost,
    input wire       ev_double,
    input wire       ev_bound,
    input wire       ev_busy,
    input wire       ev_restart
);

  localparam [1:0] KIND_RESP_ONE = 2'd1;
  localparam [1:0] KIND_FOLLOW = 2'd3;

  // ---------------------------------------------------------------------------
  // Responder: a one-step response, or the follow-up of a two-step one
  // ---------------------------------------------------------------------------
  c_pd_resp_one_step :
  cover property (@(posedge clk) disable iff (rst) resp_ack && resp_kind == KIND_RESP_ONE);

  c_pd_resp_two_step :
  cover property (@(posedge clk) disable iff (rst) resp_ack && resp_kind == KIND_FOLLOW);

  // ---------------------------------------------------------------------------
  // Initiator: complete exchanges of either answer form
  // ---------------------------------------------------------------------------
  c_pd_init_one_step :
  cover property (@(posedge clk) disable iff (rst) math_start && !ex_two_step);

  c_pd_init_two_step :
  cover property (@(posedge clk) disable iff (rst) math_start && ex_two_step);

  // ---------------------------------------------------------------------------
  // Filters
  // ---------------------------------------------------------------------------
  c_pd_delay_filter_load :
  cover property (@(posedge clk) disable iff (rst) delay_load);

  c_pd_ratio_filter_load :
  cover property (@(posedge clk) disable iff (rst) ratio_load);

  // a restart with a filter running
  c_pd_filter_restart :
  cover property (@(posedge clk) disable iff (rst) math_restart && (delay_valid || nrr_valid));

  // ---------------------------------------------------------------------------
  // Fault counters
  // ---------------------------------------------------------------------------
  c_pd_lost :
  cover property (@(posedge clk) disable iff (rst) ev_lost);

  c_pd_double :
  cover property (@(posedge clk) disable iff (rst) ev_double);

  c_pd_bound :
  cover property (@(posedge clk) disable iff (rst) ev_bound);

  c_pd_busy :
  cover property (@(posedge clk) disable iff (rst) ev_busy);

  c_pd_restart :
  cover property (@(posedge clk) disable iff (rst) ev_restart);

endmodule

bind tm_pdelay tm_cover_pdelay u_cover (
    .clk         (clk),
    .rst         (rst),
    .resp_ack    (resp_ack),
    .resp_kind   (resp_kind),
    .math_start  (math_start),
    .ex_two_step (ex_two_step),
    .math_restart(math_restart),
    .delay_load  (u_math.delay_load),
    .ratio_load  (u_math.ratio_load),
    .delay_valid (delay_valid),
    .nrr_valid   (nrr_valid),
    .ev_lost     (ev_lost),
    .ev_double   (ev_double),
    .ev_bound    (ev_bound),
    .ev_busy     (ev_busy),
    .ev_restart  (ev_restart)
);
