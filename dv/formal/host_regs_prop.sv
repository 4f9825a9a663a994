// =============================================================================
// host_regs_prop.sv : AXI4-Lite slave handshake of tm_host_regs
// =============================================================================
`include "tm_defs.vh"

module host_regs_prop (
    input wire clk,
    input wire rst,

    input wire [15:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_bready,
    input wire [15:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_rready,

    input wire                            init_done,
    input wire [          `TM_TIME_W-1:0] time_bus,
    input wire [                     1:0] ts_valid,
    input wire [                 2*9-1:0] ts_tag,
    input wire [        2*`TM_TIME_W-1:0] ts_time,
    input wire [        `TM_NPORT*14-1:0] ev_port,
    input wire [`TM_NPORT*`TM_NCLASS-1:0] ev_tail_drop,
    input wire                            ev_evict,
    input wire [                     1:0] ev_orphan,
    input wire [                     1:0] ev_replace,
    input wire [                 2*6-1:0] ev_pd,
    input wire [                 3*3-1:0] cap_count,
    input wire [        3*`TM_TIME_W-1:0] cap_head,
    input wire [                     2:0] ev_cap_overflow,
    input wire [                2*32-1:0] pd_delay,
    input wire [                2*32-1:0] pd_nrr,
    input wire [                     1:0] pd_delay_valid,
    input wire [                     1:0] pd_nrr_valid,
    input wire [                     1:0] pd_pending
);

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_bvalid;
  wire        s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        s_axil_rvalid;

  tm_host_regs dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (),
      .init_done           (init_done),
      .cfg_port_enable     (),
      .cfg_mode            (),
      .cfg_own_mac         (),
      .cfg_max_len         (),
      .cfg_aging           (),
      .cfg_suppress_age    (),
      .cfg_ptp_class       (),
      .cfg_sup_class       (),
      .cfg_host_addr       (),
      .cfg_pcp_map         (),
      .cfg_strict          (),
      .cfg_quantum         (),
      .cfg_reserve         (),
      .cfg_limit           (),
      .cfg_phy_rx_lat      (),
      .cfg_phy_tx_lat      (),
      .cfg_phc_addend      (),
      .phc_set_valid       (),
      .phc_set_sec         (),
      .phc_set_ns          (),
      .phc_step_valid      (),
      .phc_step_sec        (),
      .phc_step_ns         (),
      .time_bus            (time_bus),
      .cfg_clock_state     (),
      .cfg_pps_enable      (),
      .cfg_pps_width       (),
      .cfg_clock_id        (),
      .cfg_ptp_domain      (),
      .cfg_ptp_sdo         (),
      .cfg_ptp_log_interval(),
      .cap_count           (cap_count),
      .cap_head            (cap_head),
      .cap_pop             (),
      .ev_cap_overflow     (ev_cap_overflow),
      .cfg_tc_enable       (),
      .cfg_tc_age          (),
      .cfg_asym            (),
      .cfg_pd_resp_enable  (),
      .cfg_pd_init_enable  (),
      .cfg_pd_one_step     (),
      .cfg_pd_avg_depth    (),
      .cfg_pd_interval     (),
      .cfg_pd_max_delay    (),
      .cfg_pd_min_delay    (),
      .cfg_pd_loss_limit   (),
      .pd_restart          (),
      .pd_delay            (pd_delay),
      .pd_nrr              (pd_nrr),
      .pd_delay_valid      (pd_delay_valid),
      .pd_nrr_valid        (pd_nrr_valid),
      .pd_pending          (pd_pending),
      .ts_valid            (ts_valid),
      .ts_tag              (ts_tag),
      .ts_time             (ts_time),
      .ev_port             (ev_port),
      .ev_tail_drop        (ev_tail_drop),
      .ev_evict            (ev_evict),
      .ev_orphan           (ev_orphan),
      .ev_replace          (ev_replace),
      .ev_pd               (ev_pd)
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
  reg        rst_reg = 1'b0;
  reg        b_held_reg = 1'b0;
  reg        r_held_reg = 1'b0;
  reg [ 1:0] bresp_reg;
  reg [33:0] r_reg;

  always @(posedge clk) begin
    rst_reg    <= rst;
    b_held_reg <= !rst && s_axil_bvalid && !s_axil_bready;
    r_held_reg <= !rst && s_axil_rvalid && !s_axil_rready;
    bresp_reg  <= s_axil_bresp;
    r_reg      <= {s_axil_rresp, s_axil_rdata};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    // every channel ready in the first cycle after reset, no response from
    // the first edge of a reset
    if (rst_reg && !rst) assert (s_axil_awready && s_axil_wready && s_axil_arready);
    if (rst_reg) assert (!s_axil_bvalid && !s_axil_rvalid);

    // responses held until ready, payload stable
    if (b_held_reg && !rst) assert (s_axil_bvalid && s_axil_bresp == bresp_reg);
    if (r_held_reg && !rst) assert (s_axil_rvalid && {s_axil_rresp, s_axil_rdata} == r_reg);
  end

endmodule
