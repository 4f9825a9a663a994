// =============================================================================
// tm_switch.v : shared buffer, queues and the four egress schedulers
// =============================================================================
`include "tm_defs.vh"

module tm_switch (
    input wire clk,
    input wire rst,

    // status and configuration
    output wire                               init_done,
    output wire [               `TM_CELL_W:0] free_cells,
    input  wire [              `TM_NPORT-1:0] cfg_port_enable,
    input  wire [              `TM_LEN_W-1:0] cfg_max_len,
    input  wire                               cfg_store_ring,
    input  wire [            `TM_NPORT*4-1:0] cfg_strict,
    input  wire [`TM_NPORT*`TM_NCLASS*16-1:0] cfg_quantum,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit,
    input  wire                               cfg_tc_enable,
    input  wire [                       15:0] cfg_tc_age,
    input  wire                               tc_flush,
    input  wire                               flush,

    // ingress streams: A and B never stall, interlink and host by ready and
    // by start grants to a source that holds its first beat, which cancels
    // the request and returns the grant of a first beat it withdraws
    input  wire [           `TM_NPORT-1:0] s_in_valid,
    output wire [           `TM_NPORT-1:0] s_in_ready,
    input  wire [`TM_NPORT*`TM_DATA_W-1:0] s_in_data,
    input  wire [`TM_NPORT*`TM_KEEP_W-1:0] s_in_keep,
    input  wire [           `TM_NPORT-1:0] s_in_sof,
    input  wire [           `TM_NPORT-1:0] s_in_eof,
    input  wire [`TM_NPORT*`TM_STAT_W-1:0] s_in_status,
    input  wire [        2*`TM_TIME_W-1:0] s_in_ts,
    input  wire [         2*`TM_RAW_W-1:0] s_in_raw,
    input  wire [         `TM_CLASS_W-1:0] s_host_class,
    input  wire [                     2:0] s_host_reach,
    input  wire [                     1:0] s_start_wait,
    output wire [                     1:0] s_start_grant,
    input  wire [                     1:0] s_start_cancel,
    input  wire [                     1:0] s_start_return,

    // decisions and admission
    input  wire [           `TM_NPORT-1:0] dec_valid,
    input  wire [`TM_NPORT*`TM_DESC_W-1:0] dec_desc,
    output wire [           `TM_NPORT-1:0] adm_valid,
    output wire [ `TM_NPORT*`TM_NPORT-1:0] adm_drop,
    input  wire                            settle_valid,
    input  wire [          `TM_PORT_W-1:0] settle_port,
    input  wire [           `TM_GEN_W-1:0] settle_gen,
    input  wire                            settle_ok,

    // charge report of each ring frame: its buffered copies cut or ended bad
    output wire [1:0] charge_valid,
    output wire [1:0] charge_cut,

    // sequence numbers for new-tag frames
    output wire        seq_take,
    output wire [47:0] seq_take_src,
    input  wire [15:0] seq_next,

    // local frames for the ring egresses (peer delay, supervision)
    input  wire [             1:0] s_loc_valid,
    output wire [             1:0] s_loc_ready,
    input  wire [2*`TM_DATA_W-1:0] s_loc_data,
    input  wire [2*`TM_KEEP_W-1:0] s_loc_keep,
    input  wire [             1:0] s_loc_sof,
    input  wire [             1:0] s_loc_eof,
    input  wire [         2*8-1:0] s_loc_tag,
    input  wire [             1:0] s_loc_ts_req,
    input  wire [             1:0] s_loc_edit,

    // residence tables of the ring egresses
    input  wire [                 1:0] tc_fill_valid,
    input  wire [  2*`TM_TC_IDX_W-1:0] tc_fill_idx,
    input  wire [2*`TM_TC_DELTA_W-1:0] tc_fill_delta,
    input  wire [                 1:0] tc_rd_valid,
    input  wire [  2*`TM_TC_IDX_W-1:0] tc_rd_idx,
    output wire [2*`TM_TC_DELTA_W-1:0] tc_rd_delta,

    // egress streams: A, B, interlink, host
    output wire [           `TM_NPORT-1:0] m_eg_valid,
    input  wire [           `TM_NPORT-1:0] m_eg_ready,
    output wire [`TM_NPORT*`TM_DATA_W-1:0] m_eg_data,
    output wire [`TM_NPORT*`TM_KEEP_W-1:0] m_eg_keep,
    output wire [           `TM_NPORT-1:0] m_eg_sof,
    output wire [           `TM_NPORT-1:0] m_eg_eof,
    output wire [`TM_NPORT*`TM_STAT_W-1:0] m_eg_status,
    output wire [`TM_NPORT*`TM_DESC_W-1:0] m_eg_desc,
    output wire [`TM_NPORT*`TM_TIME_W-1:0] m_eg_ts,
    output wire [ `TM_NPORT*`TM_RAW_W-1:0] m_eg_raw,

    // events
    output wire [`TM_NPORT*`TM_NCLASS-1:0] ev_tail_drop,
    output wire [                     1:0] ev_orphan,
    output wire [                     1:0] ev_replace
);


  localparam CW = `TM_CELL_W;
  localparam DW = `TM_DESC_W;
  localparam END_W = CW + 12 + `TM_STAT_W + 7;
  localparam REC_W = 2 + CW + 7 + END_W;
  localparam FD_W = `TM_DESC_DEC_W + 7;

  // ---------------------------------------------------------------------------
  // Residence-table flush of a mode change
  // ---------------------------------------------------------------------------
  // Registered here, because the sweep pulse comes from the register port's
  // write decode and each ring egress fans it out to every table entry.
  reg tc_flush_reg;

  always @(posedge clk) begin
    if (rst) tc_flush_reg <= 1'b0;
    else tc_flush_reg <= tc_flush;
  end

  // ---------------------------------------------------------------------------
  // Queue flush of a mode change or a disabled port
  // ---------------------------------------------------------------------------
  // Held from the mode write until the sweep has ended, and registered for the
  // same reason as the table flush. A disabled port flushes its own egress
  // only, and only the mode flush holds init_done for the drain.
  reg                 flush_reg;
  reg [`TM_NPORT-1:0] flush_eg_reg;

  always @(posedge clk) begin
    if (rst) begin
      flush_reg    <= 1'b0;
      flush_eg_reg <= {`TM_NPORT{1'b0}};
    end else begin
      flush_reg    <= flush;
      flush_eg_reg <= {`TM_NPORT{flush}} | ~cfg_port_enable;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  wire                        init_ok;
  wire [                 2:0] slot;
  wire [       `TM_NPORT-1:0] w_en;
  wire [    `TM_NPORT*CW-1:0] w_addr;
  wire [   `TM_NPORT*512-1:0] w_data;
  wire [       `TM_NPORT-1:0] w_link;
  wire [    `TM_NPORT*CW-1:0] w_next;
  wire [       `TM_NPORT-1:0] r_en;
  wire [    `TM_NPORT*CW-1:0] r_addr;
  wire [               511:0] r_data;
  wire [              CW-1:0] r_next;
  wire [       `TM_NPORT-1:0] spare_valid;
  wire [    `TM_NPORT*CW-1:0] spare_cell;
  wire [       `TM_NPORT-1:0] spare_take;
  wire [         `TM_NPORT:0] fr_valid;
  wire [(`TM_NPORT+1)*CW-1:0] fr_head;
  wire [(`TM_NPORT+1)*CW-1:0] fr_tail;
  wire [ (`TM_NPORT+1)*7-1:0] fr_ncells;
  wire [         `TM_NPORT:0] fr_ready;
  wire                        free_idle;

  tm_buffer u_buffer (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_ok),
      .slot       (slot),
      .free_cells (free_cells),
      .w_en       (w_en),
      .w_addr     (w_addr),
      .w_data     (w_data),
      .w_link     (w_link),
      .w_next     (w_next),
      .r_en       (r_en),
      .r_addr     (r_addr),
      .r_data     (r_data),
      .r_next     (r_next),
      .spare_valid(spare_valid),
      .spare_cell (spare_cell),
      .spare_take (spare_take),
      .fr_valid   (fr_valid),
      .fr_head    (fr_head),
      .fr_tail    (fr_tail),
      .fr_ncells  (fr_ncells),
      .fr_ready   (fr_ready),
      .free_idle  (free_idle)
  );

  // ---------------------------------------------------------------------------
  // Drain of a mode change
  // ---------------------------------------------------------------------------
  // A mode change ends only once every queue is empty, every frame leaving an
  // egress has ended and every release has reached the free list. The hold
  // covers the two release stages in the admission, which show on none of the
  // flags below.
  localparam DRAIN_HOLD = 2'd3;

  wire [`TM_NPORT-1:0] eg_empty;
  wire [`TM_NPORT-1:0] eg_idle;
  wire [`TM_NPORT-1:0] enq_valid;
  wire [`TM_NPORT-1:0] rel_valid;
  wire                 drain_busy = !(&eg_empty) || !(&eg_idle) || (|enq_valid) || (|rel_valid) || (|fr_valid) ||
                                    !free_idle;
  reg  [          1:0] drain_reg;

  always @(posedge clk) begin
    if (rst) drain_reg <= 2'd0;
    else if (drain_busy) drain_reg <= DRAIN_HOLD;
    else if (drain_reg != 2'd0) drain_reg <= drain_reg - 2'd1;
  end

  assign init_done = init_ok && !(flush_reg && drain_reg != 2'd0);

  // ---------------------------------------------------------------------------
  // Ingress: head FIFOs and cell writers
  // ---------------------------------------------------------------------------
  wire [      `TM_NPORT-1:0] und_valid;
  wire [   `TM_NPORT*CW-1:0] und_head;
  wire [      `TM_NPORT-1:0] und_done;
  wire [      `TM_NPORT-1:0] und_empty;
  wire [    `TM_NPORT*7-1:0] und_ncells;
  wire [      `TM_NPORT-1:0] und_held;
  wire [    `TM_NPORT*3-1:0] und_tag;
  wire [      `TM_NPORT-1:0] res_valid;
  wire [                3:0] res_bufmask;
  wire [                6:0] res_charge;
  wire [       16*REC_W-1:0] rec_bus;
  wire [      `TM_NPORT-1:0] ew_req;
  wire [   `TM_NPORT*CW-1:0] ew_head;
  wire [`TM_NPORT*END_W-1:0] ew_info;
  wire [      `TM_NPORT-1:0] ew_gnt;
  wire [                1:0] bp_holding;
  wire [                5:0] bp_tag;
  wire [          2*160-1:0] bp_meta;
  wire [                1:0] bp_go;
  wire [                1:0] bp_drop;
  wire [                1:0] b_valid;
  wire [   2*`TM_DATA_W-1:0] b_data;
  wire [   2*`TM_KEEP_W-1:0] b_keep;
  wire [                1:0] b_eof;
  wire [   2*`TM_STAT_W-1:0] b_status;
  wire [                1:0] b_pop;
  wire [                1:0] pc_req;
  wire [                6:0] ring_reserve;
  wire [                1:0] pc_gnt;

  assign s_start_grant = pc_gnt;

  genvar p;
  generate
    for (p = 0; p < `TM_NPORT; p = p + 1) begin : g_in
      localparam RING = (p < 2);

      // frame gating: rings start at a start of frame once initialized,
      // streams also need the precharge of a maximum frame
      reg  open_reg;
      reg  granted_reg;
      reg  cut_reg;
      wire fifo_full;
      wire fifo_last;
      wire sof = s_in_sof[p];
      wire eof = s_in_eof[p];
      wire ready = init_ok && !fifo_full && (open_reg || !sof || RING || granted_reg);
      wire beat = s_in_valid[p] && ready;

      // A ring has no flow control. A word inside a frame that finds only the
      // last FIFO word free is dropped with the rest of the frame's inner
      // words, and the frame's last beat takes that word and ends it bad.
      wire lose = RING && beat && open_reg && !sof && !eof && (fifo_last || cut_reg);
      wire push = beat && (open_reg || sof) && !lose;
      wire [`TM_STAT_W-1:0] cut_status = {{(`TM_STAT_W - 1) {1'b0}}, cut_reg} << `TM_STAT_TRUNC;
      wire [`TM_STAT_W-1:0] status = s_in_status[p*`TM_STAT_W+:`TM_STAT_W] | cut_status;

      // A return always gives back this grant, because no request is made
      // while an earlier frame's grant is held. A cancel alone leaves it, as
      // it may belong to an earlier frame whose first beat is not yet pushed.
      always @(posedge clk) begin
        if (rst) begin
          open_reg    <= 1'b0;
          granted_reg <= 1'b0;
          cut_reg     <= 1'b0;
        end else begin
          if (push) open_reg <= !eof;
          if (!RING && pc_gnt[p-2]) granted_reg <= 1'b1;
          if (!RING && s_start_return[p-2]) granted_reg <= 1'b0;
          if (!RING && push && sof) granted_reg <= 1'b0;
          if (lose) cut_reg <= 1'b1;
          if (push && eof) cut_reg <= 1'b0;
        end
      end

      assign s_in_ready[p] = !RING && ready;
      if (!RING) begin : g_pc
        assign pc_req[p-2] = init_ok && !granted_reg && !open_reg && !pc_gnt[p-2] &&
                             ((s_in_valid[p] && sof) || s_start_wait[p-2]);
      end

      // the writer reads only LEN of its port's decisions
      wire [`TM_DESC_W-1:0] dec_in = dec_desc[p*`TM_DESC_W+:`TM_DESC_W];
      wire                  dec_unused = &{1'b0, dec_in};

      wire [159:0] meta;
      if (RING) begin : g_meta
        assign meta = {s_in_raw[p*`TM_RAW_W+:`TM_RAW_W], s_in_ts[p*`TM_TIME_W+:`TM_TIME_W]};
      end else begin : g_nometa
        assign meta = 160'd0;
      end

      wire                  f_valid;
      wire [`TM_DATA_W-1:0] f_data;
      wire [`TM_KEEP_W-1:0] f_keep;
      wire                  f_sof;
      wire                  f_eof;
      wire [`TM_STAT_W-1:0] f_status;
      wire                  f_held;
      wire [           2:0] f_tag;
      wire [         159:0] f_meta;
      wire                  f_pop;
      wire                  hold_unused;
      wire [           2:0] tag_unused;
      wire [         159:0] meta_unused;
      wire                  b_valid_x;
      wire [`TM_DATA_W-1:0] b_data_x;
      wire [`TM_KEEP_W-1:0] b_keep_x;
      wire                  b_eof_x;
      wire [`TM_STAT_W-1:0] b_status_x;
      wire                  charge_valid_x;
      wire                  charge_cut_x;

      tm_head_fifo #(
          .BYPASS(RING)
      ) u_fifo (
          .clk       (clk),
          .rst       (rst),
          .in_valid  (push),
          .in_data   (s_in_data[p*`TM_DATA_W+:`TM_DATA_W]),
          .in_keep   (s_in_keep[p*`TM_KEEP_W+:`TM_KEEP_W]),
          .in_sof    (sof),
          .in_eof    (eof),
          .in_status (status),
          .in_meta   (meta),
          .in_full   (fifo_full),
          .in_last   (fifo_last),
          .w_valid   (f_valid),
          .w_data    (f_data),
          .w_keep    (f_keep),
          .w_sof     (f_sof),
          .w_eof     (f_eof),
          .w_status  (f_status),
          .w_held    (f_held),
          .w_tag     (f_tag),
          .w_meta    (f_meta),
          .w_pop     (f_pop),
          .bp_holding(hold_unused),
          .bp_tag    (tag_unused),
          .bp_meta   (meta_unused),
          .bp_go     (RING ? bp_go[p%2] : 1'b0),
          .bp_drop   (RING ? bp_drop[p%2] : 1'b0),
          .b_valid   (b_valid_x),
          .b_data    (b_data_x),
          .b_keep    (b_keep_x),
          .b_eof     (b_eof_x),
          .b_status  (b_status_x),
          .b_pop     (RING ? b_pop[p%2] : 1'b0)
      );

      if (RING) begin : g_bp
        assign bp_holding[p]                      = hold_unused;
        assign bp_tag[p*3+:3]                     = tag_unused;
        assign bp_meta[p*160+:160]                = meta_unused;
        assign b_valid[p]                         = b_valid_x;
        assign b_data[p*`TM_DATA_W+:`TM_DATA_W]   = b_data_x;
        assign b_keep[p*`TM_KEEP_W+:`TM_KEEP_W]   = b_keep_x;
        assign b_eof[p]                           = b_eof_x;
        assign b_status[p*`TM_STAT_W+:`TM_STAT_W] = b_status_x;
        assign charge_valid[p]                    = charge_valid_x;
        assign charge_cut[p]                      = charge_cut_x;
      end

      tm_cell_writer #(
          .PORT (p),
          .RING (RING),
          .END_W(END_W),
          .REC_W(REC_W)
      ) u_writer (
          .clk        (clk),
          .rst        (rst),
          .slot       (slot),
          .reserve    (ring_reserve),
          .f_valid    (f_valid),
          .f_data     (f_data),
          .f_keep     (f_keep),
          .f_sof      (f_sof),
          .f_eof      (f_eof),
          .f_status   (f_status),
          .f_held     (f_held),
          .f_tag      (f_tag),
          .f_meta     (f_meta),
          .f_pop      (f_pop),
          .bw_en      (w_en[p]),
          .bw_addr    (w_addr[p*CW+:CW]),
          .bw_data    (w_data[p*512+:512]),
          .bw_link    (w_link[p]),
          .bw_next    (w_next[p*CW+:CW]),
          .spare_valid(spare_valid[p]),
          .spare_cell (spare_cell[p*CW+:CW]),
          .spare_take (spare_take[p]),
          .res_valid  (res_valid[p]),
          .res_bufmask(res_bufmask),
          .res_charge (res_charge),
          .dec_valid  (dec_valid[p]),
          .dec_len    (dec_in[`TM_DESC_LEN]),
          .und_valid  (und_valid[p]),
          .und_head   (und_head[p*CW+:CW]),
          .und_done   (und_done[p]),
          .und_empty  (und_empty[p]),
          .und_ncells (und_ncells[p*7+:7]),
          .und_held   (und_held[p]),
          .und_tag    (und_tag[p*3+:3]),
          .rec_bus    (rec_bus[p*4*REC_W+:4*REC_W]),
          .ew_req     (ew_req[p]),
          .ew_head    (ew_head[p*CW+:CW]),
          .ew_info    (ew_info[p*END_W+:END_W]),
          .ew_gnt     (ew_gnt[p]),
          .fr_valid   (fr_valid[p]),
          .fr_head    (fr_head[p*CW+:CW]),
          .fr_tail    (fr_tail[p*CW+:CW]),
          .fr_ncells  (fr_ncells[p*7+:7]),
          .fr_ready   (fr_ready[p]),
          .charge_valid(charge_valid_x),
          .charge_cut  (charge_cut_x)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  wire [`TM_NPORT*`TM_NCLASS-1:0] adm_tail_drop;
  wire [`TM_NPORT*`TM_NCLASS-1:0] flush_drop;
  wire [             1:0] byp_ready;
  wire [             1:0] byp_go;
  wire [          DW-1:0] byp_desc;
  wire                    dw_valid;
  wire [          CW-1:0] dw_head;
  wire [        FD_W-1:0] dw_data;
  wire [             2:0] enq_class;
  wire [          CW-1:0] enq_head;
  wire                    sq_clr;
  wire [          CW-1:0] sq_clr_head;
  wire [`TM_NPORT*CW-1:0] rel_head;
  wire [`TM_NPORT*CW-1:0] rel_tail;
  wire [ `TM_NPORT*7-1:0] rel_ncells;
  wire [ `TM_NPORT*3-1:0] rel_class;
  wire [ `TM_NPORT*7-1:0] rel_charge;
  wire [   `TM_NPORT-1:0] rel_ready;
  wire [          CW-1:0] hold_head;
  wire                    hold_wait;
  wire                    hold_drop;
  wire [          CW-1:0] hold_head_host;
  wire                    hold_wait_host;
  wire                    hold_drop_host;

  tm_admit u_admit (
      .clk            (clk),
      .rst            (rst),
      .cfg_port_enable(cfg_port_enable),
      .cfg_max_len    (cfg_max_len),
      .cfg_store_ring (cfg_store_ring),
      .ring_reserve   (ring_reserve),
      .cfg_strict     (cfg_strict),
      .cfg_reserve    (cfg_reserve),
      .cfg_limit      (cfg_limit),
      .dec_valid      (dec_valid),
      .dec_desc       (dec_desc),
      .adm_valid      (adm_valid),
      .adm_drop       (adm_drop),
      .ev_tail_drop   (adm_tail_drop),
      .settle_valid   (settle_valid),
      .settle_port    (settle_port),
      .settle_gen     (settle_gen),
      .settle_ok      (settle_ok),
      .und_valid      (und_valid),
      .und_head       (und_head),
      .und_done       (und_done),
      .und_empty      (und_empty),
      .und_ncells     (und_ncells),
      .und_held       (und_held),
      .und_tag        (und_tag),
      .res_valid      (res_valid),
      .res_bufmask    (res_bufmask),
      .res_charge     (res_charge),
      .bp_holding     (bp_holding),
      .bp_tag         (bp_tag),
      .bp_go          (bp_go),
      .bp_drop        (bp_drop),
      .byp_ready      (byp_ready),
      .byp_go         (byp_go),
      .byp_desc       (byp_desc),
      .dw_valid       (dw_valid),
      .dw_head        (dw_head),
      .dw_data        (dw_data),
      .enq_valid      (enq_valid),
      .enq_class      (enq_class),
      .enq_head       (enq_head),
      .sq_clr         (sq_clr),
      .sq_clr_head    (sq_clr_head),
      .pc_req         (pc_req),
      .pc_class       (s_host_class),
      .pc_reach       (s_host_reach),
      .pc_cancel      (s_start_cancel),
      .pc_return      (s_start_return),
      .pc_gnt         (pc_gnt),
      .rel_valid      (rel_valid),
      .rel_head       (rel_head),
      .rel_tail       (rel_tail),
      .rel_ncells     (rel_ncells),
      .rel_class      (rel_class),
      .rel_charge     (rel_charge),
      .rel_ready      (rel_ready),
      .fr_valid       (fr_valid[`TM_NPORT]),
      .fr_head        (fr_head[`TM_NPORT*CW+:CW]),
      .fr_tail        (fr_tail[`TM_NPORT*CW+:CW]),
      .fr_ncells      (fr_ncells[`TM_NPORT*7+:7]),
      .fr_ready       (fr_ready[`TM_NPORT]),
      .hold_head      (hold_head),
      .hold_wait      (hold_wait),
      .hold_drop      (hold_drop),
      .hold_head_host (hold_head_host),
      .hold_wait_host (hold_wait_host),
      .hold_drop_host (hold_drop_host)
  );

  // ---------------------------------------------------------------------------
  // Frame store and sequence numbers
  // ---------------------------------------------------------------------------
  wire [   `TM_NPORT-1:0] dr_req;
  wire [`TM_NPORT*CW-1:0] dr_head;
  wire [   `TM_NPORT-1:0] dr_gnt;
  wire [   `TM_NPORT-1:0] dr_ack;
  wire [        FD_W-1:0] dr_data;
  wire [   `TM_NPORT-1:0] er_req;
  wire [`TM_NPORT*CW-1:0] er_head;
  wire [   `TM_NPORT-1:0] er_gnt;
  wire [   `TM_NPORT-1:0] er_ack;
  wire [       END_W-1:0] er_data;

  tm_frame_store #(
      .DESC_W(FD_W),
      .END_W (END_W)
  ) u_store (
      .clk     (clk),
      .rst     (rst),
      .dw_valid(dw_valid),
      .dw_head (dw_head),
      .dw_data (dw_data),
      .dr_req  (dr_req),
      .dr_head (dr_head),
      .dr_gnt  (dr_gnt),
      .dr_ack  (dr_ack),
      .dr_data (dr_data),
      .ew_req  (ew_req),
      .ew_head (ew_head),
      .ew_info (ew_info),
      .ew_gnt  (ew_gnt),
      .er_req  (er_req),
      .er_head (er_head),
      .er_gnt  (er_gnt),
      .er_ack  (er_ack),
      .er_data (er_data)
  );

  wire [1:0]    sq_req;
  wire [2*CW-1:0] sq_head;
  wire [2*48-1:0] sq_src;
  wire [1:0]    sq_gnt;
  wire [15:0]   sq_num;

  tm_seq_unit u_seq (
      .clk         (clk),
      .rst         (rst),
      .clr_valid   (sq_clr),
      .clr_head    (sq_clr_head),
      .req         (sq_req),
      .req_head    (sq_head),
      .req_src     (sq_src),
      .gnt         (sq_gnt),
      .num         (sq_num),
      .seq_take    (seq_take),
      .seq_take_src(seq_take_src),
      .seq_next    (seq_next)
  );

  // ---------------------------------------------------------------------------
  // Tail drop events
  // ---------------------------------------------------------------------------
  // The counters take one event a cycle, so an admission drop and a flush
  // drop of the same queue in one cycle leave the second one owed.
  genvar q;
  generate
    for (q = 0; q < `TM_NPORT * `TM_NCLASS; q = q + 1) begin : g_drop
      reg  [1:0] owed_reg;
      wire [2:0] events = {2'b00, adm_tail_drop[q]} + {2'b00, flush_drop[q]} + {1'b0, owed_reg};

      always @(posedge clk) begin
        if (rst) owed_reg <= 2'd0;
        else if (events == 3'd0) owed_reg <= 2'd0;
        else if (events > 3'd4) owed_reg <= 2'd3;
        else owed_reg <= events[1:0] - 2'd1;
      end

      assign ev_tail_drop[q] = (events != 3'd0);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Egresses
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < `TM_NPORT; e = e + 1) begin : g_eg
      localparam RING = (e < 2);
      localparam OTHER = 1 - (e % 2);

      wire [   `TM_NCLASS-1:0] q_nonempty;
      wire [   `TM_NCLASS-1:0] q_head_valid;
      wire [`TM_NCLASS*CW-1:0] q_head;
      wire                     q_empty;
      wire                     q_busy;
      wire                     deq_valid;
      wire [              2:0] deq_class;
      wire                     byp_ready_x;
      wire                     sq_req_x;
      wire [           CW-1:0] sq_head_x;
      wire [             47:0] sq_src_x;
      wire [           CW-1:0] hold_head_x;
      wire                     b_pop_x;
      wire                     loc_ready_x;
      wire [`TM_TC_DELTA_W-1:0] rd_delta_x;
      wire                     orphan_x;
      wire                     replace_x;

      tm_queue u_queue (
          .clk         (clk),
          .rst         (rst),
          .enq_valid   (enq_valid[e]),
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

      tm_egress #(
          .EG   (e),
          .END_W(END_W),
          .REC_W(REC_W),
          .FD_W (FD_W)
      ) u_egress (
          .clk         (clk),
          .rst         (rst),
          .cfg_strict  (cfg_strict[e*4+:4]),
          .cfg_quantum (cfg_quantum[e*`TM_NCLASS*16+:`TM_NCLASS*16]),
          .cfg_max_len (cfg_max_len),
          .cfg_tc_enable(RING ? cfg_tc_enable : 1'b0),
          .tc_flush    (RING ? tc_flush_reg : 1'b0),
          .flush       (flush_eg_reg[e]),
          .slot        (slot),
          .q_nonempty  (q_nonempty),
          .q_head_valid(q_head_valid),
          .q_head      (q_head),
          .q_empty     (q_empty),
          .q_busy      (q_busy),
          .deq_valid   (deq_valid),
          .deq_class   (deq_class),
          .r_en        (r_en[e]),
          .r_addr      (r_addr[e*CW+:CW]),
          .r_data      (r_data),
          .r_next      (r_next),
          .dr_req      (dr_req[e]),
          .dr_head     (dr_head[e*CW+:CW]),
          .dr_gnt      (dr_gnt[e]),
          .dr_ack      (dr_ack[e]),
          .dr_data     (dr_data),
          .er_req      (er_req[e]),
          .er_head     (er_head[e*CW+:CW]),
          .er_gnt      (er_gnt[e]),
          .er_ack      (er_ack[e]),
          .er_data     (er_data),
          .rec_bus     (rec_bus),
          .hold_head   (hold_head_x),
          .hold_wait   ((e == `TM_PORT_HOST) ? hold_wait_host : hold_wait),
          .hold_drop   ((e == `TM_PORT_HOST) ? hold_drop_host : hold_drop),
          .sq_req      (sq_req_x),
          .sq_head     (sq_head_x),
          .sq_src      (sq_src_x),
          .sq_gnt      (RING ? sq_gnt[e%2] : 1'b0),
          .sq_num      (sq_num),
          .rel_valid   (rel_valid[e]),
          .rel_head    (rel_head[e*CW+:CW]),
          .rel_tail    (rel_tail[e*CW+:CW]),
          .rel_ncells  (rel_ncells[e*7+:7]),
          .rel_class   (rel_class[e*3+:3]),
          .rel_charge  (rel_charge[e*7+:7]),
          .rel_ready   (rel_ready[e]),
          .byp_ready   (byp_ready_x),
          .byp_go      (RING ? byp_go[e%2] : 1'b0),
          .byp_desc    (byp_desc),
          .byp_meta    (RING ? bp_meta[OTHER*160+:160] : 160'd0),
          .b_valid     (RING ? b_valid[OTHER] : 1'b0),
          .b_data      (b_data[OTHER*`TM_DATA_W+:`TM_DATA_W]),
          .b_keep      (b_keep[OTHER*`TM_KEEP_W+:`TM_KEEP_W]),
          .b_eof       (b_eof[OTHER]),
          .b_status    (b_status[OTHER*`TM_STAT_W+:`TM_STAT_W]),
          .b_pop       (b_pop_x),
          .loc_valid   (RING ? s_loc_valid[e%2] : 1'b0),
          .loc_ready   (loc_ready_x),
          .loc_data    (s_loc_data[(e%2)*`TM_DATA_W+:`TM_DATA_W]),
          .loc_keep    (s_loc_keep[(e%2)*`TM_KEEP_W+:`TM_KEEP_W]),
          .loc_sof     (s_loc_sof[e%2]),
          .loc_eof     (s_loc_eof[e%2]),
          .loc_tag     (s_loc_tag[(e%2)*8+:8]),
          .loc_ts_req  (s_loc_ts_req[e%2]),
          .loc_edit    (s_loc_edit[e%2]),
          .cfg_tc_age  (cfg_tc_age),
          .tc_fill_valid(RING ? tc_fill_valid[e%2] : 1'b0),
          .tc_fill_idx (tc_fill_idx[(e%2)*`TM_TC_IDX_W+:`TM_TC_IDX_W]),
          .tc_fill_delta(tc_fill_delta[(e%2)*`TM_TC_DELTA_W+:`TM_TC_DELTA_W]),
          .tc_rd_valid (RING ? tc_rd_valid[e%2] : 1'b0),
          .tc_rd_idx   (tc_rd_idx[(e%2)*`TM_TC_IDX_W+:`TM_TC_IDX_W]),
          .tc_rd_delta (rd_delta_x),
          .ev_orphan   (orphan_x),
          .ev_replace  (replace_x),
          .ev_flush_drop(flush_drop[e*`TM_NCLASS+:`TM_NCLASS]),
          .m_valid     (m_eg_valid[e]),
          .m_ready     (m_eg_ready[e]),
          .m_data      (m_eg_data[e*`TM_DATA_W+:`TM_DATA_W]),
          .m_keep      (m_eg_keep[e*`TM_KEEP_W+:`TM_KEEP_W]),
          .m_sof       (m_eg_sof[e]),
          .m_eof       (m_eg_eof[e]),
          .m_status    (m_eg_status[e*`TM_STAT_W+:`TM_STAT_W]),
          .m_desc      (m_eg_desc[e*DW+:DW]),
          .m_ts        (m_eg_ts[e*`TM_TIME_W+:`TM_TIME_W]),
          .m_raw       (m_eg_raw[e*`TM_RAW_W+:`TM_RAW_W]),
          .idle        (eg_idle[e])
      );

      assign eg_empty[e] = q_empty;

      if (RING) begin : g_ring
        assign tc_rd_delta[e*`TM_TC_DELTA_W+:`TM_TC_DELTA_W] = rd_delta_x;
        assign ev_replace[e]     = replace_x;
        assign ev_orphan[e]      = orphan_x;
        assign byp_ready[e]      = byp_ready_x;
        assign sq_req[e]         = sq_req_x;
        assign sq_head[e*CW+:CW] = sq_head_x;
        assign sq_src[e*48+:48]  = sq_src_x;
        assign b_pop[OTHER]      = b_pop_x;
        assign s_loc_ready[e]    = loc_ready_x;
      end
      if (e == `TM_PORT_IL) begin : g_il
        assign hold_head = hold_head_x;
      end
      if (e == `TM_PORT_HOST) begin : g_host
        assign hold_head_host = hold_head_x;
      end
    end
  endgenerate

endmodule
