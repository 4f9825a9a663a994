// =============================================================================
// tm_dup_track.v : in-flight frames, commit queue, settlements, suppression
// =============================================================================
`include "tm_defs.vh"

module tm_dup_track (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_suppress_age,

    // LOOKUP issue
    input  wire                          lk_issue,
    input  wire [        `TM_PORT_W-1:0] lk_port,
    input  wire [                  47:0] lk_src,
    input  wire [                  15:0] lk_seq,
    output wire [`TM_NREQ*`TM_GEN_W-1:0] gen,

    // fates
    input wire [`TM_NREQ-1:0] fate_valid,
    input wire [`TM_NREQ-1:0] fate_ok,

    // COMMIT queue head
    output wire                  commit_req,
    output wire [`TM_PORT_W-1:0] commit_port,
    output wire [          47:0] commit_src,
    output wire [          15:0] commit_seq,
    input  wire                  commit_issue,

    // compare of a LOOKUP against the other requesters
    input  wire [`TM_PORT_W-1:0] cmp_port,
    input  wire [          47:0] cmp_src,
    input  wire [          15:0] cmp_seq,
    output wire                  cmp_wait,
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
  reg     [ NREQ-1:0] pend_valid_reg;
  reg     [     47:0] pend_src_reg                       [0:NREQ-1];
  reg     [     15:0] pend_seq_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] pend_gen_reg                       [0:NREQ-1];
  reg     [GEN_W-1:0] gen_reg                            [0:NREQ-1];
  reg     [ NREQ-1:0] good_valid_reg;
  reg     [     47:0] good_src_reg                       [0:NREQ-1];
  reg     [     15:0] good_seq_reg                       [0:NREQ-1];

  wire    [ NREQ-1:0] fate = fate_valid & pend_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= {NREQ{1'b0}};
      good_valid_reg <= {NREQ{1'b0}};
      for (p = 0; p < NREQ; p = p + 1) gen_reg[p] <= {GEN_W{1'b0}};
    end else begin
      for (p = 0; p < NREQ; p = p + 1) begin
        if (fate[p]) begin
          pend_valid_reg[p] <= 1'b0;
          if (fate_ok[p]) good_valid_reg[p] <= 1'b1;
        end
        if (lk_issue && lk_port == p[1:0]) begin
          pend_valid_reg[p] <= 1'b1;
          gen_reg[p]        <= gen_reg[p] + 1'b1;
        end
      end
      for (p = 0; p < NREQ; p = p + 1) begin
        if (commit_issue && commit_port == p[1:0]) good_valid_reg[p] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fate[p] && fate_ok[p]) begin
        good_src_reg[p] <= pend_src_reg[p];
        good_seq_reg[p] <= pend_seq_reg[p];
      end
      if (lk_issue && lk_port == p[1:0]) begin
        pend_src_reg[p] <= lk_src;
        pend_seq_reg[p] <= lk_seq;
        pend_gen_reg[p] <= gen_reg[p];
      end
    end
  end

  genvar g;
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
      if (fate[p] && fate_ok[p]) begin
        queue_next[2*count_next[1:0]+:2] = p[1:0];
        count_next = count_next + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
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

  assign commit_src = head_src;
  assign commit_seq = head_seq;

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
      due_reg      <= (due_reg & ~send) | fate;
      settle_valid <= |send;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NREQ; p = p + 1) begin
      if (fate[p]) begin
        due_gen_reg[p] <= pend_gen_reg[p];
        due_ok_reg[p]  <= fate_ok[p];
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
        if (cycle_reg - supp_time_reg[i] >= lifetime_reg) supp_valid_reg[i] <= 1'b0;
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
      assign pend_match[g] = other && pend_valid_reg[g] &&
          pend_src_reg[g] == cmp_src && pend_seq_reg[g] == cmp_seq;
      assign good_match[g] = other && good_valid_reg[g] &&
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
      assign own_good_match[g] = cmp_port == g && good_valid_reg[g] && good_src_reg[g] == cmp_src &&
          good_seq_reg[g] == cmp_seq;
    end
    for (g = 0; g < SUPP; g = g + 1) begin : g_supp
      assign supp_match[g] = supp_valid_reg[g] && supp_port_reg[g] == cmp_port &&
          supp_src_reg[g] == cmp_src && supp_seq_reg[g] == cmp_seq;
    end
  endgenerate

  assign cmp_wait = |pend_match;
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
