// =============================================================================
// tm_cell_writer.v : packs one ingress into cells, tracks its frames
// =============================================================================
`include "tm_defs.vh"

module tm_cell_writer #(
    parameter PORT  = 0,
    parameter RING  = 1,
    parameter END_W = `TM_CELL_W + 12 + `TM_STAT_W + 7,
    parameter REC_W = 2 + `TM_CELL_W + 7 + END_W
) (
    input wire clk,
    input wire rst,

    input wire [2:0] slot,

    // cells an undecided ring frame may take
    input wire [6:0] reserve,

    // head FIFO
    input  wire                  f_valid,
    input  wire [`TM_DATA_W-1:0] f_data,
    input  wire [`TM_KEEP_W-1:0] f_keep,
    input  wire                  f_sof,
    input  wire                  f_eof,
    input  wire [`TM_STAT_W-1:0] f_status,
    input  wire                  f_held,
    input  wire [           2:0] f_tag,
    input  wire [         159:0] f_meta,
    output wire                  f_pop,

    // cell and link write in this port's slot
    output wire                  bw_en,
    output wire [`TM_CELL_W-1:0] bw_addr,
    output wire [         511:0] bw_data,
    output wire                  bw_link,
    output wire [`TM_CELL_W-1:0] bw_next,

    input  wire                  spare_valid,
    input  wire [`TM_CELL_W-1:0] spare_cell,
    output wire                  spare_take,

    // admission result for the oldest undecided frame
    input wire       res_valid,
    input wire [3:0] res_bufmask,
    input wire [6:0] res_charge,

    // LEN of each decision of this port, in decision order
    input wire                 dec_valid,
    input wire [`TM_LEN_W-1:0] dec_len,

    // oldest undecided frame
    output wire                  und_valid,
    output wire [`TM_CELL_W-1:0] und_head,
    output wire                  und_done,
    output wire                  und_empty,
    output wire [           6:0] und_ncells,
    output wire                  und_held,
    output wire [           2:0] und_tag,

    // every open record, for the egress lookups
    output wire [4*REC_W-1:0] rec_bus,

    // end information write
    output wire                  ew_req,
    output wire [`TM_CELL_W-1:0] ew_head,
    output wire [     END_W-1:0] ew_info,
    input  wire                  ew_gnt,

    // frames no destination took
    output wire                  fr_valid,
    output wire [`TM_CELL_W-1:0] fr_head,
    output wire [`TM_CELL_W-1:0] fr_tail,
    output wire [           6:0] fr_ncells,
    input  wire                  fr_ready,

    // charge report of every decided ring frame, in record order
    output reg charge_valid,
    output reg charge_cut
);

  localparam CW = `TM_CELL_W;
  localparam NREC = 4;
  localparam TRUNC = 1 << `TM_STAT_TRUNC;
  localparam NLEN = 4;
  localparam LW = `TM_LEN_W;

  // ---------------------------------------------------------------------------
  // Frame records
  // ---------------------------------------------------------------------------
  reg  [           0:0] rec_valid                                    [0:NREC-1];
  reg  [        CW-1:0] rec_head                                     [0:NREC-1];
  reg                   rec_empty                                    [0:NREC-1];
  reg  [           6:0] rec_written                                  [0:NREC-1];
  reg  [           6:0] rec_ncells                                   [0:NREC-1];
  reg                   rec_done                                     [0:NREC-1];
  reg  [        CW-1:0] rec_tail                                     [0:NREC-1];
  reg  [          11:0] rec_len                                      [0:NREC-1];
  reg  [`TM_STAT_W-1:0] rec_status                                   [0:NREC-1];
  reg                   rec_decided                                  [0:NREC-1];
  reg  [           3:0] rec_bufmask                                  [0:NREC-1];
  reg  [           6:0] rec_charge                                   [0:NREC-1];
  reg                   rec_held                                     [0:NREC-1];
  reg  [           2:0] rec_tag                                      [0:NREC-1];
  reg                   rec_settled                                  [0:NREC-1];
  reg                   rec_cut                                      [0:NREC-1];
  reg                   rec_over                                     [0:NREC-1];
  reg  [        LW-1:0] rec_dec_len                                  [0:NREC-1];

  reg  [           2:0] rec_wp_reg;
  reg  [           2:0] rec_rp_reg;
  reg  [           2:0] rec_dp_reg;
  reg  [           2:0] rec_cp_reg;
  wire [           1:0] wp = rec_wp_reg[1:0];
  wire [           1:0] rp = rec_rp_reg[1:0];
  wire [           1:0] dp = rec_dp_reg[1:0];
  wire [           1:0] cp = rec_cp_reg[1:0];
  wire                  rec_full = (rec_wp_reg - rec_rp_reg) == NREC;

  // ---------------------------------------------------------------------------
  // LEN of the decisions still waiting for their admission results
  // ---------------------------------------------------------------------------
  // Admission answers the decisions of a port in order, one result each, and
  // holds at most three of them, so four entries never fill.
  reg  [        LW-1:0] len_fifo                                     [0:NLEN-1];
  reg  [           2:0] len_wp_reg;
  reg  [           2:0] len_rp_reg;
  wire [        LW-1:0] res_len = len_fifo[len_rp_reg[1:0]];

  // ---------------------------------------------------------------------------
  // Current frame and staging register
  // ---------------------------------------------------------------------------
  reg                   in_frame_reg;
  reg                   skip_reg;
  reg  [           1:0] cur_rec_reg;
  reg  [        CW-1:0] cur_cell_reg;
  reg  [           3:0] word_reg;
  reg  [         511:0] asm_reg;
  reg  [           6:0] ncells_reg;
  reg  [          11:0] nbytes_reg;
  reg  [           6:0] undecided_reg;

  reg                   stg_valid_reg;
  reg  [        CW-1:0] stg_addr_reg;
  reg  [         511:0] stg_data_reg;
  reg                   stg_link_reg;
  reg  [        CW-1:0] stg_next_reg;
  reg                   stg_last_reg;
  reg  [           1:0] stg_rec_reg;
  reg  [          11:0] stg_len_reg;
  reg  [`TM_STAT_W-1:0] stg_status_reg;
  reg  [           6:0] stg_ncells_reg;

  wire                  stg_write = stg_valid_reg && (slot == PORT);

  assign bw_en   = stg_write;
  assign bw_addr = stg_addr_reg;
  assign bw_data = stg_data_reg;
  assign bw_link = stg_link_reg;
  assign bw_next = stg_next_reg;

  // ---------------------------------------------------------------------------
  // Beat handling
  // ---------------------------------------------------------------------------
  // The charge counts from the cycle its result arrives, so no cell is taken
  // past it while the result is being recorded.
  wire res_cur = res_valid && (dp == cur_rec_reg);
  wire cur_decided = rec_decided[cur_rec_reg];
  wire cur_decided_now = cur_decided || res_cur;
  wire [6:0] cur_charge = cur_decided ? rec_charge[cur_rec_reg] : res_charge;
  wire cur_stop = in_frame_reg && !skip_reg && cur_decided &&
      (rec_bufmask[cur_rec_reg] == 4'd0 || rec_over[cur_rec_reg]);
  // A stream frame is bounded by its adapter, which cuts it at the MAX_LEN
  // of its first beat. A limit here from the live MAX_LEN would cut a frame
  // that the adapter passed after a write inside it.
  wire [6:0] cur_limit = (RING && cur_decided_now) ? cur_charge : 7'd127;
  wire reserve_ok = !RING || cur_decided_now || (undecided_reg < reserve);
  wire may_grow = (ncells_reg < cur_limit) && reserve_ok;
  wire start_ok = !RING || (undecided_reg < reserve);

  wire [2:0] keep_bytes = {2'b00, f_keep[0]} + f_keep[1] + f_keep[2] + f_keep[3];

  reg pop;
  reg take;
  reg new_rec;
  reg new_empty;
  reg stage;
  reg stage_last;
  reg stage_link;
  reg [`TM_STAT_W-1:0] stage_status;
  reg goto_skip;
  reg frame_end;
  reg [511:0] asm_next;
  reg [3:0] word_next;
  reg [CW-1:0] cell_next;
  reg [6:0] ncells_next;
  reg [11:0] nbytes_next;
  reg mark_empty_done;

  always @(*) begin
    pop             = 1'b0;
    take            = 1'b0;
    new_rec         = 1'b0;
    new_empty       = 1'b0;
    stage           = 1'b0;
    stage_last      = 1'b0;
    stage_link      = 1'b0;
    stage_status    = f_status;
    goto_skip       = 1'b0;
    frame_end       = 1'b0;
    asm_next        = asm_reg;
    word_next       = word_reg;
    cell_next       = cur_cell_reg;
    ncells_next     = ncells_reg;
    nbytes_next     = nbytes_reg;
    mark_empty_done = 1'b0;

    if (cur_stop) begin
      // no buffered destination: close the frame at the current cell
      if (!stg_valid_reg) begin
        stage        = 1'b1;
        stage_last   = 1'b1;
        stage_status = TRUNC;
        goto_skip    = 1'b1;
      end
    end else if (f_valid && skip_reg) begin
      pop = 1'b1;
      if (f_eof) begin
        frame_end = 1'b1;
        if (rec_empty[cur_rec_reg]) mark_empty_done = 1'b1;
      end
    end else if (f_valid && !in_frame_reg) begin
      if (!f_sof) begin
        pop = 1'b1;
      end else if (!rec_full && !start_ok) begin
        // reserve used up: the frame keeps its record but no cells
        pop       = 1'b1;
        new_rec   = 1'b1;
        new_empty = 1'b1;
        if (f_eof) mark_empty_done = 1'b1;
      end else if (!rec_full && spare_valid) begin
        pop               = 1'b1;
        take              = 1'b1;
        new_rec           = 1'b1;
        cell_next         = spare_cell;
        ncells_next       = 7'd1;
        asm_next[159:0]   = f_meta;
        asm_next[191:160] = f_data;
        word_next         = 4'd6;
        nbytes_next       = {9'd0, keep_bytes};
        if (f_eof) begin
          if (!stg_valid_reg) begin
            stage      = 1'b1;
            stage_last = 1'b1;
            frame_end  = 1'b1;
          end else begin
            pop     = 1'b0;
            take    = 1'b0;
            new_rec = 1'b0;
          end
        end
      end
    end else if (f_valid && in_frame_reg) begin
      asm_next[word_reg*32+:32] = f_data;
      nbytes_next               = nbytes_reg + {9'd0, keep_bytes};
      word_next                 = word_reg + 1'b1;
      if (f_eof) begin
        if (!stg_valid_reg) begin
          pop        = 1'b1;
          stage      = 1'b1;
          stage_last = 1'b1;
          frame_end  = 1'b1;
        end
      end else if (word_reg == 4'd15) begin
        if (!stg_valid_reg && !may_grow) begin
          pop          = 1'b1;
          stage        = 1'b1;
          stage_last   = 1'b1;
          stage_status = TRUNC;
          goto_skip    = 1'b1;
        end else if (!stg_valid_reg && spare_valid) begin
          pop         = 1'b1;
          take        = 1'b1;
          stage       = 1'b1;
          stage_link  = 1'b1;
          cell_next   = spare_cell;
          ncells_next = ncells_reg + 1'b1;
          word_next   = 4'd0;
        end
      end else begin
        pop = 1'b1;
      end
    end

    // a stalled beat leaves the assembly untouched
    if (!pop) begin
      asm_next    = asm_reg;
      word_next   = word_reg;
      cell_next   = cur_cell_reg;
      ncells_next = ncells_reg;
      nbytes_next = nbytes_reg;
    end
  end

  assign f_pop      = pop;
  assign spare_take = take;

  // ---------------------------------------------------------------------------
  // Retirement of the oldest record
  // ---------------------------------------------------------------------------
  wire [2:0] ret_end = RING ? rec_cp_reg : rec_wp_reg;
  wire ret_ready = (rec_rp_reg != ret_end) && rec_decided[rp] && rec_done[rp];
  wire ret_keep = rec_bufmask[rp] != 4'd0;
  assign ew_req    = ret_ready && !rec_empty[rp] && ret_keep;
  assign ew_head   = rec_head[rp];
  assign ew_info   = {rec_ncells[rp], rec_status[rp], rec_len[rp], rec_tail[rp]};
  assign fr_valid  = ret_ready && !rec_empty[rp] && !ret_keep;
  assign fr_head   = rec_head[rp];
  assign fr_tail   = rec_tail[rp];
  assign fr_ncells = rec_ncells[rp];
  wire retire = ret_ready && (rec_empty[rp] || (ret_keep ? ew_gnt : fr_ready));

  assign und_valid  = (rec_dp_reg != rec_wp_reg);
  assign und_head   = rec_head[dp];
  assign und_done   = rec_done[dp];
  assign und_empty  = rec_empty[dp];
  assign und_ncells = rec_ncells[dp];
  assign und_held   = rec_held[dp];
  assign und_tag    = rec_tag[dp];

  genvar g;
  generate
    for (g = 0; g < NREC; g = g + 1) begin : g_bus
      wire open_rec = rec_valid[g] && !rec_empty[g];
      assign rec_bus[g*REC_W+:REC_W] = {
        open_rec,
        rec_done[g],
        rec_head[g],
        rec_written[g],
        rec_ncells[g],
        rec_status[g],
        rec_len[g],
        rec_tail[g]
      };
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Charge check
  // ---------------------------------------------------------------------------
  // A frame decided after it took more cells than its charge has outgrown it
  // already. It is cut at its current cell, or marked bad if it has ended.
  wire res_over = RING && res_valid && (res_bufmask != 4'd0) && !rec_empty[dp] &&
      (rec_ncells[dp] > res_charge);
  wire report = RING && (rec_cp_reg != rec_dp_reg) && rec_settled[cp];
  wire report_kept = rec_bufmask[cp] != 4'd0;

  // ---------------------------------------------------------------------------
  // Length check
  // ---------------------------------------------------------------------------
  // A frame that ends longer than the LEN of its decision ends bad. It is
  // judged when its last cell is staged if its result has come by then, and
  // otherwise when the result comes, from the staged or written length. LEN is
  // 0, the frame's own length or its MAC's cut for a frame with no stated
  // length, so only a stated length can fail.
  wire [LW-1:0] end_limit = cur_decided ? rec_dec_len[cur_rec_reg] : res_len;
  wire stage_long = RING && stage && frame_end && !new_rec && cur_decided_now && (end_limit != {LW{1'b0}}) &&
      ({{(LW - 12) {1'b0}}, nbytes_next} > end_limit);
  wire staged_last = stg_valid_reg && stg_last_reg && (stg_rec_reg == dp);
  wire [11:0] known_len = rec_done[dp] ? rec_len[dp] : stg_len_reg;
  wire res_long = RING && res_valid && (res_len != {LW{1'b0}}) && !rec_empty[dp] && (rec_done[dp] || staged_last) &&
      ({{(LW - 12) {1'b0}}, known_len} > res_len);

  wire last_cut = rec_cut[stg_rec_reg] || ((res_over || res_long) && dp == stg_rec_reg);
  wire [`TM_STAT_W-1:0] last_status = last_cut ? (stg_status_reg | TRUNC) : stg_status_reg;

  // A frame that had outgrown its charge when its result came is closed at its
  // current cell, but its length is set to the bytes of its charged cells, so
  // every copy ends at the charge. The cells past it are freed with the frame.
  // No copy starts before the result, and the close is written within 10
  // cycles of it, so no copy has passed the charge of at least 108 bytes.
  wire [12:0] charge_bytes = {rec_charge[stg_rec_reg], 6'd0} - 13'd20;
  wire [11:0] charge_len = charge_bytes[12] ? 12'hFFF : charge_bytes[11:0];
  wire [11:0] last_len = rec_over[stg_rec_reg] ? charge_len : stg_len_reg;

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  wire alloc_undecided = RING && take && (new_rec || !cur_decided);
  wire alloc_to_dp = take && (new_rec ? (wp == dp) : (cur_rec_reg == dp));
  wire [1:0] new_idx = wp;

  integer r;
  always @(posedge clk) begin
    if (rst) begin
      rec_wp_reg    <= 3'd0;
      rec_rp_reg    <= 3'd0;
      rec_dp_reg    <= 3'd0;
      rec_cp_reg    <= 3'd0;
      len_wp_reg    <= 3'd0;
      len_rp_reg    <= 3'd0;
      charge_valid  <= 1'b0;
      charge_cut    <= 1'b0;
      in_frame_reg  <= 1'b0;
      skip_reg      <= 1'b0;
      stg_valid_reg <= 1'b0;
      undecided_reg <= 7'd0;
      for (r = 0; r < NREC; r = r + 1) rec_valid[r] <= 1'b0;
    end else begin
      asm_reg      <= asm_next;
      word_reg     <= word_next;
      cur_cell_reg <= cell_next;
      ncells_reg   <= ncells_next;
      nbytes_reg   <= nbytes_next;

      // frame start
      if (new_rec) begin
        rec_valid[new_idx]   <= 1'b1;
        rec_head[new_idx]    <= spare_cell;
        rec_empty[new_idx]   <= new_empty;
        rec_written[new_idx] <= 7'd0;
        rec_ncells[new_idx]  <= new_empty ? 7'd0 : 7'd1;
        rec_done[new_idx]    <= 1'b0;
        rec_decided[new_idx] <= 1'b0;
        rec_held[new_idx]    <= f_held;
        rec_tag[new_idx]     <= f_tag;
        rec_len[new_idx]     <= 12'd0;
        rec_status[new_idx]  <= {`TM_STAT_W{1'b0}};
        rec_tail[new_idx]    <= spare_cell;
        rec_settled[new_idx] <= new_empty || frame_end;
        rec_cut[new_idx]     <= 1'b0;
        rec_over[new_idx]    <= 1'b0;
        rec_wp_reg           <= rec_wp_reg + 1'b1;
        cur_rec_reg          <= new_idx;
        in_frame_reg         <= 1'b1;
        skip_reg             <= new_empty;
      end else if (take) begin
        rec_ncells[cur_rec_reg] <= ncells_next;
      end
      if (frame_end) begin
        in_frame_reg <= 1'b0;
        skip_reg     <= 1'b0;
      end
      if (goto_skip) skip_reg <= 1'b1;
      if (frame_end && !new_rec) rec_settled[cur_rec_reg] <= 1'b1;
      if (goto_skip) begin
        rec_settled[cur_rec_reg] <= 1'b1;
        rec_cut[cur_rec_reg]     <= 1'b1;
      end
      if (stage_long) rec_cut[cur_rec_reg] <= 1'b1;
      if (mark_empty_done) rec_done[new_rec?new_idx : cur_rec_reg] <= 1'b1;

      // staging
      if (stage) begin
        stg_valid_reg  <= 1'b1;
        stg_addr_reg   <= cur_cell_reg;
        stg_data_reg   <= asm_next;
        stg_link_reg   <= stage_link;
        stg_next_reg   <= cell_next;
        stg_last_reg   <= stage_last;
        stg_rec_reg    <= new_rec ? new_idx : cur_rec_reg;
        stg_len_reg    <= nbytes_next;
        stg_status_reg <= !stage_last ? {`TM_STAT_W{1'b0}} : stage_long ? (stage_status | TRUNC) : stage_status;
        stg_ncells_reg <= ncells_next;
        if (new_rec) stg_addr_reg <= spare_cell;
      end else if (stg_write) begin
        stg_valid_reg <= 1'b0;
      end

      if (stg_write) begin
        rec_written[stg_rec_reg] <= rec_written[stg_rec_reg] + 1'b1;
        if (stg_last_reg) begin
          rec_done[stg_rec_reg]   <= 1'b1;
          rec_tail[stg_rec_reg]   <= stg_addr_reg;
          rec_len[stg_rec_reg]    <= last_len;
          rec_status[stg_rec_reg] <= last_status;
          rec_ncells[stg_rec_reg] <= stg_ncells_reg;
        end
      end

      // decision
      if (res_valid) begin
        rec_decided[dp] <= 1'b1;
        rec_bufmask[dp] <= res_bufmask;
        rec_charge[dp]  <= res_charge;
        rec_dec_len[dp] <= res_len;
        rec_dp_reg      <= rec_dp_reg + 1'b1;
      end
      if (res_over) begin
        rec_cut[dp]  <= 1'b1;
        rec_over[dp] <= 1'b1;
      end
      if (res_long) rec_cut[dp] <= 1'b1;
      if ((res_over || res_long) && rec_done[dp]) rec_status[dp] <= rec_status[dp] | TRUNC;

      // LEN queue
      if (dec_valid) begin
        len_fifo[len_wp_reg[1:0]] <= dec_len;
        len_wp_reg                <= len_wp_reg + 1'b1;
      end
      if (res_valid) len_rp_reg <= len_rp_reg + 1'b1;

      undecided_reg <= undecided_reg + (alloc_undecided && !(res_valid && alloc_to_dp) ? 7'd1 : 7'd0)
                     - (res_valid && RING ? rec_ncells[dp] : 7'd0);

      // charge report
      charge_valid <= report;
      charge_cut   <= report && report_kept && rec_cut[cp];
      if (report) rec_cp_reg <= rec_cp_reg + 1'b1;

      if (retire) begin
        rec_valid[rp] <= 1'b0;
        rec_rp_reg    <= rec_rp_reg + 1'b1;
      end
    end
  end

endmodule
