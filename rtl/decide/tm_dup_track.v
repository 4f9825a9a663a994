// =============================================================================
// tm_dup_track.v : in-flight frames, commit queue, settlements, suppression
// =============================================================================
`include "tm_defs.vh"

module tm_dup_track (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_suppress_age,

    // table sweep restarted: nothing looked up so far is committed
    input wire flush,

    // LOOKUP issue
    input  wire                          lk_issue,
    input  wire [        `TM_PORT_W-1:0] lk_port,
    input  wire [                  47:0] lk_src,
    input  wire [                  15:0] lk_seq,
    output wire [`TM_NREQ*`TM_GEN_W-1:0] gen,

    // fates
    input wire [`TM_NREQ-1:0] fate_valid,
    input wire [`TM_NREQ-1:0] fate_ok,

    // a ring LOOKUP judged stale in stage 3
    input wire                  stale_mark,
    input wire [`TM_PORT_W-1:0] stale_port,
    input wire [ `TM_GEN_W-1:0] stale_gen,

    // COMMIT queue head
    output wire                  commit_req,
    output wire [`TM_PORT_W-1:0] commit_port,
    output wire [          47:0] commit_src,
    output wire [          15:0] commit_seq,
    output wire                  commit_void,
    input  wire                  commit_issue,

    // deferred interlink frame: load from stage 3, record write
    input  wire                  il_defer,
    input  wire [          47:0] il_src,
    input  wire [          15:0] il_seq,
    input  wire [ `TM_GEN_W-1:0] il_gen,
    input  wire [           1:0] il_mask,
    input  wire                  il_taken,
    output wire                  held_valid,
    output wire [          47:0] held_src,
    output wire [          15:0] held_seq,
    output wire                  record_req,
    input  wire                  record_issue,

    // compare of a LOOKUP against the other requesters
    input  wire [`TM_PORT_W-1:0] cmp_port,
    input  wire [          47:0] cmp_src,
    input  wire [          15:0] cmp_seq,
    output wire [           1:0] cmp_wmask,
    output reg  [`TM_PORT_W-1:0] cmp_wport,
    output reg  [ `TM_GEN_W-1:0] cmp_wgen,
    output wire                  cmp_good,
    output wire                  cmp_supp,

    // settlement broadcast
    output reg                  settle_valid,
    output reg [`TM_PORT_W-1:0] settle_port,
    output reg [ `TM_GEN_W-1:0] settle_gen,
    output reg                  settle_ok
);

  localparam NREQ = `TM_NREQ;
  localparam GEN_W = `TM_GEN_W;
  localparam QUEUE = 4;
  localparam SUPP = 8;
  localparam TIME_W = 27;

  integer             p;
  integer             i;

  // ---------------------------------------------------------------------------
  // In-flight and committing registers
  // ---------------------------------------------------------------------------
  // The interlink never holds an in-flight register, because its frame is
  // final when it asks. A frame judged stale (or looked up before a sweep)
  // stays in flight for its settlement, but is never waited on or committed.
  reg     [ NREQ-1:0] pend_valid_reg;
  reg     [ NREQ-1:0] pend_stale_reg;
  reg     [     47:0] pend_src_reg                       [0:NREQ-1];
  reg     [     15:0] pend_seq_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] pend_gen_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] gen_reg                            [0:NREQ-1];
  reg     [ NREQ-1:0] good_valid_reg;
  reg     [ NREQ-1:0] good_void_reg;
  reg     [     47:0] good_src_reg                       [0:NREQ-1];
  reg     [     15:0] good_seq_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] good_gen_reg                       [0:NREQ-1];

  wire    [ NREQ-1:0] fate = fate_valid & pend_valid_reg;
  wire    [ NREQ-1:0] pend_stale;
  wire    [ NREQ-1:0] good_void;
  wire    [ NREQ-1:0] keep = fate & fate_ok & ~pend_stale;

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_stale
      assign pend_stale[g] = pend_stale_reg[g] ||
          (stale_mark && stale_port == g && pend_gen_reg[g] == stale_gen);
      assign good_void[g] = good_void_reg[g] ||
          (stale_mark && stale_port == g && good_gen_reg[g] == stale_gen);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= {NREQ{1'b0}};
      pend_stale_reg <= {NREQ{1'b0}};
      good_valid_reg <= {NREQ{1'b0}};
      good_void_reg  <= {NREQ{1'b0}};
      for (p = 0; p < NREQ; p = p + 1) gen_reg[p] <= {GEN_W{1'b0}};
    end else begin
      pend_stale_reg <= pend_stale | {NREQ{flush}};
      good_void_reg  <= good_void;
      for (p = 0; p < NREQ; p = p + 1) begin
        if (fate[p]) begin
          pend_valid_reg[p] <= 1'b0;
          if (keep[p]) begin
            good_valid_reg[p] <= 1'b1;
            good_void_reg[p]  <= 1'b0;
          end
        end
        if (lk_issue && lk_port == p[1:0]) begin
          pend_valid_reg[p] <= p[1:0] != `TM_PORT_IL;
          pend_stale_reg[p] <= 1'b0;
          gen_reg[p]        <= gen_reg[p] + 1'b1;
        end
      end
      for (p = 0; p < NREQ; p = p + 1) begin
        if (commit_issue && commit_port == p[1:0]) good_valid_reg[p] <= 1'b0;
      end
      if (flush) good_valid_reg <= {NREQ{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NREQ; p = p + 1) begin
      if (keep[p]) begin
        good_src_reg[p] <= pend_src_reg[p];
        good_seq_reg[p] <= pend_seq_reg[p];
        good_gen_reg[p] <= pend_gen_reg[p];
      end
      if (lk_issue && lk_port == p[1:0]) begin
        pend_src_reg[p] <= lk_src;
        pend_seq_reg[p] <= lk_seq;
        pend_gen_reg[p] <= gen_reg[p];
      end
    end
  end

  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_gen
      assign gen[g*GEN_W+:GEN_W] = gen_reg[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // COMMIT queue in fate order
  // ---------------------------------------------------------------------------
  reg [2*QUEUE-1:0] queue_reg;
  reg [        2:0] count_reg;
  reg [2*QUEUE-1:0] queue_next;
  reg [        2:0] count_next;

  always @(*) begin
    queue_next = queue_reg;
    count_next = count_reg;
    if (commit_issue) begin
      queue_next = {2'b00, queue_reg[2*QUEUE-1:2]};
      count_next = count_reg - 3'd1;
    end
    for (p = 0; p < NREQ; p = p + 1) begin
      if (keep[p]) begin
        queue_next[2*count_next[1:0]+:2] = p[1:0];
        count_next = count_next + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      queue_reg <= {2 * QUEUE{1'b0}};
      count_reg <= 3'd0;
    end else begin
      queue_reg <= queue_next;
      count_reg <= count_next;
    end
  end

  assign commit_req  = count_reg != 3'd0;
  assign commit_port = queue_reg[1:0];
  reg [47:0] head_src;
  reg [15:0] head_seq;

  always @(*) begin
    head_src = good_src_reg[0];
    head_seq = good_seq_reg[0];
    for (p = 1; p < NREQ; p = p + 1) begin
      if (commit_port == p[1:0]) begin
        head_src = good_src_reg[p];
        head_seq = good_seq_reg[p];
      end
    end
  end

  assign commit_src  = head_src;
  assign commit_seq  = head_seq;
  assign commit_void = good_void[commit_port];

  // ---------------------------------------------------------------------------
  // Deferred interlink frame
  // ---------------------------------------------------------------------------
  // The frame waits for every ring copy that was in flight at its compare. The
  // first good one takes the number and the frame is dropped. When all have
  // failed, it is sent and recorded on both paths through the interlink
  // side's place.
  reg         held_valid_reg;
  reg         held_rec_reg;
  reg         held_norec_reg;
  reg  [ 1:0] held_mask_reg;
  reg         held_taken_reg;
  reg  [47:0] held_src_reg;
  reg  [15:0] held_seq_reg;
  reg  [GEN_W-1:0] held_gen_reg;

  wire [ 1:0] ring_fate = fate[1:0];
  wire [ 1:0] ring_good = fate[1:0] & fate_ok[1:0];
  wire        held_wait = held_valid_reg && !held_rec_reg;
  wire        held_done = held_wait && (held_taken_reg || held_mask_reg == 2'b00);
  wire        held_drop = held_done && held_taken_reg;
  wire        held_send = held_done && !held_taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= 1'b0;
      held_rec_reg   <= 1'b0;
    end else if (il_defer) begin
      held_valid_reg <= 1'b1;
      held_rec_reg   <= 1'b0;
    end else if (held_drop || (held_send && held_norec_reg) || (held_rec_reg && record_issue)) begin
      held_valid_reg <= 1'b0;
      held_rec_reg   <= 1'b0;
    end else if (held_send) begin
      held_rec_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (il_defer) begin
      held_mask_reg  <= il_mask & ~ring_fate;
      held_taken_reg <= il_taken || |(il_mask & ring_good);
      held_norec_reg <= flush;
      held_src_reg   <= il_src;
      held_seq_reg   <= il_seq;
      held_gen_reg   <= il_gen;
    end else begin
      held_mask_reg  <= held_mask_reg & ~ring_fate;
      held_taken_reg <= held_taken_reg || |(held_mask_reg & ring_good);
      if (flush) held_norec_reg <= 1'b1;
    end
  end

  assign held_valid = held_valid_reg;
  assign held_src   = held_src_reg;
  assign held_seq   = held_seq_reg;
  assign record_req = held_rec_reg;

  // ---------------------------------------------------------------------------
  // Settlements
  // ---------------------------------------------------------------------------
  reg [ NREQ-1:0] due_reg;
  reg [GEN_W-1:0] due_gen_reg[0:NREQ-1];
  reg [ NREQ-1:0] due_ok_reg;
  reg [ NREQ-1:0] send;

  always @(*) begin
    send = {NREQ{1'b0}};
    for (p = NREQ - 1; p >= 0; p = p - 1) begin
      if (due_reg[p]) begin
        send    = {NREQ{1'b0}};
        send[p] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      due_reg      <= {NREQ{1'b0}};
      settle_valid <= 1'b0;
    end else begin
      due_reg      <= (due_reg & ~send) | fate | {held_done, {(NREQ - 1) {1'b0}}};
      settle_valid <= |send;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fate[p]) begin
        due_gen_reg[p] <= pend_gen_reg[p];
        due_ok_reg[p]  <= fate_ok[p];
      end
      if (p[1:0] == `TM_PORT_IL && held_done) begin
        due_gen_reg[p] <= held_gen_reg;
        due_ok_reg[p]  <= held_taken_reg;
      end
      if (send[p]) begin
        settle_port <= p[`TM_PORT_W-1:0];
        settle_gen  <= due_gen_reg[p];
        settle_ok   <= due_ok_reg[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Suppression list
  // ---------------------------------------------------------------------------
  // Entries are written in turn, so the slot under the pointer always holds
  // the oldest write and a full list loses exactly that one.
  reg  [      SUPP-1:0] supp_valid_reg;
  reg  [`TM_PORT_W-1:0] supp_port_reg                                [0:SUPP-1];
  reg  [          47:0] supp_src_reg                                 [0:SUPP-1];
  reg  [          15:0] supp_seq_reg                                 [0:SUPP-1];
  reg  [    TIME_W-1:0] supp_time_reg                                [0:SUPP-1];
  reg  [           2:0] supp_ptr_reg;
  reg  [    TIME_W-1:0] cycle_reg;

  // The configuration is taken through a register to keep it off the write path.
  reg  [    TIME_W-1:0] lifetime_reg;
  reg                   supp_on_reg;
  wire [      NREQ-1:0] fail = fate & ~fate_ok & {NREQ{supp_on_reg}};

  // Failed fates are staged for one cycle so that the fate inputs do not
  // reach the slot pointer. The entry keeps the fate's own cycle.
  reg  [      NREQ-1:0] fail_reg;
  reg  [          47:0] fail_src_reg                                 [0:NREQ-1];
  reg  [          15:0] fail_seq_reg                                 [0:NREQ-1];
  reg  [    TIME_W-1:0] fail_time_reg;

  always @(posedge clk) begin
    if (rst) fail_reg <= {NREQ{1'b0}};
    else fail_reg <= fail;
  end

  always @(posedge clk) begin
    fail_time_reg <= cycle_reg;
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fail[p]) begin
        fail_src_reg[p] <= pend_src_reg[p];
        fail_seq_reg[p] <= pend_seq_reg[p];
      end
    end
  end

  always @(posedge clk) begin
    lifetime_reg <= {1'b0, cfg_suppress_age, 10'd0};
    supp_on_reg  <= cfg_suppress_age != 16'd0;
  end

  always @(posedge clk) begin : supp_state
    reg [2:0] slot;
    if (rst) begin
      supp_valid_reg <= {SUPP{1'b0}};
      supp_ptr_reg   <= 3'd0;
      cycle_reg      <= {TIME_W{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      for (i = 0; i < SUPP; i = i + 1) begin
        if (flush || cycle_reg - supp_time_reg[i] >= lifetime_reg) supp_valid_reg[i] <= 1'b0;
      end
      slot = supp_ptr_reg;
      for (p = 0; p < NREQ; p = p + 1) begin
        if (fail_reg[p]) begin
          supp_valid_reg[slot] <= 1'b1;
          slot = slot + 3'd1;
        end
      end
      supp_ptr_reg <= slot;
    end
  end

  always @(posedge clk) begin : supp_write
    reg [2:0] at;
    at = supp_ptr_reg;
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fail_reg[p]) begin
        supp_port_reg[at] <= p[`TM_PORT_W-1:0];
        supp_src_reg[at]  <= fail_src_reg[p];
        supp_seq_reg[at]  <= fail_seq_reg[p];
        supp_time_reg[at] <= fail_time_reg;
        at = at + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  wire [NREQ-1:0] pend_match;
  wire [NREQ-1:0] good_match;
  wire [SUPP-1:0] supp_match;
  wire [NREQ-1:0] staged_match;
  wire [NREQ-1:0] own_good_match;

  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_cmp
      wire other = cmp_port != g;
      assign pend_match[g] = other && pend_valid_reg[g] && !pend_stale[g] &&
          pend_src_reg[g] == cmp_src && pend_seq_reg[g] == cmp_seq;
      assign good_match[g] = other && good_valid_reg[g] && !good_void[g] &&
          good_src_reg[g] == cmp_src && good_seq_reg[g] == cmp_seq;
    end
    // A fate that failed in the cycle before stage 1 is still staged, and the
    // requester's next LOOKUP may already be here, so the staged entry is
    // compared too.
    for (g = 0; g < NREQ; g = g + 1) begin : g_staged
      assign staged_match[g] = fail_reg[g] && cmp_port == g && fail_src_reg[g] == cmp_src &&
          fail_seq_reg[g] == cmp_seq;
    end
    // A repeat on the port of a good frame whose COMMIT has not issued yet is a
    // duplicate on that port, so it is neither delivered nor forwarded again.
    for (g = 0; g < NREQ; g = g + 1) begin : g_own
      assign own_good_match[g] = cmp_port == g && good_valid_reg[g] && !good_void[g] &&
          good_src_reg[g] == cmp_src && good_seq_reg[g] == cmp_seq;
    end
    for (g = 0; g < SUPP; g = g + 1) begin : g_supp
      assign supp_match[g] = supp_valid_reg[g] && supp_port_reg[g] == cmp_port &&
          supp_src_reg[g] == cmp_src && supp_seq_reg[g] == cmp_seq;
    end
  endgenerate

  assign cmp_wmask = pend_match[1:0];
  assign cmp_good = |good_match || |own_good_match;
  assign cmp_supp = |supp_match || |staged_match || |own_good_match;

  always @(*) begin
    cmp_wport = {`TM_PORT_W{1'b0}};
    cmp_wgen  = {GEN_W{1'b0}};
    for (p = NREQ - 1; p >= 0; p = p - 1) begin
      if (pend_match[p]) begin
        cmp_wport = p[`TM_PORT_W-1:0];
        cmp_wgen  = pend_gen_reg[p];
      end
    end
  end

endmodule
