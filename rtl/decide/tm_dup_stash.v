// =============================================================================
// tm_dup_stash.v : duplicate-table overflow stash in registers
// =============================================================================

module tm_dup_stash #(
    parameter SEEN_W = 17,
    parameter ENT_W  = 194 + SEEN_W
) (
    input wire clk,
    input wire rst,

    // compare
    input  wire [47:0] key,
    output wire [15:0] hit,

    // read
    input  wire [      3:0] rd_slot,
    output wire [ENT_W-1:0] rd_ent,

    // allocation
    input  wire [SEEN_W-1:0] now,
    output wire              free_any,
    output reg  [       3:0] free_slot,
    output wire [       3:0] old_slot,

    // write
    input wire             wr_en,
    input wire [      3:0] wr_slot,
    input wire [ENT_W-1:0] wr_ent
);

  localparam SLOTS = 16;
  localparam E_SRC = 1;
  localparam E_SEEN = 194;

  reg [ENT_W-1:0] ent_reg   [0:SLOTS-1];
  reg [SLOTS-1:0] valid_reg;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) valid_reg <= {SLOTS{1'b0}};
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
    free_slot = 4'd0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) if (!valid_reg[i]) free_slot = i[3:0];
  end

  // ---------------------------------------------------------------------------
  // Oldest slot
  // ---------------------------------------------------------------------------
  // Ages are taken against the current time so that the order survives the
  // wrap of the last-seen field. A tree keeps the lower slot on a tie.
  wire [SEEN_W-1:0] age_l0 [0:15];
  wire [SEEN_W-1:0] age_l1 [ 0:7];
  wire [       3:0] slot_l1[ 0:7];
  wire [SEEN_W-1:0] age_l2 [ 0:3];
  wire [       3:0] slot_l2[ 0:3];
  wire [SEEN_W-1:0] age_l3 [ 0:1];
  wire [       3:0] slot_l3[ 0:1];

  generate
    for (j = 0; j < 16; j = j + 1) begin : g_age
      assign age_l0[j] = now - ent_reg[j][E_SEEN+:SEEN_W];
    end
    for (j = 0; j < 8; j = j + 1) begin : g_l1
      wire upper = age_l0[2*j+1] > age_l0[2*j];
      assign age_l1[j]  = upper ? age_l0[2*j+1] : age_l0[2*j];
      assign slot_l1[j] = upper ? 2 * j + 1 : 2 * j;
    end
    for (j = 0; j < 4; j = j + 1) begin : g_l2
      wire upper = age_l1[2*j+1] > age_l1[2*j];
      assign age_l2[j]  = upper ? age_l1[2*j+1] : age_l1[2*j];
      assign slot_l2[j] = upper ? slot_l1[2*j+1] : slot_l1[2*j];
    end
    for (j = 0; j < 2; j = j + 1) begin : g_l3
      wire upper = age_l2[2*j+1] > age_l2[2*j];
      assign age_l3[j]  = upper ? age_l2[2*j+1] : age_l2[2*j];
      assign slot_l3[j] = upper ? slot_l2[2*j+1] : slot_l2[2*j];
    end
  endgenerate

  assign old_slot = (age_l3[1] > age_l3[0]) ? slot_l3[1] : slot_l3[0];

endmodule
