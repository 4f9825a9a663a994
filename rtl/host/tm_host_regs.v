// =============================================================================
// tm_host_regs.v : AXI4-Lite register file, counters and interrupts
// =============================================================================
`include "tm_defs.vh"

module tm_host_regs (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq,

    // status
    input wire                init_done,
    input wire [`TM_CELL_W:0] buf_free,

    // configuration
    output wire [              `TM_NPORT-1:0] cfg_port_enable,
    output wire [             `TM_MODE_W-1:0] cfg_mode,
    output wire [                       47:0] cfg_own_mac,
    output wire [              `TM_LEN_W-1:0] cfg_max_len,
    output wire [                       15:0] cfg_aging,
    output wire [                       15:0] cfg_suppress_age,
    output wire [            `TM_CLASS_W-1:0] cfg_ptp_class,
    output wire [            `TM_CLASS_W-1:0] cfg_sup_class,
    output wire [                   4*49-1:0] cfg_host_addr,
    output wire [                   4*27-1:0] cfg_pcp_map,
    output wire [            `TM_NPORT*4-1:0] cfg_strict,
    output wire [`TM_NPORT*`TM_NCLASS*16-1:0] cfg_quantum,
    output wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    output wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit,
    output wire [            2*`TM_LAT_W-1:0] cfg_phy_rx_lat,
    output wire [            2*`TM_LAT_W-1:0] cfg_phy_tx_lat,

    // PTP hardware clock
    output wire [          39:0] cfg_phc_addend,
    output wire                  phc_set_valid,
    output wire [          47:0] phc_set_sec,
    output wire [          31:0] phc_set_ns,
    output wire                  phc_step_valid,
    output wire [          31:0] phc_step_sec,
    output wire [          31:0] phc_step_ns,
    input  wire [`TM_TIME_W-1:0] time_bus,

    // clock state, PPS and PTP identity
    output wire [ 1:0] cfg_clock_state,
    output wire        cfg_pps_enable,
    output wire [27:0] cfg_pps_width,
    output wire [63:0] cfg_clock_id,
    output wire [ 7:0] cfg_ptp_domain,
    output wire [ 3:0] cfg_ptp_sdo,
    output wire [ 7:0] cfg_ptp_log_interval,

    // event capture FIFOs, input i at index i
    input  wire [         3*3-1:0] cap_count,
    input  wire [3*`TM_TIME_W-1:0] cap_head,
    output wire [             2:0] cap_pop,
    input  wire [             2:0] ev_cap_overflow,

    // transparent clock
    output wire        cfg_tc_enable,
    output wire [15:0] cfg_tc_age,

    // peer delay, ring port p at index p
    output wire [2*`TM_LAT_W-1:0] cfg_asym,
    output wire [            1:0] cfg_pd_resp_enable,
    output wire [            1:0] cfg_pd_init_enable,
    output wire [            1:0] cfg_pd_one_step,
    output wire [        2*4-1:0] cfg_pd_avg_depth,
    output wire [       2*32-1:0] cfg_pd_interval,
    output wire [       2*32-1:0] cfg_pd_max_delay,
    output wire [       2*32-1:0] cfg_pd_min_delay,
    output wire [        2*8-1:0] cfg_pd_loss_limit,
    output wire [            1:0] pd_restart,
    input  wire [       2*32-1:0] pd_delay,
    input  wire [       2*32-1:0] pd_nrr,
    input  wire [            1:0] pd_delay_valid,
    input  wire [            1:0] pd_nrr_valid,
    input  wire [            1:0] pd_pending,

    // egress timestamps of ring ports A and B, {request, tag}
    input wire [             1:0] ts_valid,
    input wire [         2*9-1:0] ts_tag,
    input wire [2*`TM_TIME_W-1:0] ts_time,

    // counter events: port p counter k at bit 14p + k
    input wire [`TM_NPORT*14-1:0] ev_port,
    input wire [`TM_NPORT*`TM_NCLASS-1:0] ev_tail_drop,
    input wire ev_evict,
    input wire [1:0] ev_orphan,
    input wire [1:0] ev_replace,
    // ring port p at 6p: {answered, restart, busy, bound, double, lost}
    input wire [2*6-1:0] ev_pd,

    // modes and trailer
    output wire        cfg_prp_keep,
    output wire        cfg_redbox_lan,
    output wire [ 2:0] cfg_netid,
    output wire [15:0] cfg_skew_time,
    output wire        mode_sweep,

    // servo ownership of the clock
    input wire       servo_active,
    input wire [1:0] servo_clock_state,

    // unit register bus: writes broadcast, reads answered by the unit in the
    // cycle of reg_rd_valid
    output wire        reg_wr_valid,
    output wire [15:0] reg_wr_addr,
    output wire [31:0] reg_wr_data,
    output wire [ 3:0] reg_wr_strb,
    output wire        reg_rd_valid,
    output wire [15:0] reg_rd_addr,
    input  wire        servo_rd_hit,
    input  wire [31:0] servo_rd_data,
    input  wire        sup_rd_hit,
    input  wire [31:0] sup_rd_data,

    // release-3 counter events: port p {window restart, no trailer} at 2p,
    // servo counter k, supervision counter k
    input wire [`TM_NPORT*2-1:0] ev_port_r3,
    input wire [           13:0] ev_servo,
    input wire [            5:0] ev_sup,
    input wire                   ev_ring_break,
    input wire                   ev_servo_reject,
    input wire                   ev_servo_state,
    input wire                   ev_node_full
);

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_VERSION = 16'h0004;
  localparam [15:0] ADDR_STATUS = 16'h0008;
  localparam [15:0] ADDR_BUF_FREE = 16'h0028;
  localparam [15:0] ADDR_IRQ_STATUS = 16'h0300;
  localparam [15:0] ADDR_IRQ_ENABLE = 16'h0304;
  localparam [15:0] ADDR_TS_COUNT = 16'h0310;
  localparam [15:0] ADDR_TS_INFO = 16'h0314;
  localparam [15:0] ADDR_TS_SEC_HI = 16'h0318;
  localparam [15:0] ADDR_TS_SEC_LO = 16'h031C;
  localparam [15:0] ADDR_TS_NS = 16'h0320;
  localparam [15:0] ADDR_TS_FRAC = 16'h0324;

  // regions, matched on the upper address bits
  localparam [6:0] REGION_CNT = 7'h08;  // 1000 to 11FF, [15:9]
  localparam [7:0] REGION_DROP = 8'h14;  // 1400 to 14FF, [15:8]
  localparam [7:0] REGION_GLOBAL_CNT = 8'h16;  // 1600 to 16FF, [15:8]
  localparam [7:0] REGION_PD_CNT = 8'h17;  // 1700 to 17FF, [15:8]

  // ===========================================================================
  // Identity, interrupt bits and counter layout
  // ===========================================================================
  localparam [31:0] ID_VALUE = 32'h544D_4852;
  localparam [31:0] VERSION_VALUE = 32'h0003_0000;

  localparam IRQ_W = 15;
  localparam IRQ_INIT = 0;
  localparam IRQ_TS_READY = 1;
  localparam IRQ_TS_OVERFLOW = 2;
  localparam IRQ_EVICT = 3;
  localparam IRQ_TAIL_DROP = 4;
  localparam IRQ_CAP_READY = 5;
  localparam IRQ_CAP_OVERFLOW = 6;
  localparam IRQ_PD_FAULT_A = 7;
  localparam IRQ_PD_FAULT_B = 8;
  localparam IRQ_ORPHAN = 9;
  localparam IRQ_RING_BREAK = 10;
  localparam IRQ_REJECT = 11;
  localparam IRQ_SERVO_STATE = 12;
  localparam IRQ_IGNORED = 13;
  localparam IRQ_NODE_FULL = 14;

  localparam NQUEUE = `TM_NPORT * `TM_NCLASS;
  localparam NPORT_CNT = 14;
  localparam NPD_CNT = 6;
  localparam NCOUNT = `TM_NPORT * NPORT_CNT + NQUEUE + 5 + 3 + 2 * NPD_CNT;
  localparam CNT_INDEX_W = 7;
  localparam [CNT_INDEX_W-1:0] DROP_BASE = `TM_NPORT * NPORT_CNT;
  localparam [CNT_INDEX_W-1:0] GLOBAL_BASE = DROP_BASE + NQUEUE;
  localparam [CNT_INDEX_W-1:0] CAP_BASE = GLOBAL_BASE + 5;
  localparam [CNT_INDEX_W-1:0] PD_BASE = CAP_BASE + 3;

  localparam [1:0] RESP_OKAY = 2'b00;

  // release-3 counters in a second bank: port counters 14 and 15, then the
  // servo and supervision counters
  localparam NPORT_R3_CNT = 2;
  localparam NSERVO_CNT = 14;
  localparam NSUP_CNT = 6;
  localparam NCOUNT_R3 = `TM_NPORT * NPORT_R3_CNT + NSERVO_CNT + NSUP_CNT;
  localparam CNT_R3_INDEX_W = 5;
  localparam [CNT_R3_INDEX_W-1:0] SERVO_BASE = `TM_NPORT * NPORT_R3_CNT;
  localparam [CNT_R3_INDEX_W-1:0] SUP_BASE = SERVO_BASE + NSERVO_CNT;
  localparam [7:0] REGION_R3_CNT = 8'h18;  // 1800 to 18FF, [15:8]

  // ===========================================================================
  // Write channel
  // ===========================================================================
  reg         aw_held_reg;
  reg  [15:2] aw_addr_reg;
  reg         w_held_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         bvalid_reg;

  wire        aw_take = s_axil_awvalid & s_axil_awready;
  wire        w_take = s_axil_wvalid & s_axil_wready;
  wire        write_fire = aw_held_reg & w_held_reg & ~bvalid_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (aw_take) aw_held_reg <= 1'b1;
      else if (write_fire) aw_held_reg <= 1'b0;
      if (w_take) w_held_reg <= 1'b1;
      else if (write_fire) w_held_reg <= 1'b0;
      if (write_fire) bvalid_reg <= 1'b1;
      else if (s_axil_bready) bvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) aw_addr_reg <= s_axil_awaddr[15:2];
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // The readies are registers so that no path runs from rst to an output.
  // They rise at the first edge of a reset, which AXI4 allows because the
  // master holds its valids low, and stay high into the first cycle after it.
  assign s_axil_awready = ~aw_held_reg;
  assign s_axil_wready  = ~w_held_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = RESP_OKAY;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  // the interrupt registers are the only fields written here
  wire [IRQ_W-1:0] strb_mask = {{(IRQ_W - 8) {w_strb_reg[1]}}, {8{w_strb_reg[0]}}};
  wire [15:0] wa = {aw_addr_reg, 2'b00};
  wire [31:0] wd = w_data_reg;

  `include "tm_reg_write.vh"

  // ===========================================================================
  // Transmit timestamp FIFO
  // ===========================================================================
  wire                  ts_pop;
  wire [           4:0] ts_count;
  wire [           7:0] ts_head_tag;
  wire [`TM_PORT_W-1:0] ts_head_port;
  wire [`TM_TIME_W-1:0] ts_head_time;
  wire                  ts_overflow;

  tm_host_ts_fifo u_ts_fifo (
      .clk      (clk),
      .rst      (rst),
      .ts_valid (ts_valid),
      .ts_tag   (ts_tag),
      .ts_time  (ts_time),
      .pop      (ts_pop),
      .count    (ts_count),
      .head_tag (ts_head_tag),
      .head_port(ts_head_port),
      .head_time(ts_head_time),
      .overflow (ts_overflow)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  wire             ev_ctrl_ignored;
  wire             ev_clock_write_ignored;
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_enable_reg;
  reg              init_seen_reg;

  // the timestamp and capture bits follow their FIFO levels, so clearing
  // them while entries remain has no lasting effect
  wire [IRQ_W-1:0] irq_event;
  assign irq_event[IRQ_INIT]         = init_done & ~init_seen_reg;
  assign irq_event[IRQ_TS_READY]     = (ts_count != 5'd0);
  assign irq_event[IRQ_TS_OVERFLOW]  = ts_overflow;
  assign irq_event[IRQ_EVICT]        = ev_evict;
  assign irq_event[IRQ_TAIL_DROP]    = |ev_tail_drop;
  assign irq_event[IRQ_CAP_READY]    = |cap_count;
  assign irq_event[IRQ_CAP_OVERFLOW] = |ev_cap_overflow;
  assign irq_event[IRQ_PD_FAULT_A]   = |ev_pd[4:0];
  assign irq_event[IRQ_PD_FAULT_B]   = |ev_pd[10:6];
  assign irq_event[IRQ_ORPHAN]       = |ev_orphan;
  assign irq_event[IRQ_RING_BREAK]   = ev_ring_break;
  assign irq_event[IRQ_REJECT]       = ev_servo_reject;
  assign irq_event[IRQ_SERVO_STATE]  = ev_servo_state;
  assign irq_event[IRQ_IGNORED]      = ev_ctrl_ignored | ev_clock_write_ignored;
  assign irq_event[IRQ_NODE_FULL]    = ev_node_full;

  wire [IRQ_W-1:0] irq_clear = wr_hit(
      write_fire, wa, ADDR_IRQ_STATUS
  ) ? (wd[IRQ_W-1:0] & strb_mask[IRQ_W-1:0]) : {IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      init_seen_reg  <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_event;
      init_seen_reg  <= init_done;
      if (wr_hit(write_fire, wa, ADDR_IRQ_ENABLE))
        irq_enable_reg <= `TM_WRITE(irq_enable_reg, IRQ_W - 1, 0);
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // ===========================================================================
  // Mode sweep status
  // ===========================================================================
  // init_done is held low by the top for a few cycles after a mode change,
  // so the flag set by the write clears only once the new sweep has ended
  reg sweep_reg;
  wire ctrl_refused;

  always @(posedge clk) begin
    if (rst) sweep_reg <= 1'b0;
    else if (mode_sweep) sweep_reg <= 1'b1;
    else if (init_done) sweep_reg <= 1'b0;
  end

  // ===========================================================================
  // Free cells and their low-water mark
  // ===========================================================================
  localparam FREE_W = `TM_CELL_W + 1;

  reg  [FREE_W-1:0] free_reg;
  reg  [FREE_W-1:0] free_low_reg;
  wire [FREE_W-1:0] free_low = (free_reg < free_low_reg) ? free_reg : free_low_reg;
  wire              free_read;

  // register fields, 12 bits in every build
  reg  [      11:0] free_field;
  reg  [      11:0] free_low_field;
  always @(*) begin
    free_field                 = 12'd0;
    free_low_field             = 12'd0;
    free_field[FREE_W-1:0]     = free_reg;
    free_low_field[FREE_W-1:0] = free_low;
  end

  // A read returns the mark including the current count, then restarts it
  // from that count. The count is valid from the cycle after init_done rises,
  // and both read 0 until then.
  reg               free_valid_reg;
  always @(posedge clk) begin
    if (rst) begin
      free_valid_reg <= 1'b0;
      free_reg       <= {FREE_W{1'b0}};
      free_low_reg   <= {FREE_W{1'b1}};
    end else begin
      free_valid_reg <= init_done;
      free_reg       <= buf_free;
      if (!free_valid_reg) free_low_reg <= {FREE_W{1'b1}};
      else if (free_read) free_low_reg <= free_reg;
      else free_low_reg <= free_low;
    end
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================
  reg         ar_held_reg;
  reg  [15:2] ar_addr_reg;
  reg         rd_s1_reg;
  reg         rd_s2_reg;
  reg  [15:2] rd_addr_s1_reg;
  reg  [15:2] rd_addr_s2_reg;
  reg         rvalid_reg;
  reg  [31:0] rdata_reg;

  wire        ar_take = s_axil_arvalid & s_axil_arready;
  wire        rd_issue = ar_held_reg & ~rd_s1_reg & ~rd_s2_reg & ~rvalid_reg;

  always @(posedge clk) begin
    if (rst) begin
      ar_held_reg <= 1'b0;
      rd_s1_reg   <= 1'b0;
      rd_s2_reg   <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      if (ar_take) ar_held_reg <= 1'b1;
      else if (rd_issue) ar_held_reg <= 1'b0;
      rd_s1_reg <= rd_issue;
      rd_s2_reg <= rd_s1_reg;
      if (rd_s2_reg) rvalid_reg <= 1'b1;
      else if (s_axil_rready) rvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) ar_addr_reg <= s_axil_araddr[15:2];
    rd_addr_s1_reg <= ar_addr_reg;
    rd_addr_s2_reg <= rd_addr_s1_reg;
  end

  wire [15:0] rq = {rd_addr_s2_reg, 2'b00};

  assign s_axil_arready = ~ar_held_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = RESP_OKAY;

  // ===========================================================================
  // Counters
  // ===========================================================================
  wire [15:2] ra = ar_addr_reg;
  function [4:0] cnt_decode;
    input [15:3] address;
    begin
      cnt_decode[0] = (address[15:9] == REGION_CNT) & (address[6:3] < NPORT_CNT);
      cnt_decode[1] = (address[15:8] == REGION_DROP);
      cnt_decode[2] = (address[15:8] == REGION_GLOBAL_CNT) & (address[7:6] == 2'd0) &
          (address[5:3] <= 3'd4);
      cnt_decode[3] = (address[15:8] == REGION_GLOBAL_CNT) & (address[7:6] == 2'd1) &
          (address[5:3] <= 3'd2);
      cnt_decode[4] = (address[15:8] == REGION_PD_CNT) & ~address[7] & (address[5:3] < NPD_CNT);
    end
  endfunction

  wire [4:0] cnt_region = cnt_decode(ra[15:3]);
  wire cnt_port_hit = cnt_region[0];
  wire cnt_drop_hit = cnt_region[1];
  wire cnt_global_hit = cnt_region[2];
  wire cnt_cap_hit = cnt_region[3];
  wire cnt_hit = |cnt_region;

  // port p, counter k is at 14p + k
  wire [CNT_INDEX_W-1:0] port_index = {1'b0, ra[8:7], 4'b0000} - {4'b0000, ra[8:7], 1'b0} + {3'd0, ra[6:3]};
  wire [CNT_INDEX_W-1:0] drop_index = DROP_BASE + {2'b00, ra[7:3]};
  // evictions, then orphans and replacements of each ring egress in turn
  wire [CNT_INDEX_W-1:0] global_index = GLOBAL_BASE + {4'd0, ra[5:3]};
  wire [CNT_INDEX_W-1:0] cap_index = CAP_BASE + {5'd0, ra[4:3]};
  wire [CNT_INDEX_W-1:0] pd_index = PD_BASE + (ra[6] ? 7'd6 : 7'd0) + {4'd0, ra[5:3]};

  reg [CNT_INDEX_W-1:0] cnt_index;
  always @(*) begin
    if (cnt_port_hit) cnt_index = port_index;
    else if (cnt_drop_hit) cnt_index = drop_index;
    else if (cnt_global_hit) cnt_index = global_index;
    else if (cnt_cap_hit) cnt_index = cap_index;
    else cnt_index = pd_index;
  end

  wire [31:0] cnt_low;
  wire [15:0] cnt_high;

  tm_host_counters #(
      .COUNT  (NCOUNT),
      .INDEX_W(CNT_INDEX_W)
  ) u_counters (
      .clk(clk),
      .rst(rst),
      .ev({
        ev_pd,
        ev_cap_overflow,
        ev_replace[1],
        ev_orphan[1],
        ev_replace[0],
        ev_orphan[0],
        ev_evict,
        ev_tail_drop,
        ev_port
      }),
      .rd_valid(rd_issue & cnt_hit),
      .rd_index(cnt_index),
      .rd_latch(~ra[2]),
      .rd_low(cnt_low),
      .rd_high(cnt_high)
  );

  // release-3 counters
  function [2:0] cnt_r3_decode;
    input [15:3] address;
    begin
      cnt_r3_decode[0] = (address[15:9] == REGION_CNT) & (address[6:3] >= NPORT_CNT);
      cnt_r3_decode[1] = (address[15:8] == REGION_R3_CNT) & ~address[7] & (address[6:3] < NSERVO_CNT);
      cnt_r3_decode[2] = (address[15:8] == REGION_R3_CNT) & address[7] & (address[6:3] < NSUP_CNT);
    end
  endfunction

  wire [2:0] cnt_r3_region = cnt_r3_decode(ra[15:3]);
  reg [CNT_R3_INDEX_W-1:0] cnt_r3_index;
  always @(*) begin
    if (cnt_r3_region[0]) cnt_r3_index = {2'd0, ra[8:7], ra[3]};
    else if (cnt_r3_region[1]) cnt_r3_index = SERVO_BASE + {1'b0, ra[6:3]};
    else cnt_r3_index = SUP_BASE + {1'b0, ra[6:3]};
  end

  wire [31:0] cnt_r3_low;
  wire [15:0] cnt_r3_high;

  tm_host_counters #(
      .COUNT  (NCOUNT_R3),
      .INDEX_W(CNT_R3_INDEX_W)
  ) u_counters_r3 (
      .clk     (clk),
      .rst     (rst),
      .ev      ({ev_sup, ev_servo, ev_port_r3}),
      .rd_valid(rd_issue & (|cnt_r3_region)),
      .rd_index(cnt_r3_index),
      .rd_latch(~ra[2]),
      .rd_low  (cnt_r3_low),
      .rd_high (cnt_r3_high)
  );

  // ===========================================================================
  // Forwarding, class and queue configuration
  // ===========================================================================
  wire        cfg_hit;
  wire [31:0] cfg_value;

  tm_host_cfg_regs u_cfg (
      .clk             (clk),
      .rst             (rst),
      .wr_valid        (write_fire),
      .wr_addr         (wa),
      .wr_data         (wd),
      .wr_strb         (w_strb_reg),
      .rd_addr         (rq),
      .rd_hit          (cfg_hit),
      .rd_data         (cfg_value),
      .cfg_port_enable (cfg_port_enable),
      .cfg_mode        (cfg_mode),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_max_len     (cfg_max_len),
      .cfg_aging       (cfg_aging),
      .cfg_suppress_age(cfg_suppress_age),
      .cfg_ptp_class   (cfg_ptp_class),
      .cfg_sup_class   (cfg_sup_class),
      .cfg_host_addr   (cfg_host_addr),
      .cfg_pcp_map     (cfg_pcp_map),
      .cfg_strict      (cfg_strict),
      .cfg_quantum     (cfg_quantum),
      .cfg_reserve     (cfg_reserve),
      .cfg_limit       (cfg_limit),
      .cfg_phy_rx_lat  (cfg_phy_rx_lat),
      .cfg_phy_tx_lat  (cfg_phy_tx_lat),
      .cfg_prp_keep    (cfg_prp_keep),
      .cfg_redbox_lan  (cfg_redbox_lan),
      .cfg_netid       (cfg_netid),
      .cfg_skew_time   (cfg_skew_time),
      .mode_sweep      (mode_sweep),
      .ctrl_ignored    (ev_ctrl_ignored),
      .ctrl_refused    (ctrl_refused)
  );

  // ===========================================================================
  // Clock, capture, transparent-clock and peer-delay registers
  // ===========================================================================
  wire        ptp_hit;
  wire [31:0] ptp_value;

  tm_host_ptp_regs u_ptp (
      .clk                 (clk),
      .rst                 (rst),
      .wr_valid            (write_fire),
      .wr_addr             (wa),
      .wr_data             (wd),
      .wr_strb             (w_strb_reg),
      .rd_valid            (rd_s2_reg),
      .rd_addr             (rq),
      .rd_hit              (ptp_hit),
      .rd_data             (ptp_value),
      .cfg_phc_addend      (cfg_phc_addend),
      .phc_set_valid       (phc_set_valid),
      .phc_set_sec         (phc_set_sec),
      .phc_set_ns          (phc_set_ns),
      .phc_step_valid      (phc_step_valid),
      .phc_step_sec        (phc_step_sec),
      .phc_step_ns         (phc_step_ns),
      .time_bus            (time_bus),
      .cfg_clock_state     (cfg_clock_state),
      .cfg_pps_enable      (cfg_pps_enable),
      .cfg_pps_width       (cfg_pps_width),
      .cfg_clock_id        (cfg_clock_id),
      .cfg_ptp_domain      (cfg_ptp_domain),
      .cfg_ptp_sdo         (cfg_ptp_sdo),
      .cfg_ptp_log_interval(cfg_ptp_log_interval),
      .cap_count           (cap_count),
      .cap_head            (cap_head),
      .cap_pop             (cap_pop),
      .cfg_tc_enable       (cfg_tc_enable),
      .cfg_tc_age          (cfg_tc_age),
      .cfg_asym            (cfg_asym),
      .cfg_pd_resp_enable  (cfg_pd_resp_enable),
      .cfg_pd_init_enable  (cfg_pd_init_enable),
      .cfg_pd_one_step     (cfg_pd_one_step),
      .cfg_pd_avg_depth    (cfg_pd_avg_depth),
      .cfg_pd_interval     (cfg_pd_interval),
      .cfg_pd_max_delay    (cfg_pd_max_delay),
      .cfg_pd_min_delay    (cfg_pd_min_delay),
      .cfg_pd_loss_limit   (cfg_pd_loss_limit),
      .pd_restart          (pd_restart),
      .pd_delay            (pd_delay),
      .pd_nrr              (pd_nrr),
      .pd_delay_valid      (pd_delay_valid),
      .pd_nrr_valid        (pd_nrr_valid),
      .pd_pending          (pd_pending),
      .servo_active        (servo_active),
      .servo_clock_state   (servo_clock_state),
      .ev_clock_write_ignored(ev_clock_write_ignored)
  );

  // ===========================================================================
  // Unit register bus
  // ===========================================================================
  assign reg_wr_valid = write_fire;
  assign reg_wr_addr  = wa;
  assign reg_wr_data  = wd;
  assign reg_wr_strb  = w_strb_reg;
  assign reg_rd_valid = rd_s2_reg;
  assign reg_rd_addr  = rq;

  // ===========================================================================
  // Read data
  // ===========================================================================
  wire        cnt_read = |cnt_decode(rd_addr_s2_reg[15:3]);
  wire        cnt_r3_read = |cnt_r3_decode(rd_addr_s2_reg[15:3]);
  reg         own_hit;
  reg  [31:0] own_value;
  reg  [31:0] read_value;

  always @(*) begin
    own_hit   = 1'b1;
    own_value = 32'd0;
    case (rq)
      ADDR_ID:         own_value = ID_VALUE;
      ADDR_VERSION:    own_value = VERSION_VALUE;
      ADDR_STATUS:     own_value = {29'd0, ctrl_refused, sweep_reg, init_done};
      ADDR_BUF_FREE:   own_value = free_valid_reg ? {4'd0, free_low_field, 4'd0, free_field} : 32'd0;
      ADDR_IRQ_STATUS: own_value = {17'd0, irq_status_reg};
      ADDR_IRQ_ENABLE: own_value = {17'd0, irq_enable_reg};
      ADDR_TS_COUNT:   own_value = {27'd0, ts_count};
      ADDR_TS_INFO:    own_value = {ts_count != 5'd0, 21'd0, ts_head_port, ts_head_tag};
      ADDR_TS_SEC_HI:  own_value = {16'd0, ts_head_time[`TM_TIME_W-1-:16]};
      ADDR_TS_SEC_LO:  own_value = ts_head_time[`TM_TIME_W-17-:32];
      ADDR_TS_NS:      own_value = ts_head_time[`TM_TIME_NS];
      ADDR_TS_FRAC:    own_value = {16'd0, ts_head_time[`TM_TIME_FRAC]};
      default:         own_hit = 1'b0;
    endcase
  end

  // Sub-block data is selected after the slave's own case, not in its default
  // branch, to keep the late capture and unit inputs off a long mux chain.
  always @(*) begin
    if (own_hit) read_value = own_value;
    else if (cfg_hit) read_value = cfg_value;
    else if (cnt_read) read_value = rq[2] ? {16'd0, cnt_high} : cnt_low;
    else if (cnt_r3_read) read_value = rq[2] ? {16'd0, cnt_r3_high} : cnt_r3_low;
    else if (ptp_hit) read_value = ptp_value;
    else if (servo_rd_hit) read_value = servo_rd_data;
    else if (sup_rd_hit) read_value = sup_rd_data;
    else read_value = 32'd0;
  end

  always @(posedge clk) begin
    if (rd_s2_reg) rdata_reg <= read_value;
  end

  assign ts_pop    = rd_s2_reg & (rq == ADDR_TS_FRAC);
  assign free_read = rd_s2_reg & (rq == ADDR_BUF_FREE);

  `undef TM_WRITE

endmodule
