// =============================================================================
// tm_sup_bench.v : supervision unit with the host multiplexer behind it
// =============================================================================
`include "tm_defs.vh"

module tm_sup_bench (
    input wire clk,
    input wire rst,

    input  wire        reg_wr_valid,
    input  wire [15:0] reg_wr_addr,
    input  wire [31:0] reg_wr_data,
    input  wire [ 3:0] reg_wr_strb,
    input  wire        reg_rd_valid,
    input  wire [15:0] reg_rd_addr,
    output wire        reg_rd_hit,
    output wire [31:0] reg_rd_data,

    input wire [ `TM_MODE_W-1:0] cfg_mode,
    input wire [           47:0] cfg_own_mac,
    input wire [`TM_CLASS_W-1:0] cfg_sup_class,
    input wire                   cfg_il_enable,
    input wire                   cfg_host_enable,

    input  wire sweep_start,
    output wire init_done,

    input wire [             1:0] rx_valid,
    input wire [2*`TM_DATA_W-1:0] rx_data,
    input wire [2*`TM_KEEP_W-1:0] rx_keep,
    input wire [             1:0] rx_sof,
    input wire [             1:0] rx_eof,
    input wire [2*`TM_STAT_W-1:0] rx_status,

    input wire        learn_valid,
    input wire [47:0] learn_mac,

    input  wire [`TM_DATA_W-1:0] s_host_tdata,
    input  wire [`TM_KEEP_W-1:0] s_host_tkeep,
    input  wire                  s_host_tlast,
    input  wire [ `TM_HTX_W-1:0] s_host_tuser,
    input  wire                  s_host_tvalid,
    output wire                  s_host_tready,

    output wire [`TM_DATA_W-1:0] m_tdata,
    output wire [`TM_KEEP_W-1:0] m_tkeep,
    output wire                  m_tlast,
    output wire [ `TM_HTX_W-1:0] m_tuser,
    output wire                  m_tvalid,
    input  wire                  m_tready,

    output wire [5:0] ev_count,
    output wire       ev_ring_break,
    output wire       ev_node_full
);

  wire [`TM_DATA_W-1:0] sup_tdata;
  wire [`TM_KEEP_W-1:0] sup_tkeep;
  wire                  sup_tlast;
  wire [ `TM_HTX_W-1:0] sup_tuser;
  wire                  sup_tvalid;
  wire                  sup_tready;

  tm_supervision u_sup (
      .clk          (clk),
      .rst          (rst),
      .reg_wr_valid (reg_wr_valid),
      .reg_wr_addr  (reg_wr_addr),
      .reg_wr_data  (reg_wr_data),
      .reg_wr_strb  (reg_wr_strb),
      .reg_rd_valid (reg_rd_valid),
      .reg_rd_addr  (reg_rd_addr),
      .reg_rd_hit   (reg_rd_hit),
      .reg_rd_data  (reg_rd_data),
      .cfg_mode     (cfg_mode),
      .cfg_own_mac  (cfg_own_mac),
      .cfg_sup_class(cfg_sup_class),
      .cfg_il_enable(cfg_il_enable),
      .sweep_start  (sweep_start),
      .init_done    (init_done),
      .rx_valid     (rx_valid),
      .rx_data      (rx_data),
      .rx_keep      (rx_keep),
      .rx_sof       (rx_sof),
      .rx_eof       (rx_eof),
      .rx_status    (rx_status),
      .learn_valid  (learn_valid),
      .learn_mac    (learn_mac),
      .m_sup_tdata  (sup_tdata),
      .m_sup_tkeep  (sup_tkeep),
      .m_sup_tlast  (sup_tlast),
      .m_sup_tuser  (sup_tuser),
      .m_sup_tvalid (sup_tvalid),
      .m_sup_tready (sup_tready),
      .ev_count     (ev_count),
      .ev_ring_break(ev_ring_break),
      .ev_node_full (ev_node_full)
  );

  tm_host_mux u_mux (
      .clk            (clk),
      .rst            (rst),
      .cfg_host_enable(cfg_host_enable),
      .s_host_tdata   (s_host_tdata),
      .s_host_tkeep   (s_host_tkeep),
      .s_host_tlast   (s_host_tlast),
      .s_host_tuser   (s_host_tuser),
      .s_host_tvalid  (s_host_tvalid),
      .s_host_tready  (s_host_tready),
      .s_sup_tdata    (sup_tdata),
      .s_sup_tkeep    (sup_tkeep),
      .s_sup_tlast    (sup_tlast),
      .s_sup_tuser    (sup_tuser),
      .s_sup_tvalid   (sup_tvalid),
      .s_sup_tready   (sup_tready),
      .m_tdata        (m_tdata),
      .m_tkeep        (m_tkeep),
      .m_tlast        (m_tlast),
      .m_tuser        (m_tuser),
      .m_tvalid       (m_tvalid),
      .m_tready       (m_tready)
  );

endmodule
