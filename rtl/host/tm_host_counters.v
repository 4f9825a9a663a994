// =============================================================================
// tm_host_counters.v : 48-bit event counters in two RAM banks
// =============================================================================
`include "tm_defs.vh"

module tm_host_counters #(
    parameter COUNT   = 90,
    parameter INDEX_W = 7
) (
    input wire clk,
    input wire rst,

    // one event bit per counter
    input wire [COUNT-1:0] ev,

    // host access, result two cycles after the request
    input  wire               rd_valid,
    input  wire [INDEX_W-1:0] rd_index,
    input  wire               rd_latch,
    output wire [       31:0] rd_low,
    output wire [       15:0] rd_high
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam VALUE_W = 48;
  localparam LATCH_W = 16;
  localparam WORD_W = VALUE_W + LATCH_W;
  localparam PEND_W = 8;
  localparam SLOTS = 1 << INDEX_W;

  // ===========================================================================
  // Pending events
  // ===========================================================================
  // Each counter collects its events in a small register until its turn in
  // the read-modify-write loop folds them into the 48-bit value. The loop
  // visits every counter at least once every 2 x COUNT cycles, because host
  // reads take at most every second slot, so PEND_W = 8 cannot overflow.
  // arrays span the whole index range so that no read can leave them, and
  // slots past COUNT never see an event
  reg  [ PEND_W-1:0] pend_reg                                  [0:SLOTS-1];
  reg  [  SLOTS-1:0] init_reg;
  wire [  SLOTS-1:0] ev_slot = {{(SLOTS - COUNT) {1'b0}}, ev};

  // ===========================================================================
  // Slot issue
  // ===========================================================================
  reg  [INDEX_W-1:0] scan_reg;
  reg                s1_valid_reg;
  reg  [INDEX_W-1:0] s1_index_reg;
  reg                s1_host_reg;
  reg                s1_latch_reg;

  wire [INDEX_W-1:0] s0_index = rd_valid ? rd_index : scan_reg;
  localparam integer LAST = COUNT - 1;
  wire               scan_wrap = (scan_reg == LAST[INDEX_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      scan_reg     <= {INDEX_W{1'b0}};
      s1_valid_reg <= 1'b0;
      s1_host_reg  <= 1'b0;
      s1_latch_reg <= 1'b0;
      s1_index_reg <= {INDEX_W{1'b0}};
    end else begin
      if (!rd_valid) scan_reg <= scan_wrap ? {INDEX_W{1'b0}} : scan_reg + 1'b1;
      s1_valid_reg <= 1'b1;
      s1_host_reg  <= rd_valid;
      s1_latch_reg <= rd_valid & rd_latch;
      s1_index_reg <= s0_index;
    end
  end

  // ===========================================================================
  // Read-modify-write
  // ===========================================================================
  wire [ WORD_W-1:0] ram_word;
  reg  [ WORD_W-1:0] wr_word_reg;
  reg  [ WORD_W-1:0] wr_word_old_reg;
  reg                s2_valid_reg;
  reg  [INDEX_W-1:0] s2_index_reg;

  // The pending count, the init flag and the forward compares of a slot are
  // taken from their next-state values at s0, so the add at s1 starts from
  // registers instead of a 128-way select.
  reg                forward_reg;
  reg                forward_old_reg;
  reg                init_now_reg;
  reg  [ PEND_W-1:0] pend_now_reg;

  wire [ WORD_W-1:0] stored = forward_reg ? wr_word_reg :
                              forward_old_reg ? wr_word_old_reg : ram_word;
  wire [ WORD_W-1:0] current = init_now_reg ? stored : {WORD_W{1'b0}};
  wire [ PEND_W-1:0] pend_now = pend_now_reg;

  wire [VALUE_W-1:0] value = current[VALUE_W-1:0] + {{(VALUE_W - PEND_W) {1'b0}}, pend_now};
  wire [LATCH_W-1:0] latch = s1_latch_reg ? value[VALUE_W-1:32] : current[WORD_W-1:VALUE_W];
  wire [ WORD_W-1:0] word = {latch, value};

  // Two banks of half the slots each, selected by the top index bit. Each
  // bank stays at or below the RAM wrapper's macro threshold, so the storage
  // is spread over the standard cells instead of one register file whose
  // pins crowd a single edge. The word is written from a register at s2,
  // because the add and the fan-out to every bank row do not fit one cycle.
  // A read therefore takes the words at s1 and s2, not yet in the bank, from
  // their registers.
  localparam BANK_W = INDEX_W - 1;
  localparam BANK_DEPTH = SLOTS / 2;

  wire [WORD_W-1:0] bank_word[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      tm_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (s2_valid_reg && (s2_index_reg[INDEX_W-1] == b)),
          .wr_addr(s2_index_reg[BANK_W-1:0]),
          .wr_data(wr_word_reg),
          .rd_en  (1'b1),
          .rd_addr(s0_index[BANK_W-1:0]),
          .rd_data(bank_word[b])
      );
    end
  endgenerate

  // s1_index_reg holds the index of the read in flight
  assign ram_word = bank_word[s1_index_reg[INDEX_W-1]];

  always @(posedge clk) begin
    wr_word_reg     <= word;
    wr_word_old_reg <= wr_word_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s2_index_reg <= {INDEX_W{1'b0}};
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_index_reg <= s1_index_reg;
    end
  end

  // pending counts, next state
  reg     [PEND_W-1:0] pend_next [0:SLOTS-1];
  reg     [ SLOTS-1:0] init_next;
  integer              i;
  always @(*) begin
    init_next = init_reg;
    if (s1_valid_reg) init_next[s1_index_reg] = 1'b1;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (s1_valid_reg && s1_index_reg == i[INDEX_W-1:0])
        pend_next[i] = {{(PEND_W - 1) {1'b0}}, ev_slot[i]};
      else pend_next[i] = pend_reg[i] + {{(PEND_W - 1) {1'b0}}, ev_slot[i]};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rst) pend_reg[i] <= {PEND_W{1'b0}};
      else pend_reg[i] <= pend_next[i];
    end
  end

  always @(posedge clk) begin
    if (rst) init_reg <= {SLOTS{1'b0}};
    else init_reg <= init_next;
  end

  // s1 operands
  always @(posedge clk) begin
    if (rst) begin
      forward_reg     <= 1'b0;
      forward_old_reg <= 1'b0;
      init_now_reg    <= 1'b0;
      pend_now_reg    <= {PEND_W{1'b0}};
    end else begin
      forward_reg     <= s1_valid_reg & (s1_index_reg == s0_index);
      forward_old_reg <= s2_valid_reg & (s2_index_reg == s0_index);
      init_now_reg    <= init_next[s0_index];
      pend_now_reg    <= pend_next[s0_index];
    end
  end

  // ===========================================================================
  // Host result
  // ===========================================================================
  reg [31:0] rd_low_reg;
  reg [15:0] rd_high_reg;

  always @(posedge clk) begin
    if (s1_host_reg) begin
      rd_low_reg  <= value[31:0];
      rd_high_reg <= current[WORD_W-1:VALUE_W];
    end
  end

  assign rd_low  = rd_low_reg;
  assign rd_high = rd_high_reg;

endmodule
