// =============================================================================
// tm_supervision.v : supervision frames and the node table
// =============================================================================
`include "tm_defs.vh"

module tm_supervision (
    input wire clk,
    input wire rst,

    // unit register bus
    input  wire        reg_wr_valid,
    input  wire [15:0] reg_wr_addr,
    input  wire [31:0] reg_wr_data,
    input  wire [ 3:0] reg_wr_strb,
    input  wire        reg_rd_valid,
    input  wire [15:0] reg_rd_addr,
    output wire        reg_rd_hit,
    output wire [31:0] reg_rd_data,

    // configuration from the common registers
    input wire [ `TM_MODE_W-1:0] cfg_mode,
    input wire [           47:0] cfg_own_mac,
    input wire [`TM_CLASS_W-1:0] cfg_sup_class,
    input wire                   cfg_il_enable,

    // table sweep
    input  wire sweep_start,
    output wire init_done,

    // receive streams, ring A at index 0
    input wire [             1:0] rx_valid,
    input wire [2*`TM_DATA_W-1:0] rx_data,
    input wire [2*`TM_KEEP_W-1:0] rx_keep,
    input wire [             1:0] rx_sof,
    input wire [             1:0] rx_eof,
    input wire [2*`TM_STAT_W-1:0] rx_status,

    // learn offers
    input wire        learn_valid,
    input wire [47:0] learn_mac,

    // supervision frames
    output wire [`TM_DATA_W-1:0] m_sup_tdata,
    output wire [`TM_KEEP_W-1:0] m_sup_tkeep,
    output wire                  m_sup_tlast,
    output wire [ `TM_HTX_W-1:0] m_sup_tuser,
    output wire                  m_sup_tvalid,
    input  wire                  m_sup_tready,

    // events
    output wire [5:0] ev_count,
    output wire       ev_ring_break,
    output wire       ev_node_full
);

  // ===========================================================================
  // Registers and time base
  // ===========================================================================
  wire        cfg_tx_enable;
  wire        cfg_table_enable;
  wire        cfg_proxy_enable;
  wire [ 7:0] cfg_dest_byte;
  wire [31:0] cfg_interval;
  wire [14:0] cfg_forget;
  wire [14:0] cfg_break;
  wire [15:0] now;
  wire        sweep_tick;
  wire        host_read;
  wire [ 7:0] host_index;
  wire        node_latched;
  wire        node_valid;
  wire        node_proxy;
  wire        node_one_path;
  wire [47:0] node_mac;
  wire [15:0] node_seen_a;
  wire [15:0] node_seen_b;
  wire [ 8:0] node_count;
  wire        own_one_path;
  wire [15:0] seq;

  tm_sup_regs u_regs (
      .clk             (clk),
      .rst             (rst),
      .reg_wr_valid    (reg_wr_valid),
      .reg_wr_addr     (reg_wr_addr),
      .reg_wr_data     (reg_wr_data),
      .reg_wr_strb     (reg_wr_strb),
      .reg_rd_valid    (reg_rd_valid),
      .reg_rd_addr     (reg_rd_addr),
      .reg_rd_hit      (reg_rd_hit),
      .reg_rd_data     (reg_rd_data),
      .cfg_tx_enable   (cfg_tx_enable),
      .cfg_table_enable(cfg_table_enable),
      .cfg_proxy_enable(cfg_proxy_enable),
      .cfg_dest_byte   (cfg_dest_byte),
      .cfg_interval    (cfg_interval),
      .cfg_forget      (cfg_forget),
      .cfg_break       (cfg_break),
      .now             (now),
      .sweep_tick      (sweep_tick),
      .host_read       (host_read),
      .host_index      (host_index),
      .node_latched    (node_latched),
      .node_valid      (node_valid),
      .node_proxy      (node_proxy),
      .node_one_path   (node_one_path),
      .node_mac        (node_mac),
      .node_seen_a     (node_seen_a),
      .node_seen_b     (node_seen_b),
      .node_count      (node_count),
      .own_one_path    (own_one_path),
      .seq             (seq)
  );

  // ===========================================================================
  // Receive snoops
  // ===========================================================================
  wire [ 1:0] rx_take;
  wire [ 1:0] rx_own;
  wire [ 1:0] rx_malformed;
  wire [47:0] rx_mac        [0:1];

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_rx
      tm_sup_rx u_rx (
          .clk         (clk),
          .rst         (rst),
          .cfg_own_mac (cfg_own_mac),
          .s_valid     (rx_valid[p]),
          .s_data      (rx_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .s_keep      (rx_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .s_sof       (rx_sof[p]),
          .s_eof       (rx_eof[p]),
          .s_status    (rx_status[p*`TM_STAT_W+:`TM_STAT_W]),
          .rx_take     (rx_take[p]),
          .rx_own      (rx_own[p]),
          .rx_malformed(rx_malformed[p]),
          .rx_mac      (rx_mac[p])
      );
    end
  endgenerate

  // ===========================================================================
  // Node table
  // ===========================================================================
  wire        walk_req;
  wire [ 7:0] walk_index;
  wire        walk_done;
  wire [ 7:0] walk_done_index;
  wire        walk_proxy;
  wire [47:0] walk_mac;
  wire        ev_learn_drop;

  tm_sup_table u_table (
      .clk             (clk),
      .rst             (rst),
      .sweep_start     (sweep_start),
      .cfg_mode        (cfg_mode),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_il_enable   (cfg_il_enable),
      .cfg_tx_enable   (cfg_tx_enable),
      .cfg_table_enable(cfg_table_enable),
      .cfg_forget      (cfg_forget),
      .cfg_break       (cfg_break),
      .now             (now),
      .sweep_tick      (sweep_tick),
      .rx_a_take       (rx_take[0]),
      .rx_a_own        (rx_own[0]),
      .rx_a_mac        (rx_mac[0]),
      .rx_b_take       (rx_take[1]),
      .rx_b_own        (rx_own[1]),
      .rx_b_mac        (rx_mac[1]),
      .learn_valid     (learn_valid),
      .learn_mac       (learn_mac),
      .host_read       (host_read),
      .host_index      (host_index),
      .node_latched    (node_latched),
      .node_valid      (node_valid),
      .node_proxy      (node_proxy),
      .node_one_path   (node_one_path),
      .node_mac        (node_mac),
      .node_seen_a     (node_seen_a),
      .node_seen_b     (node_seen_b),
      .walk_req        (walk_req),
      .walk_index      (walk_index),
      .walk_done       (walk_done),
      .walk_done_index (walk_done_index),
      .walk_proxy      (walk_proxy),
      .walk_mac        (walk_mac),
      .init_done       (init_done),
      .node_count      (node_count),
      .own_one_path    (own_one_path),
      .ev_node_full    (ev_node_full),
      .ev_learn_drop   (ev_learn_drop),
      .ev_ring_break   (ev_ring_break)
  );

  // ===========================================================================
  // Transmit
  // ===========================================================================
  wire ev_tx;

  tm_sup_tx u_tx (
      .clk             (clk),
      .rst             (rst),
      .cfg_tx_enable   (cfg_tx_enable),
      .cfg_proxy_enable(cfg_proxy_enable),
      .cfg_mode        (cfg_mode),
      .cfg_dest_byte   (cfg_dest_byte),
      .cfg_interval    (cfg_interval),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_sup_class   (cfg_sup_class),
      .flush           (sweep_start),
      .walk_req        (walk_req),
      .walk_index      (walk_index),
      .walk_done       (walk_done),
      .walk_done_index (walk_done_index),
      .walk_proxy      (walk_proxy),
      .walk_mac        (walk_mac),
      .m_sup_tdata     (m_sup_tdata),
      .m_sup_tkeep     (m_sup_tkeep),
      .m_sup_tlast     (m_sup_tlast),
      .m_sup_tuser     (m_sup_tuser),
      .m_sup_tvalid    (m_sup_tvalid),
      .m_sup_tready    (m_sup_tready),
      .seq             (seq),
      .ev_tx           (ev_tx)
  );

  // ===========================================================================
  // Counter events
  // ===========================================================================
  // A and B can end a frame in the same cycle, so each pair is spread over
  // successive cycles, one count a pulse.
  wire ev_rx;
  wire ev_malformed;

  tm_sup_pulse #(
      .ADD_W    (2),
      .PENDING_W(3)
  ) u_rx_count (
      .clk  (clk),
      .rst  (rst),
      .add  ({1'b0, rx_take[0]} + {1'b0, rx_take[1]}),
      .pulse(ev_rx)
  );

  tm_sup_pulse #(
      .ADD_W    (2),
      .PENDING_W(3)
  ) u_malformed_count (
      .clk  (clk),
      .rst  (rst),
      .add  ({1'b0, rx_malformed[0]} + {1'b0, rx_malformed[1]}),
      .pulse(ev_malformed)
  );

  assign ev_count = {ev_learn_drop, ev_ring_break, ev_node_full, ev_malformed, ev_rx, ev_tx};

endmodule
