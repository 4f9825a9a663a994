// =============================================================================
// tm_dup_entry.v : duplicate-table entry classify and update
// =============================================================================
`include "tm_defs.vh"

module tm_dup_entry #(
    parameter SEEN_W = 17,
    parameter ENT_W  = 194 + SEEN_W
) (
    input  wire [     ENT_W-1:0] ent,
    input  wire                  found,
    input  wire                  ahead,
    input  wire                  inwin,
    input  wire [          15:0] gap,
    input  wire [           5:0] back,
    input  wire [          47:0] key,
    input  wire [          15:0] seq,
    input  wire [`TM_PORT_W-1:0] port,
    input  wire                  mark,
    input  wire [    SEEN_W-1:0] now,
    output wire                  bit_a,
    output wire                  bit_b,
    output wire                  local_flag,
    output wire [     ENT_W-1:0] new_ent
);

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------
  localparam E_VALID = 0;
  localparam E_SRC = 1;
  localparam E_TOP = 49;
  localparam E_RXA = 65;
  localparam E_RXB = 129;
  localparam E_LOCAL = 193;
  localparam E_SEEN = 194;

  wire [15:0] top = ent[E_TOP+:16];
  wire [63:0] rx_a = ent[E_RXA+:64];
  wire [63:0] rx_b = ent[E_RXB+:64];

  assign bit_a      = rx_a[back];
  assign bit_b      = rx_b[back];
  assign local_flag = ent[E_LOCAL];

  // ---------------------------------------------------------------------------
  // Window slide
  // ---------------------------------------------------------------------------
  wire        far = gap[15:6] != 10'd0;
  wire [63:0] slid_a = far ? 64'd0 : rx_a << gap[5:0];
  wire [63:0] slid_b = far ? 64'd0 : rx_b << gap[5:0];

  reg  [15:0] base_top;
  reg  [63:0] base_a;
  reg  [63:0] base_b;
  reg         base_local;

  always @(*) begin
    if (!found) begin
      base_top   = seq;
      base_a     = 64'd0;
      base_b     = 64'd0;
      base_local = 1'b0;
    end else if (ahead) begin
      base_top   = seq;
      base_a     = slid_a;
      base_b     = slid_b;
      base_local = ent[E_LOCAL];
    end else begin
      base_top   = top;
      base_a     = rx_a;
      base_b     = rx_b;
      base_local = ent[E_LOCAL];
    end
  end

  // ---------------------------------------------------------------------------
  // Receive bits
  // ---------------------------------------------------------------------------
  wire        place = !found || ahead || inwin;
  wire [ 5:0] pos = (found && !ahead) ? back : 6'd0;
  wire [63:0] one_hot = 64'd1 << pos;
  wire        set_a = place && (mark || port == `TM_PORT_A);
  wire        set_b = place && (mark || port == `TM_PORT_B);

  assign new_ent[E_VALID]        = 1'b1;
  assign new_ent[E_SRC+:48]      = key;
  assign new_ent[E_TOP+:16]      = base_top;
  assign new_ent[E_RXA+:64]      = base_a | (set_a ? one_hot : 64'd0);
  assign new_ent[E_RXB+:64]      = base_b | (set_b ? one_hot : 64'd0);
  assign new_ent[E_LOCAL]        = base_local | mark;
  assign new_ent[E_SEEN+:SEEN_W] = now;

endmodule
