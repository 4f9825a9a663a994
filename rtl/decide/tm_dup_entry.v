// =============================================================================
// tm_dup_entry.v : duplicate-table entry classify and update
// =============================================================================
`include "tm_defs.vh"

module tm_dup_entry #(
    parameter WIN    = 64,
    parameter SEEN_W = 17,
    parameter ENT_W  = 65 + 2 * WIN + SEEN_W
) (
    input  wire [          15:0] top,
    input  wire [       WIN-1:0] rx_a,
    input  wire [       WIN-1:0] rx_b,
    input  wire                  found,
    input  wire                  ahead,
    input  wire                  inwin,
    input  wire [          15:0] gap,
    input  wire [$clog2(WIN)-1:0] back,
    input  wire [          47:0] key,
    input  wire [          15:0] seq,
    input  wire [`TM_PORT_W-1:0] port,
    input  wire                  mark,
    input  wire [    SEEN_W-1:0] now,
    output wire                  bit_a,
    output wire                  bit_b,
    output wire [     ENT_W-1:0] new_ent
);

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------
  localparam E_VALID = 0;
  localparam E_SRC = 1;
  localparam E_TOP = 49;
  localparam E_RXA = 65;
  localparam E_RXB = 65 + WIN;
  localparam E_SEEN = 65 + 2 * WIN;
  localparam BACK_W = $clog2(WIN);

  assign bit_a      = rx_a[back];
  assign bit_b = rx_b[back];

  // ---------------------------------------------------------------------------
  // Window slide
  // ---------------------------------------------------------------------------
  wire           far = (gap >> BACK_W) != 16'd0;
  wire [WIN-1:0] slid_a = far ? {WIN{1'b0}} : rx_a << gap[BACK_W-1:0];
  wire [WIN-1:0] slid_b = far ? {WIN{1'b0}} : rx_b << gap[BACK_W-1:0];

  reg  [   15:0] base_top;
  reg  [WIN-1:0] base_a;
  reg  [WIN-1:0] base_b;

  always @(*) begin
    if (!found) begin
      base_top   = seq;
      base_a     = {WIN{1'b0}};
      base_b     = {WIN{1'b0}};
    end else if (ahead) begin
      base_top   = seq;
      base_a     = slid_a;
      base_b     = slid_b;
    end else begin
      base_top   = top;
      base_a     = rx_a;
      base_b     = rx_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive bits
  // ---------------------------------------------------------------------------
  wire              place = !found || ahead || inwin;
  wire [BACK_W-1:0] pos = (found && !ahead) ? back : {BACK_W{1'b0}};
  wire [   WIN-1:0] one_hot = {{(WIN - 1) {1'b0}}, 1'b1} << pos;
  wire        set_a = place && (mark || port == `TM_PORT_A);
  wire        set_b = place && (mark || port == `TM_PORT_B);

  assign new_ent[E_VALID]        = 1'b1;
  assign new_ent[E_SRC+:48]      = key;
  assign new_ent[E_TOP+:16]      = base_top;
  assign new_ent[E_RXA+:WIN]     = base_a | (set_a ? one_hot : {WIN{1'b0}});
  assign new_ent[E_RXB+:WIN]     = base_b | (set_b ? one_hot : {WIN{1'b0}});
  assign new_ent[E_SEEN+:SEEN_W] = now;

endmodule
