// =============================================================================
// tm_dup_stash.v : duplicate-table overflow stash in registers
// =============================================================================

module tm_dup_stash #(
    parameter SLOTS  = 16,
    parameter WIN    = 64,
    parameter SEEN_W = 17,
    parameter ENT_W  = 65 + 2 * WIN + SEEN_W
) (
    input wire clk,
    input wire rst,
    input wire clear,

    // compare
    input  wire [     47:0] key,
    output wire [SLOTS-1:0] hit,

    // read
    input  wire [$clog2(SLOTS)-1:0] rd_slot,
    output wire [        ENT_W-1:0] rd_ent,

    // allocation
    output wire                     free_any,
    output reg  [$clog2(SLOTS)-1:0] free_slot,
    output wire [$clog2(SLOTS)-1:0] old_slot,

    // write
    input wire                     wr_en,
    input wire [$clog2(SLOTS)-1:0] wr_slot,
    input wire [        ENT_W-1:0] wr_ent
);

  localparam SLOT_W = $clog2(SLOTS);
  localparam E_SRC = 1;
  localparam E_SEEN = 65 + 2 * WIN;

  reg [ENT_W-1:0] ent_reg   [0:SLOTS-1];
  reg [SLOTS-1:0] valid_reg;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst || clear) valid_reg <= {SLOTS{1'b0}};
    else if (wr_en) valid_reg[wr_slot] <= wr_ent[0];
  end

  always @(posedge clk) begin
    if (wr_en) ent_reg[wr_slot] <= wr_ent;
  end

  assign rd_ent = {ent_reg[rd_slot][ENT_W-1:1], valid_reg[rd_slot]};

  // ---------------------------------------------------------------------------
  // Key compare
  // ---------------------------------------------------------------------------
  genvar j;
  generate
    for (j = 0; j < SLOTS; j = j + 1) begin : g_cmp
      assign hit[j] = valid_reg[j] && ent_reg[j][E_SRC+:48] == key;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lowest free slot
  // ---------------------------------------------------------------------------
  integer i;
  assign free_any = ~&valid_reg;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) if (!valid_reg[i]) free_slot = i[SLOT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Eviction order
  // ---------------------------------------------------------------------------
  // before_reg[i][k] is set when slot i goes before slot k in eviction order:
  // older last-seen time, or the same time and the lower slot. The order of
  // two entries changes only when one of them is written, and a written entry
  // carries the current time, so the row and column of the written slot are
  // set from an equality compare instead of a search over the ages.
  reg  [SLOTS-1:0] before_reg[0:SLOTS-1];
  wire [SLOTS-1:0] leads;

  always @(posedge clk) begin : order
    reg ahead;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (wr_en && wr_ent[0] && wr_slot != i[SLOT_W-1:0]) begin
        ahead = ent_reg[i][E_SEEN+:SEEN_W] != wr_ent[E_SEEN+:SEEN_W] || i[SLOT_W-1:0] < wr_slot;
        before_reg[i][wr_slot] <= ahead;
        before_reg[wr_slot][i] <= !ahead;
      end
    end
  end

  generate
    for (j = 0; j < SLOTS; j = j + 1) begin : g_lead
      localparam [SLOTS-1:0] SELF = 1 << j;
      assign leads[j] = &(before_reg[j] | SELF);
    end
  endgenerate

  reg [SLOT_W-1:0] lead_slot;
  always @(*) begin
    lead_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) if (leads[i]) lead_slot = i[SLOT_W-1:0];
  end

  assign old_slot = lead_slot;

endmodule
