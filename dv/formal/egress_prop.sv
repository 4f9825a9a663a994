// =============================================================================
// egress_prop.sv : start bound of a top-class frame at a ring egress
// =============================================================================
// cut to 4 cells
`define TM_NCELL 4
`define TM_CELL_W 2
`include "tm_defs.vh"

module egress_prop #(
    parameter BOUND = 24
) (
    input wire clk,
    input wire rst,

    input wire [              3:0] cfg_strict,
    input wire [`TM_NCLASS*16-1:0] cfg_quantum,
    input wire [    `TM_LEN_W-1:0] cfg_max_len,

    input wire                   enq_valid,
    input wire [`TM_CLASS_W-1:0] enq_class,
    input wire [ `TM_CELL_W-1:0] enq_head,

    input wire [`TM_CELL_W-1:0] r_next,
    input wire                  dr_gnt,
    input wire [`TM_DESC_DEC_W+6:0] dr_data,
    input wire                  er_gnt,
    input wire [           2:0] er_tail,
    input wire [          11:0] er_len,
    input wire [`TM_STAT_W-1:0] er_stat,
    input wire                  rel_ready,
    input wire                  flush
);

  localparam CW = `TM_CELL_W;
  localparam NC = `TM_NCLASS;
  localparam NCELL = `TM_NCELL;
  localparam END_W = CW + 12 + `TM_STAT_W + 7;
  localparam REC_W = 2 + CW + 7 + END_W;
  localparam FD_W = `TM_DESC_DEC_W + 7;

  // ---------------------------------------------------------------------------
  // Class queues and the egress
  // ---------------------------------------------------------------------------
  wire [   NC-1:0] q_nonempty;
  wire [   NC-1:0] q_head_valid;
  wire [NC*CW-1:0] q_head;
  wire             q_empty;
  wire             q_busy;
  wire             deq_valid;
  wire [      2:0] deq_class;

  tm_queue u_queue (
      .clk         (clk),
      .rst         (rst),
      .enq_valid   (enq_valid),
      .enq_class   (enq_class),
      .enq_head    (enq_head),
      .deq_valid   (deq_valid),
      .deq_class   (deq_class),
      .q_nonempty  (q_nonempty),
      .q_head_valid(q_head_valid),
      .q_head      (q_head),
      .q_empty     (q_empty),
      .q_busy      (q_busy)
  );

  reg  [      2:0] slot_reg;
  wire             r_en;
  wire [   CW-1:0] r_addr;
  wire             dr_req;
  wire [   CW-1:0] dr_head;
  reg              dr_ack_reg;
  wire             er_req;
  wire [   CW-1:0] er_head;
  reg              er_ack_reg;
  wire [END_W-1:0] er_data = {7'd1, er_stat, er_len, er_tail[CW-1:0]};
  wire             rel_valid;
  wire [   CW-1:0] rel_head;
  wire             m_valid;
  wire             m_sof;
  wire             m_eof;

  tm_egress #(
      .EG(0)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .cfg_strict (cfg_strict),
      .cfg_quantum(cfg_quantum),
      .cfg_max_len(cfg_max_len),
      .cfg_tc_enable(1'b0),
      .tc_flush     (1'b0),
      .flush        (flush),
      .cfg_tc_age (16'd0),
      .slot       (slot_reg),
      .q_nonempty (q_nonempty),
      .q_head_valid(q_head_valid),
      .q_head     (q_head),
      .q_empty    (q_empty),
      .q_busy     (q_busy),
      .deq_valid  (deq_valid),
      .deq_class  (deq_class),
      .r_en       (r_en),
      .r_addr     (r_addr),
      .r_data     (512'd0),
      .r_next     (r_next),
      .dr_req     (dr_req),
      .dr_head    (dr_head),
      .dr_gnt     (dr_gnt),
      .dr_ack     (dr_ack_reg),
      .dr_data    (dr_data),
      .er_req     (er_req),
      .er_head    (er_head),
      .er_gnt     (er_gnt),
      .er_ack     (er_ack_reg),
      .er_data    (er_data),
      .rec_bus    ({16 * REC_W{1'b0}}),
      .hold_head  (),
      .hold_wait  (1'b0),
      .hold_drop  (1'b0),
      .sq_req     (),
      .sq_head    (),
      .sq_src     (),
      .sq_gnt     (1'b0),
      .sq_num     (16'd0),
      .rel_valid  (rel_valid),
      .rel_head   (rel_head),
      .rel_tail   (),
      .rel_ncells (),
      .rel_class  (),
      .rel_charge (),
      .rel_ready  (rel_ready),
      .byp_ready  (),
      .byp_go     (1'b0),
      .byp_desc   ({`TM_DESC_W{1'b0}}),
      .byp_meta   (160'd0),
      .b_valid    (1'b0),
      .b_data     (32'd0),
      .b_keep     (4'd0),
      .b_eof      (1'b0),
      .b_status   ({`TM_STAT_W{1'b0}}),
      .b_pop      (),
      .loc_valid  (1'b0),
      .loc_ready  (),
      .loc_data   (32'd0),
      .loc_keep   (4'd0),
      .loc_sof    (1'b0),
      .loc_eof    (1'b0),
      .loc_tag    (8'd0),
      .loc_ts_req (1'b0),
      .loc_edit   (1'b0),
      .tc_fill_valid(1'b0),
      .tc_fill_idx(3'd0),
      .tc_fill_delta(64'd0),
      .tc_rd_valid(1'b0),
      .tc_rd_idx  (3'd0),
      .tc_rd_delta(),
      .ev_orphan  (),
      .ev_replace (),
      .ev_flush_drop(),
      .m_valid    (m_valid),
      .m_ready    (1'b1),
      .m_data     (),
      .m_keep     (),
      .m_sof      (m_sof),
      .m_eof      (m_eof),
      .m_status   (),
      .m_desc     (),
      .m_ts       (),
      .m_raw      ()
  );

  // ---------------------------------------------------------------------------
  // Slot schedule and frame store answers
  // ---------------------------------------------------------------------------
  reg       started_reg = 1'b0;
  reg [3:0] cfg_strict_reg;
  reg [2:0] dr_wait_reg;
  reg [2:0] er_wait_reg;
  reg [2:0] rel_wait_reg;

  always @(posedge clk) begin
    started_reg    <= 1'b1;
    cfg_strict_reg <= cfg_strict;
    if (rst) begin
      slot_reg     <= 3'd0;
      dr_ack_reg   <= 1'b0;
      er_ack_reg   <= 1'b0;
      dr_wait_reg  <= 3'd0;
      er_wait_reg  <= 3'd0;
      rel_wait_reg <= 3'd0;
    end else begin
      slot_reg     <= slot_reg + 1'b1;
      dr_ack_reg   <= dr_req && dr_gnt;
      er_ack_reg   <= er_req && er_gnt;
      dr_wait_reg  <= (dr_req && !dr_gnt) ? dr_wait_reg + 1'b1 : 3'd0;
      er_wait_reg  <= (er_req && !er_gnt) ? er_wait_reg + 1'b1 : 3'd0;
      rel_wait_reg <= (rel_valid && !rel_ready) ? rel_wait_reg + 1'b1 : 3'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cells in use: queued, or dequeued and not yet released
  // ---------------------------------------------------------------------------
  reg [NCELL-1:0] used_reg;
  always @(posedge clk) begin
    if (rst) used_reg <= {NCELL{1'b0}};
    else begin
      if (rel_valid && rel_ready) used_reg[rel_head] <= 1'b0;
      if (enq_valid) used_reg[enq_head] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started_reg) assume (rst);

    // class 7 is strict, the configuration does not change
    assume (cfg_strict != 4'd0);
    if (started_reg && !rst) assume (cfg_strict == cfg_strict_reg);

    // a cell is queued again only after its release
    if (enq_valid) assume (!used_reg[enq_head] && !(rel_valid && rel_ready && rel_head == enq_head));

    // every frame is stored whole in one cell (1 to 44 bytes), with no new tag
    assume (er_len != 12'd0 && er_len <= 12'd44);
    assume (!dr_data[`TM_DESC_SEQ_NEW]);

    // the frame store grants a request within 4 cycles (three other egresses
    // and one write go first), admission takes a release within 4 cycles
    if (dr_gnt) assume (dr_req);
    if (er_gnt) assume (er_req);
    if (dr_wait_reg >= 3'd4) assume (dr_gnt || !dr_req);
    if (er_wait_reg >= 3'd4) assume (er_gnt || !er_req);
    if (rel_ready) assume (rel_valid);
    if (rel_wait_reg >= 3'd4) assume (rel_ready || !rel_valid);
  end

  // ---------------------------------------------------------------------------
  // Property: a queued class 7 frame is committed within BOUND cycles
  // ---------------------------------------------------------------------------
  reg [7:0] wait_reg;
  always @(posedge clk) begin
    if (rst) wait_reg <= 8'd0;
    else if (!q_nonempty[7] || (deq_valid && deq_class == 3'd7)) wait_reg <= 8'd0;
    else wait_reg <= wait_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst && started_reg) assert (wait_reg <= BOUND);
  end

endmodule
