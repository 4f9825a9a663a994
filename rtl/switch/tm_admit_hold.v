// =============================================================================
// tm_admit_hold.v : hold table and hold state RAM
// =============================================================================
`include "tm_defs.vh"

module tm_admit_hold (
    input wire clk,
    input wire rst,

    // ring decisions as they arrive
    input  wire [             1:0] dec_want,
    input  wire [2*`TM_PORT_W-1:0] dec_hold_port,
    input  wire [ 2*`TM_GEN_W-1:0] dec_hold_gen,
    output reg  [             2:0] cam_lo,
    output reg  [             2:0] cam_hi,
    output wire                    got_a,
    output wire                    got_b,

    input wire                  settle_valid,
    input wire [`TM_PORT_W-1:0] settle_port,
    input wire [ `TM_GEN_W-1:0] settle_gen,
    input wire                  settle_ok,

    // admission stage 2
    input wire                  s2_valid,
    input wire                  s2_camok,
    input wire [           2:0] s2_cam,
    input wire [`TM_PORT_W-1:0] s2_hold_port,
    input wire [ `TM_GEN_W-1:0] s2_hold_gen,
    input wire                  s2_il,
    input wire                  s2_held,
    input wire [`TM_CELL_W-1:0] s2_head,

    // hold state of a prefetch head of the interlink and host egresses, one
    // cycle after its address
    input  wire [`TM_CELL_W-1:0] hold_head,
    output wire                  hold_wait,
    output wire                  hold_drop,
    input  wire [`TM_CELL_W-1:0] hold_head_host,
    output wire                  hold_wait_host,
    output wire                  hold_drop_host
);

  localparam CW = `TM_CELL_W;
  localparam NCAM = 8;

  reg              cam_valid  [0:NCAM-1];
  reg     [   1:0] cam_port   [0:NCAM-1];
  reg     [   3:0] cam_gen    [0:NCAM-1];
  reg              cam_settled[0:NCAM-1];
  reg              cam_ok     [0:NCAM-1];
  reg              cam_linked [0:NCAM-1];
  reg              cam_orphan [0:NCAM-1];
  reg     [CW-1:0] cam_head   [0:NCAM-1];

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // A takes the lowest free entry, B the highest
  reg              cam_lo_ok;
  reg              cam_hi_ok;
  integer          c;
  always @(*) begin
    cam_lo    = 3'd0;
    cam_hi    = 3'd0;
    cam_lo_ok = 1'b0;
    cam_hi_ok = 1'b0;
    for (c = NCAM - 1; c >= 0; c = c - 1) begin
      if (!cam_valid[c]) begin
        cam_lo    = c[2:0];
        cam_lo_ok = 1'b1;
      end
    end
    for (c = 0; c < NCAM; c = c + 1) begin
      if (!cam_valid[c]) begin
        cam_hi    = c[2:0];
        cam_hi_ok = 1'b1;
      end
    end
  end

  wire [`TM_PORT_W-1:0] port_a = dec_hold_port[0+:`TM_PORT_W];
  wire [`TM_PORT_W-1:0] port_b = dec_hold_port[`TM_PORT_W+:`TM_PORT_W];
  wire [ `TM_GEN_W-1:0] gen_a = dec_hold_gen[0+:`TM_GEN_W];
  wire [ `TM_GEN_W-1:0] gen_b = dec_hold_gen[`TM_GEN_W+:`TM_GEN_W];
  assign got_a = dec_want[0] && cam_lo_ok;
  assign got_b = dec_want[1] && cam_hi_ok && !(got_a && cam_lo == cam_hi);

  // a settlement in the cycle of its decision is kept with the new entry
  wire          settle_a = settle_valid && port_a == settle_port && gen_a == settle_gen;
  wire          settle_b = settle_valid && port_b == settle_port && gen_b == settle_gen;

  // settled entries of linked frames write their outcome back, lowest first
  reg     [2:0] wb_entry;
  reg           wb_any;
  integer       w;
  always @(*) begin
    wb_entry = 3'd0;
    wb_any   = 1'b0;
    for (w = NCAM - 1; w >= 0; w = w - 1) begin
      if (cam_valid[w] && cam_linked[w] && cam_settled[w]) begin
        wb_entry = w[2:0];
        wb_any   = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold state RAM
  // ---------------------------------------------------------------------------
  // Written at admission for every interlink copy and every held copy
  // ({wait, drop}) and again when a linked entry settles. The admission write
  // goes first, and a settled entry waits in the table until the port is
  // free. The held copy is the interlink copy, or the host copy of a frame
  // with no interlink copy. Each of the two egresses reads its own RAM, and
  // both take every write.
  reg hold_wr_valid_reg;
  reg [CW-1:0] hold_wr_head_reg;
  reg hold_wr_wait_reg;
  reg hold_wr_drop_reg;
  wire wb_write = wb_any && !cam_orphan[wb_entry] && !hold_wr_valid_reg;
  wire wb_free = wb_any && (cam_orphan[wb_entry] || !hold_wr_valid_reg);
  wire hold_we = hold_wr_valid_reg || wb_write;
  wire [CW-1:0] hold_waddr = hold_wr_valid_reg ? hold_wr_head_reg : cam_head[wb_entry];
  wire [1:0] hold_wdata = hold_wr_valid_reg ? {hold_wr_wait_reg, hold_wr_drop_reg} :
                          {1'b0, cam_ok[wb_entry]};
  wire [1:0] hold_rdata;

  tm_ram_1r1w #(
      .DEPTH(`TM_NCELL),
      .WIDTH(2)
  ) u_hold (
      .clk    (clk),
      .wr_en  (hold_we),
      .wr_addr(hold_waddr),
      .wr_data(hold_wdata),
      .rd_en  (1'b1),
      .rd_addr(hold_head),
      .rd_data(hold_rdata)
  );

  assign hold_wait = hold_rdata[1];
  assign hold_drop = hold_rdata[0];

  wire [1:0] hold_rdata_host;

  tm_ram_1r1w #(
      .DEPTH(`TM_NCELL),
      .WIDTH(2)
  ) u_hold_host (
      .clk    (clk),
      .wr_en  (hold_we),
      .wr_addr(hold_waddr),
      .wr_data(hold_wdata),
      .rd_en  (1'b1),
      .rd_addr(hold_head_host),
      .rd_data(hold_rdata_host)
  );

  assign hold_wait_host = hold_rdata_host[1];
  assign hold_drop_host = hold_rdata_host[0];

  // ---------------------------------------------------------------------------
  // Table updates
  // ---------------------------------------------------------------------------
  wire s2_settled = cam_settled[s2_cam];
  wire s2_settles_now = settle_valid && s2_hold_port == settle_port && s2_hold_gen == settle_gen;

  integer z;
  always @(posedge clk) begin
    if (rst) begin
      hold_wr_valid_reg <= 1'b0;
      for (z = 0; z < NCAM; z = z + 1) cam_valid[z] <= 1'b0;
    end else begin
      hold_wr_valid_reg <= 1'b0;

      // new entries
      if (got_a) begin
        cam_valid[cam_lo]   <= 1'b1;
        cam_port[cam_lo]    <= port_a;
        cam_gen[cam_lo]     <= gen_a;
        cam_settled[cam_lo] <= settle_a;
        cam_ok[cam_lo]      <= settle_ok;
        cam_linked[cam_lo]  <= 1'b0;
        cam_orphan[cam_lo]  <= 1'b0;
      end
      if (got_b) begin
        cam_valid[cam_hi]   <= 1'b1;
        cam_port[cam_hi]    <= port_b;
        cam_gen[cam_hi]     <= gen_b;
        cam_settled[cam_hi] <= settle_b;
        cam_ok[cam_hi]      <= settle_ok;
        cam_linked[cam_hi]  <= 1'b0;
        cam_orphan[cam_hi]  <= 1'b0;
      end

      // settlements
      for (z = 0; z < NCAM; z = z + 1) begin
        if (cam_valid[z] && !cam_settled[z] && settle_valid && cam_port[z] == settle_port &&
            cam_gen[z] == settle_gen) begin
          cam_settled[z] <= 1'b1;
          cam_ok[z]      <= settle_ok;
        end
      end
      if (wb_free) cam_valid[wb_entry] <= 1'b0;

      // admission writes
      if (s2_valid && s2_camok) begin
        if (s2_settled || s2_settles_now) begin
          cam_valid[s2_cam] <= 1'b0;
          if (s2_held) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b0;
            hold_wr_drop_reg  <= s2_settled ? cam_ok[s2_cam] : settle_ok;
          end
        end else begin
          cam_linked[s2_cam] <= 1'b1;
          cam_orphan[s2_cam] <= !s2_held;
          cam_head[s2_cam]   <= s2_head;
          if (s2_held) begin
            hold_wr_valid_reg <= 1'b1;
            hold_wr_wait_reg  <= 1'b1;
            hold_wr_drop_reg  <= 1'b0;
          end
        end
      end else if (s2_valid && s2_il) begin
        hold_wr_valid_reg <= 1'b1;
        hold_wr_wait_reg  <= 1'b0;
        hold_wr_drop_reg  <= 1'b0;
      end
      hold_wr_head_reg <= s2_head;
    end
  end

endmodule
