// =============================================================================
// tm_pdelay.v : peer-delay responder and initiator of one ring port
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay #(
    parameter [15:0] PORT_NUMBER = 16'd1
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  cfg_resp_enable,
    input  wire                  cfg_init_enable,
    input  wire                  cfg_resp_one_step,
    input  wire [           3:0] cfg_avg_depth,
    input  wire [          31:0] cfg_interval,
    input  wire [          31:0] cfg_max_delay,
    input  wire [          31:0] cfg_min_delay,
    input  wire [           7:0] cfg_loss_limit,
    input  wire [          63:0] cfg_clock_id,
    input  wire [           7:0] cfg_domain,
    input  wire [           3:0] cfg_sdo_id,
    input  wire [           7:0] cfg_log_interval,
    input  wire [          47:0] cfg_own_mac,
    input  wire                  cfg_restart,
    // receive snoop
    input  wire                  s_valid,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_TIME_W-1:0] s_ts,
    input  wire [ `TM_RAW_W-1:0] s_raw,
    // local frames
    output wire                  m_loc_valid,
    input  wire                  m_loc_ready,
    output wire [`TM_DATA_W-1:0] m_loc_data,
    output wire [`TM_KEEP_W-1:0] m_loc_keep,
    output wire                  m_loc_sof,
    output wire                  m_loc_eof,
    output wire [           7:0] m_loc_tag,
    output wire                  m_loc_ts_req,
    output wire                  m_loc_edit,
    // egress report
    input  wire                  ts_valid,
    input  wire [           7:0] ts_tag,
    input  wire [`TM_TIME_W-1:0] ts_time,
    input  wire [ `TM_RAW_W-1:0] ts_raw,
    // results
    output wire [          31:0] link_delay,
    output wire [          31:0] nrr,
    output wire                  delay_valid,
    output wire                  nrr_valid,
    output wire                  resp_pending,
    output wire                  ev_lost,
    output wire                  ev_double,
    output wire                  ev_bound,
    output wire                  ev_busy,
    output wire                  ev_restart,
    output wire                  ev_answered
);

  // ---------------------------------------------------------------------------
  // Receive capture
  // ---------------------------------------------------------------------------
  wire                 rx_valid;
  wire [          3:0] rx_type;
  wire [          3:0] rx_sdo;
  wire [          7:0] rx_domain;
  wire                 rx_two_step;
  wire [         63:0] rx_corr;
  wire [         79:0] rx_source;
  wire [         15:0] rx_seq;
  wire [         47:0] rx_stamp_sec;
  wire [         31:0] rx_stamp_ns;
  wire [         79:0] rx_requester;
  wire [         79:0] rx_time;
  wire [`TM_RAW_W-1:0] rx_raw;

  tm_pdelay_rx u_rx (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (s_valid),
      .s_data      (s_data),
      .s_keep      (s_keep),
      .s_sof       (s_sof),
      .s_eof       (s_eof),
      .s_status    (s_status),
      .s_ts        (s_ts),
      .s_raw       (s_raw),
      .rx_valid    (rx_valid),
      .rx_type     (rx_type),
      .rx_sdo      (rx_sdo),
      .rx_domain   (rx_domain),
      .rx_two_step (rx_two_step),
      .rx_corr     (rx_corr),
      .rx_source   (rx_source),
      .rx_seq      (rx_seq),
      .rx_stamp_sec(rx_stamp_sec),
      .rx_stamp_ns (rx_stamp_ns),
      .rx_requester(rx_requester),
      .rx_time     (rx_time),
      .rx_raw      (rx_raw)
  );

  // ---------------------------------------------------------------------------
  // Responder
  // ---------------------------------------------------------------------------
  wire        resp_go;
  wire [ 1:0] resp_kind;
  wire [ 3:0] resp_sdo;
  wire [ 7:0] resp_domain;
  wire [15:0] resp_seq;
  wire [63:0] resp_corr;
  wire [47:0] resp_sec;
  wire [31:0] resp_ns;
  wire [79:0] resp_requester;
  wire        resp_ack;
  wire        resp_sent;
  wire        resp_abandon;

  tm_pdelay_resp u_resp (
      .clk         (clk),
      .rst         (rst),
      .cfg_enable  (cfg_resp_enable),
      .cfg_one_step(cfg_resp_one_step),
      .rx_valid    (rx_valid),
      .rx_type     (rx_type),
      .rx_sdo      (rx_sdo),
      .rx_domain   (rx_domain),
      .rx_corr     (rx_corr),
      .rx_source   (rx_source),
      .rx_seq      (rx_seq),
      .rx_ingress  (rx_time),
      .rx_raw      (rx_raw),
      .ts_valid    (ts_valid),
      .ts_tag      (ts_tag),
      .ts_raw      (ts_raw),
      .tx_go       (resp_go),
      .tx_kind     (resp_kind),
      .tx_sdo      (resp_sdo),
      .tx_domain   (resp_domain),
      .tx_seq      (resp_seq),
      .tx_corr     (resp_corr),
      .tx_sec      (resp_sec),
      .tx_ns       (resp_ns),
      .tx_requester(resp_requester),
      .tx_ack      (resp_ack),
      .tx_sent     (resp_sent),
      .tx_abandon  (resp_abandon),
      .pending     (resp_pending),
      .ev_busy     (ev_busy),
      .ev_answered (ev_answered)
  );

  // ---------------------------------------------------------------------------
  // Initiator
  // ---------------------------------------------------------------------------
  wire        init_go;
  wire [15:0] init_seq;
  wire        init_ack;
  wire        math_busy;
  wire        math_start;
  wire        math_enter;
  wire        math_discard;
  wire        math_restart;
  wire        ex_two_step;
  wire [63:0] ex_t1;
  wire [63:0] ex_t4;
  wire [63:0] ex_resp_corr;
  wire [63:0] ex_follow_corr;
  wire [47:0] ex_t2_sec;
  wire [31:0] ex_t2_ns;
  wire [47:0] ex_t3_sec;
  wire [31:0] ex_t3_ns;

  tm_pdelay_init #(
      .PORT_NUMBER(PORT_NUMBER)
  ) u_init (
      .clk           (clk),
      .rst           (rst),
      .cfg_enable    (cfg_init_enable),
      .cfg_interval  (cfg_interval),
      .cfg_loss_limit(cfg_loss_limit),
      .cfg_clock_id  (cfg_clock_id),
      .cfg_restart   (cfg_restart),
      .rx_valid      (rx_valid),
      .rx_type       (rx_type),
      .rx_two_step   (rx_two_step),
      .rx_corr       (rx_corr),
      .rx_seq        (rx_seq),
      .rx_stamp_sec  (rx_stamp_sec),
      .rx_stamp_ns   (rx_stamp_ns),
      .rx_requester  (rx_requester),
      .rx_raw        (rx_raw),
      .ts_valid      (ts_valid),
      .ts_tag        (ts_tag),
      .ts_raw        (ts_raw),
      .tx_go         (init_go),
      .tx_seq        (init_seq),
      .tx_ack        (init_ack),
      .math_busy     (math_busy),
      .math_start    (math_start),
      .math_enter    (math_enter),
      .math_discard  (math_discard),
      .math_restart  (math_restart),
      .ex_two_step   (ex_two_step),
      .ex_t1         (ex_t1),
      .ex_t4         (ex_t4),
      .ex_resp_corr  (ex_resp_corr),
      .ex_follow_corr(ex_follow_corr),
      .ex_t2_sec     (ex_t2_sec),
      .ex_t2_ns      (ex_t2_ns),
      .ex_t3_sec     (ex_t3_sec),
      .ex_t3_ns      (ex_t3_ns),
      .ev_lost       (ev_lost),
      .ev_double     (ev_double),
      .ev_restart    (ev_restart)
  );

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  tm_pdelay_math u_math (
      .clk           (clk),
      .rst           (rst),
      .cfg_avg_depth (cfg_avg_depth),
      .cfg_max_delay (cfg_max_delay),
      .cfg_min_delay (cfg_min_delay),
      .start         (math_start),
      .enter         (math_enter),
      .discard       (math_discard),
      .restart       (math_restart),
      .in_two_step   (ex_two_step),
      .in_t1         (ex_t1),
      .in_t4         (ex_t4),
      .in_resp_corr  (ex_resp_corr),
      .in_follow_corr(ex_follow_corr),
      .in_t2_sec     (ex_t2_sec),
      .in_t2_ns      (ex_t2_ns),
      .in_t3_sec     (ex_t3_sec),
      .in_t3_ns      (ex_t3_ns),
      .busy          (math_busy),
      .link_delay    (link_delay),
      .nrr           (nrr),
      .delay_valid   (delay_valid),
      .nrr_valid     (nrr_valid),
      .ev_bound      (ev_bound)
  );

  // ---------------------------------------------------------------------------
  // Frame builder
  // ---------------------------------------------------------------------------
  tm_pdelay_tx #(
      .PORT_NUMBER(PORT_NUMBER)
  ) u_tx (
      .clk             (clk),
      .rst             (rst),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_clock_id    (cfg_clock_id),
      .cfg_domain      (cfg_domain),
      .cfg_sdo_id      (cfg_sdo_id),
      .cfg_log_interval(cfg_log_interval),
      .resp_go         (resp_go),
      .resp_kind       (resp_kind),
      .resp_sdo        (resp_sdo),
      .resp_domain     (resp_domain),
      .resp_seq        (resp_seq),
      .resp_corr       (resp_corr),
      .resp_sec        (resp_sec),
      .resp_ns         (resp_ns),
      .resp_requester  (resp_requester),
      .resp_ack        (resp_ack),
      .resp_sent       (resp_sent),
      .resp_abandon    (resp_abandon),
      .init_go         (init_go),
      .init_seq        (init_seq),
      .init_ack        (init_ack),
      .m_loc_valid     (m_loc_valid),
      .m_loc_ready     (m_loc_ready),
      .m_loc_data      (m_loc_data),
      .m_loc_keep      (m_loc_keep),
      .m_loc_sof       (m_loc_sof),
      .m_loc_eof       (m_loc_eof),
      .m_loc_tag       (m_loc_tag),
      .m_loc_ts_req    (m_loc_ts_req),
      .m_loc_edit      (m_loc_edit)
  );

endmodule
