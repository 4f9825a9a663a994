// =============================================================================
// tm_dup_once_chk.sv : one delivery per source and number, read-only LOOKUP
// =============================================================================
`include "tm_defs.vh"

module tm_dup_once_chk (
    input wire clk,
    input wire rst,
    input wire init_done,

    input wire [                2*48-1:0] lk_src,
    input wire [                2*16-1:0] lk_seq,
    input wire [                     1:0] lk_take,
    input wire [                     1:0] lk_final,
    input wire [                     1:0] vd_valid,
    input wire [           `TM_VD_W-1:0] vd_code,
    input wire [         `TM_PORT_W-1:0] vd_wait_port,
    input wire [          `TM_GEN_W-1:0] vd_wait_gen,
    input wire [                     1:0] fate_valid,
    input wire [                     1:0] fate_ok,
    input wire                            settle_valid,
    input wire [         `TM_PORT_W-1:0] settle_port,
    input wire [          `TM_GEN_W-1:0] settle_gen,
    input wire                            settle_ok,
    input wire                            ev_evict,
    input wire                            sweep_start,

    // interlink LOOKUP: an injection is a NEW verdict, or a DEFER whose
    // settlement says no ring copy took the number; several DEFERs may wait
    input wire                            il_take,
    input wire [                    47:0] il_src,
    input wire [                    15:0] il_seq,
    input wire                            il_vd_valid,
    input wire [         `TM_GEN_W-1:0] il_vd_gen,

    input wire       table_write,
    input wire       s3_valid,
    input wire [1:0] s3_kind,
    input wire       s3_final_new
);

  localparam RECENT = 16;
  localparam [1:0] K_LOOKUP = 2'd0;

  // ---------------------------------------------------------------------------
  // LOOKUP never writes a row or the stash
  // ---------------------------------------------------------------------------
  a_lookup_read_only :
  assert property (@(posedge clk) disable iff (rst)
      init_done && table_write |-> s3_valid && (s3_kind != K_LOOKUP || s3_final_new))
  else $error("tm_dup_once_chk: table written by a ring LOOKUP or a LOOKUP that was not new");

  // ---------------------------------------------------------------------------
  // Ring A and B frames: verdict and fate in either order
  // ---------------------------------------------------------------------------
  reg [          47:0] src_reg    [0:1];
  reg [          15:0] seq_reg    [0:1];
  reg [           1:0] code_ok_reg;
  reg [`TM_VD_W-1:0]   code_reg   [0:1];
  reg [           1:0] fated_reg;
  reg [           1:0] good_reg;
  reg [           1:0] before_sweep_reg;
  reg [           1:0] final_reg;

  // a deferred frame, from its verdict until both its own fate and the
  // settlement it names are known; four per port
  localparam NDEF = 8;
  reg [      NDEF-1:0] w_valid;
  reg [      NDEF-1:0] w_current;
  reg [      NDEF-1:0] w_settled;
  reg [      NDEF-1:0] w_failed;
  reg [      NDEF-1:0] w_fated;
  reg [      NDEF-1:0] w_good;
  reg [          47:0] w_src      [0:NDEF-1];
  reg [          15:0] w_seq      [0:NDEF-1];
  reg [`TM_PORT_W-1:0] w_port     [0:NDEF-1];
  reg [ `TM_GEN_W-1:0] w_gen      [0:NDEF-1];
  reg                  full_reg;
  integer              j;
  reg                  placed;

  // deliveries of the last 2^16 cycles, cleared when an entry is evicted
  reg [RECENT-1:0] used_reg;
  reg [      47:0] d_src   [0:RECENT-1];
  reg [      15:0] d_seq   [0:RECENT-1];
  reg [      16:0] d_age   [0:RECENT-1];
  reg [       2:0] d_how   [0:RECENT-1];
  reg [       3:0] d_wp_reg;

  reg              twice_reg;
  reg [      47:0] twice_src_reg;
  reg [      15:0] twice_seq_reg;
  reg [       2:0] twice_first_reg;
  reg [       2:0] twice_then_reg;
  reg [      16:0] twice_ago_reg;

  // the interlink frame in flight and its deferrals until their settlements;
  // a deferral from before a sweep is followed only to its settlement
  localparam NIL = `TM_IL_DEFER;
  reg              il_open_reg;
  reg [      47:0] il_src_reg;
  reg [      15:0] il_seq_reg;
  reg [   NIL-1:0] v_valid;
  reg [   NIL-1:0] v_old;
  reg [      47:0] v_src      [0:NIL-1];
  reg [      15:0] v_seq      [0:NIL-1];
  reg [`TM_GEN_W-1:0] v_gen   [0:NIL-1];
  reg              v_matched;
  reg              il_full_reg;
  reg              il_twin_reg;
  reg              il_stray_reg;

  integer p;
  integer k;
  reg [`TM_VD_W-1:0] code;
  reg                known;
  reg                fated;
  reg                good;
  reg                now;
  reg                deliver;
  reg [        47:0] dsrc;
  reg [        15:0] dseq;

  // how: port in bit 0, bit 1 set for a deferred copy after its settlement,
  // bit 2 for an interlink injection
  task automatic record(input [47:0] src, input [15:0] seq, input [2:0] how);
    begin
      for (k = 0; k < RECENT; k = k + 1) begin
        if (used_reg[k] && d_src[k] == src && d_seq[k] == seq) begin
          twice_reg       <= 1'b1;
          twice_src_reg   <= src;
          twice_seq_reg   <= seq;
          twice_first_reg <= d_how[k];
          twice_then_reg  <= how;
          twice_ago_reg   <= d_age[k];
        end
      end
      used_reg[d_wp_reg] = 1'b1;
      d_src[d_wp_reg]    = src;
      d_seq[d_wp_reg]    = seq;
      d_age[d_wp_reg]    = 17'd0;
      d_how[d_wp_reg]    = how;
      d_wp_reg           = d_wp_reg + 1'b1;
    end
  endtask

  always @(posedge clk) begin
    twice_reg    <= 1'b0;
    full_reg     <= 1'b0;
    il_full_reg  <= 1'b0;
    il_twin_reg  <= 1'b0;
    il_stray_reg <= 1'b0;
    if (rst) begin
      code_ok_reg = 2'b00;
      fated_reg   = 2'b00;
      w_valid     = {NDEF{1'b0}};
      used_reg    = {RECENT{1'b0}};
      d_wp_reg    = 4'd0;
      il_open_reg = 1'b0;
      v_valid     = {NIL{1'b0}};
      before_sweep_reg = 2'b00;
      final_reg   = 2'b00;
    end else begin
      for (k = 0; k < RECENT; k = k + 1) begin
        if (d_age[k][16]) used_reg[k] = 1'b0;
        else d_age[k] = d_age[k] + 1'b1;
      end
      if (ev_evict) used_reg = {RECENT{1'b0}};

      // a sweep starts a new mode: what was looked up before it is not followed
      if (sweep_start) begin
        used_reg         = {RECENT{1'b0}};
        w_valid          = {NDEF{1'b0}};
        before_sweep_reg = 2'b11;
        il_open_reg      = 1'b0;
        v_old            = v_old | v_valid;
      end

      // interlink: how 3'b100 stands for an injection; each deferral is
      // settled once
      if (settle_valid && settle_port == `TM_PORT_IL) begin
        v_matched = 1'b0;
        for (j = 0; j < NIL; j = j + 1) begin
          if (v_valid[j] && v_gen[j] == settle_gen && !v_matched) begin
            v_matched  = 1'b1;
            v_valid[j] = 1'b0;
            if (!settle_ok && !v_old[j]) record(v_src[j], v_seq[j], 3'b100);
          end
        end
        if (!v_matched) il_stray_reg <= 1'b1;
      end
      if (il_vd_valid && il_open_reg) begin
        il_open_reg = 1'b0;
        if (vd_code == `TM_VD_NEW) record(il_src_reg, il_seq_reg, 3'b100);
        if (vd_code == `TM_VD_DEFER) begin
          placed = 1'b0;
          for (j = 0; j < NIL; j = j + 1) begin
            if (v_valid[j] && v_gen[j] == il_vd_gen) il_twin_reg <= 1'b1;
          end
          for (j = 0; j < NIL; j = j + 1) begin
            if (!v_valid[j] && !placed) begin
              placed     = 1'b1;
              v_valid[j] = 1'b1;
              v_old[j]   = 1'b0;
              v_src[j]   = il_src_reg;
              v_seq[j]   = il_seq_reg;
              v_gen[j]   = il_vd_gen;
            end
          end
          if (!placed) il_full_reg <= 1'b1;
        end
      end
      if (il_take) begin
        il_open_reg = 1'b1;
        il_src_reg  = il_src;
        il_seq_reg  = il_seq;
      end

      // settlements of the frames that deferred copies name
      for (j = 0; j < NDEF; j = j + 1) begin
        if (w_valid[j] && !w_settled[j] && settle_valid && settle_port == w_port[j] &&
            settle_gen == w_gen[j]) begin
          w_settled[j] = 1'b1;
          w_failed[j]  = !settle_ok;
        end
      end

      for (p = 0; p < 2; p = p + 1) begin
        code  = vd_valid[p] ? vd_code : code_reg[p];
        known = vd_valid[p] || code_ok_reg[p];
        fated = fate_valid[p] || fated_reg[p];
        good  = (fate_valid[p] && !fated_reg[p]) ? fate_ok[p] : good_reg[p];
        now   = (vd_valid[p] && !code_ok_reg[p]) || (fate_valid[p] && !fated_reg[p]);
        if (known && fated && now && good && code == `TM_VD_NEW && !before_sweep_reg[p] && !final_reg[p])
          record(src_reg[p], seq_reg[p], {2'b00, p[0]});

        // a final LOOKUP is delivered by its NEW verdict alone
        if (vd_valid[p] && !code_ok_reg[p] && final_reg[p] && vd_code == `TM_VD_NEW && !before_sweep_reg[p])
          record(src_reg[p], seq_reg[p], {2'b00, p[0]});

        // a DEFER opens a record that follows the frame's own fate
        if (vd_valid[p] && !code_ok_reg[p] && vd_code == `TM_VD_DEFER && !before_sweep_reg[p]) begin
          placed = 1'b0;
          for (j = p * NDEF / 2; j < (p + 1) * NDEF / 2; j = j + 1) begin
            if (!w_valid[j] && !placed) begin
              placed       = 1'b1;
              w_valid[j]   = 1'b1;
              w_current[j] = 1'b1;
              w_settled[j] = 1'b0;
              w_fated[j]   = fated;
              w_good[j]    = good;
              w_src[j]     = src_reg[p];
              w_seq[j]     = seq_reg[p];
              w_port[j]    = vd_wait_port;
              w_gen[j]     = vd_wait_gen;
            end
          end
          if (!placed) full_reg <= 1'b1;
        end
        for (j = p * NDEF / 2; j < (p + 1) * NDEF / 2; j = j + 1) begin
          if (w_valid[j] && w_current[j] && fate_valid[p] && !fated_reg[p]) begin
            w_fated[j] = 1'b1;
            w_good[j]  = fate_ok[p];
          end
        end

        if (vd_valid[p]) begin
          code_ok_reg[p] = 1'b1;
          code_reg[p]    = vd_code;
        end
        if (fate_valid[p] && !fated_reg[p]) begin
          fated_reg[p] = 1'b1;
          good_reg[p]  = fate_ok[p];
        end

        // a request taken in this cycle is the next frame, after any fate or
        // verdict of the current one
        if (lk_take[p]) begin
          src_reg[p]     = lk_src[p*48+:48];
          seq_reg[p]     = lk_seq[p*16+:16];
          code_ok_reg[p] = 1'b0;
          fated_reg[p]   = 1'b0;
          final_reg[p]   = lk_final[p];
          before_sweep_reg[p] = 1'b0;
          for (j = p * NDEF / 2; j < (p + 1) * NDEF / 2; j = j + 1) w_current[j] = 1'b0;
        end
      end

      // a deferred copy with a good fate is delivered when its first copy failed
      for (j = 0; j < NDEF; j = j + 1) begin
        if (w_valid[j] && w_fated[j] && !w_good[j]) w_valid[j] = 1'b0;
        else if (w_valid[j] && w_fated[j] && w_settled[j]) begin
          w_valid[j] = 1'b0;
          if (w_failed[j]) record(w_src[j], w_seq[j], {2'b01, j >= NDEF / 2});
        end
      end
    end
  end

  a_deliver_once :
  assert property (@(posedge clk) disable iff (rst) !twice_reg)
  else
    $error(
        "tm_dup_once_chk: source %h number %0d delivered or injected twice (how %0d, then how %0d %0d cycles later)",
        twice_src_reg, twice_seq_reg, twice_first_reg, twice_then_reg, twice_ago_reg);

  a_defer_room :
  assert property (@(posedge clk) disable iff (rst) !full_reg)
  else $error("tm_dup_once_chk: more than four deferred frames open on one port");

  a_il_defer_limit :
  assert property (@(posedge clk) disable iff (rst) !il_full_reg)
  else $error("tm_dup_once_chk: more than TM_IL_DEFER interlink deferrals open");

  a_il_gen_unique :
  assert property (@(posedge clk) disable iff (rst) !il_twin_reg)
  else $error("tm_dup_once_chk: two open interlink deferrals share a generation");

  a_il_settled_once :
  assert property (@(posedge clk) disable iff (rst) !il_stray_reg)
  else $error("tm_dup_once_chk: interlink settlement that names no open deferral");

endmodule

bind tm_dup_table tm_dup_once_chk u_once_chk (
    .clk         (clk),
    .rst         (rst),
    .init_done   (init_done),
    .lk_src      (lk_src[95:0]),
    .lk_seq      (lk_seq[31:0]),
    .lk_take     (lk_valid[1:0] & lk_ready[1:0]),
    .lk_final    (lk_final[1:0]),
    .vd_valid    (vd_valid[1:0]),
    .vd_code     (vd_code[`TM_VD_W-1:0]),
    .vd_wait_port(vd_wait_port[`TM_PORT_W-1:0]),
    .vd_wait_gen (vd_wait_gen[`TM_GEN_W-1:0]),
    .fate_valid  (fate_valid[1:0]),
    .fate_ok     (fate_ok[1:0]),
    .settle_valid(settle_valid),
    .settle_port (settle_port),
    .settle_gen  (settle_gen),
    .settle_ok   (settle_ok),
    .ev_evict    (ev_evict),
    .sweep_start (sweep_start),
    .il_take     (lk_valid[`TM_PORT_IL] && lk_ready[`TM_PORT_IL]),
    .il_src      (lk_src[2*48+:48]),
    .il_seq      (lk_seq[2*16+:16]),
    .il_vd_valid (vd_valid[`TM_PORT_IL]),
    .il_vd_gen   (vd_gen[2*`TM_GEN_W+:`TM_GEN_W]),
    .table_write (wr_bank0 || wr_bank1 || st_wr),
    .s3_valid    (s3_valid_reg),
    .s3_kind     (s3_kind_reg),
    .s3_final_new(s3_final_reg && final_new)
);
