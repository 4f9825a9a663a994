// =============================================================================
// tm_admit_release.v : reference counts and release of egress copies
// =============================================================================
`include "tm_defs.vh"

module tm_admit_release (
    input wire clk,
    input wire rst,

    // count write of an admitted frame, from stage 2
    input wire                  s2_valid,
    input wire [           3:0] s2_accept,
    input wire [`TM_CELL_W-1:0] s2_head,

    // releases from the egresses
    input  wire [            `TM_NPORT-1:0] rel_valid,
    input  wire [ `TM_NPORT*`TM_CELL_W-1:0] rel_head,
    input  wire [ `TM_NPORT*`TM_CELL_W-1:0] rel_tail,
    input  wire [          `TM_NPORT*7-1:0] rel_ncells,
    input  wire [`TM_NPORT*`TM_CLASS_W-1:0] rel_class,
    input  wire [          `TM_NPORT*7-1:0] rel_charge,
    output reg  [            `TM_NPORT-1:0] rel_ready,

    // occupancy decrement, one cycle after the release
    output reg       dec_valid,
    output reg [4:0] dec_queue,
    output reg [6:0] dec_cells,

    // last copy to the free list
    output reg                   fr_valid,
    output reg  [`TM_CELL_W-1:0] fr_head,
    output reg  [`TM_CELL_W-1:0] fr_tail,
    output reg  [           6:0] fr_ncells,
    input  wire                  fr_ready
);

  localparam CW = `TM_CELL_W;

  // ---------------------------------------------------------------------------
  // Release pick
  // ---------------------------------------------------------------------------
  reg     [1:0] rel_rr_reg;
  reg           rel_pick;
  reg     [1:0] rel_e;
  reg     [1:0] rel_idx;
  integer       q;
  always @(*) begin
    rel_pick = 1'b0;
    rel_e    = 2'd0;
    for (q = 3; q >= 0; q = q - 1) begin
      rel_idx = rel_rr_reg + q[1:0];
      if (rel_valid[rel_idx]) begin
        rel_pick = 1'b1;
        rel_e    = rel_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference count RAM
  // ---------------------------------------------------------------------------
  // A release is taken in stage R0, which reads the count, and decremented in
  // R1. A count written in R1 and read again in the same cycle is forwarded.
  // The count of an admitted frame is written in the cycle after stage 2, so
  // no release is taken in stage 2, which keeps that cycle's write port free.
  reg r1_valid;
  reg [CW-1:0] r1_head;
  reg [CW-1:0] r1_tail;
  reg [6:0] r1_ncells;
  reg r1_fwd;
  reg [1:0] r1_fwd_count;
  wire [1:0] rc_rdata;
  wire [1:0] r1_count = r1_fwd ? r1_fwd_count : rc_rdata;
  wire r1_last = r1_valid && (r1_count == 2'd1);

  wire [CW-1:0] r_head = rel_head[rel_e*CW+:CW];
  wire rel_go = rel_pick && !s2_valid && !(fr_valid && !fr_ready) && !r1_last;

  reg rc_wr_valid_reg;
  reg [CW-1:0] rc_wr_head_reg;
  reg [1:0] rc_wr_count_reg;

  wire rc_we = rc_wr_valid_reg || r1_valid;
  wire [CW-1:0] rc_waddr = rc_wr_valid_reg ? rc_wr_head_reg : r1_head;
  wire [1:0] rc_wdata = rc_wr_valid_reg ? rc_wr_count_reg : r1_count - 2'd1;

  tm_ram_1r1w #(
      .DEPTH(`TM_NCELL),
      .WIDTH(2)
  ) u_refcount (
      .clk    (clk),
      .wr_en  (rc_we),
      .wr_addr(rc_waddr),
      .wr_data(rc_wdata),
      .rd_en  (rel_go),
      .rd_addr(r_head),
      .rd_data(rc_rdata)
  );

  // ---------------------------------------------------------------------------
  // Registered state
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      rel_rr_reg      <= 2'd0;
      rc_wr_valid_reg <= 1'b0;
      fr_valid        <= 1'b0;
      r1_valid        <= 1'b0;
      r1_fwd          <= 1'b0;
      dec_valid       <= 1'b0;
    end else begin
      rc_wr_valid_reg <= s2_valid && (s2_accept != 4'd0);
      if (s2_valid) begin
        rc_wr_head_reg  <= s2_head;
        rc_wr_count_reg <= s2_accept[0] + s2_accept[1] + s2_accept[2] + s2_accept[3];
      end

      dec_valid    <= rel_go;
      dec_queue    <= {rel_e, rel_class[rel_e*3+:3]};
      dec_cells    <= rel_charge[rel_e*7+:7];
      r1_valid     <= rel_go;
      r1_head      <= r_head;
      r1_tail      <= rel_tail[rel_e*CW+:CW];
      r1_ncells    <= rel_ncells[rel_e*7+:7];
      r1_fwd       <= rel_go && r1_valid && (r1_head == r_head);
      r1_fwd_count <= r1_count - 2'd1;
      if (rel_go) rel_rr_reg <= rel_e + 1'b1;

      if (fr_valid && fr_ready) fr_valid <= 1'b0;
      if (r1_last) begin
        fr_valid  <= 1'b1;
        fr_head   <= r1_head;
        fr_tail   <= r1_tail;
        fr_ncells <= r1_ncells;
      end
    end
  end

  // release handshake is combinational so a release is taken in one cycle
  always @(*) begin
    rel_ready = 4'd0;
    if (rel_go) rel_ready[rel_e] = 1'b1;
  end

endmodule
