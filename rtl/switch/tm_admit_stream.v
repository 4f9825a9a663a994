// =============================================================================
// tm_admit_stream.v : precharge grants of interlink and host frames
// =============================================================================
`include "tm_defs.vh"

module tm_admit_stream (
    input wire clk,
    input wire rst,

    // registered configuration and state of the admission
    input wire [                        2:0] port_enable,
    input wire [                        6:0] max_cells,
    input wire [                        8:0] max_x2,
    input wire [                        8:0] max_x3,
    input wire [   `TM_NPORT*`TM_NCLASS-1:0] strict,
    input wire [`TM_NPORT*`TM_NCLASS*12-1:0] limit,
    input wire [`TM_NPORT*`TM_NCLASS*12-1:0] occ_bus,
    input wire [                       17:0] free,
    input wire                               busy,

    // requests at the first beat, host class with them, and withdrawals
    input  wire [            1:0] pc_req,
    input  wire [`TM_CLASS_W-1:0] pc_class,
    input  wire [            2:0] pc_reach,
    input  wire [            1:0] pc_cancel,
    input  wire [            1:0] pc_return,
    output wire [            1:0] pc_gnt,
    output wire                   pc_go,
    output wire                   pc_charge,
    output reg  [            8:0] pc_amount_reg,
    output reg  [           12:0] pc_back_reg,

    // granted amounts in grant order, returned at each stream decision
    input  wire [   1:0] pc_pop,
    output wire [2*13-1:0] pc_head_amount
);

  localparam NQ = `TM_NPORT * `TM_NCLASS;
  localparam OW = 12;
  localparam PW = 18;

  // ---------------------------------------------------------------------------
  // Occupancy tests
  // ---------------------------------------------------------------------------
  // Interlink: an egress is closed while it holds more than two maximum frames
  // in all its classes, or while a class queue cannot take a maximum frame
  // below its limit.
  //
  // Host: at each egress the queue of the frame's class must take a maximum
  // frame within its limit, and the classes served ahead of it or with it
  // must hold no more than two maximum frames. These are the classes from it
  // up for a strict class, and all classes for a class of the deficit round
  // robin.
  //
  // A queue whose limit is below one maximum frame is left out of both tests,
  // because it could never take one.
  wire [OW-1:0] occ[0:NQ-1];
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_occ
      assign occ[gq] = occ_bus[gq*OW+:OW];
    end
  endgenerate

  // suffix sums of each egress's occupancy from a class up
  reg [OW+2:0] above[0:NQ-1];
  integer a;
  integer u;
  always @(*) begin
    for (a = 0; a < `TM_NPORT; a = a + 1) begin
      above[a*8+7] = {3'd0, occ[a*8+7]};
      for (u = 6; u >= 0; u = u - 1) above[a*8+u] = above[a*8+u+1] + {3'd0, occ[a*8+u]};
    end
  end

  reg [NQ-1:0] fit_lim_reg;
  reg [NQ-1:0] few_above_reg;
  reg [NQ-1:0] small_lim_reg;
  reg [2:0] egress_closed_reg;
  reg [NQ-1:0] fit_lim;
  reg [NQ-1:0] few_above;
  reg [NQ-1:0] small_lim;
  reg [2:0] egress_closed;
  reg [12:0] grown;
  integer g;
  integer h;
  always @(*) begin
    for (g = 0; g < NQ; g = g + 1) begin
      grown        = {1'b0, occ[g]} + {6'd0, max_cells};
      fit_lim[g]   = (grown <= {1'b0, limit[g*12+:12]});
      few_above[g] = (above[g] <= {{(OW - 6) {1'b0}}, max_x2});
      small_lim[g] = (limit[g*12+:12] < {5'd0, max_cells});
    end
    for (g = 0; g < 3; g = g + 1) begin
      egress_closed[g] = !few_above[g*8];
      for (h = 0; h < `TM_NCLASS; h = h + 1)
      if (!small_lim[g*8+h] && !fit_lim[g*8+h]) egress_closed[g] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  // Requests and the host class are registered at the input, so no port
  // reaches the grant. A request seen again in the cycles after its grant is
  // masked until the grant has reached the ingress.
  reg [1:0] pc_req_reg;
  reg [2:0] pc_class_reg;
  reg [2:0] pc_reach_reg;
  reg [1:0] pc_taken;
  reg [1:0] pc_gnt_reg;
  reg       pc_go_reg;
  always @(posedge clk) begin
    if (rst) pc_req_reg <= 2'd0;
    else pc_req_reg <= pc_req & ~pc_gnt_reg & ~pc_taken;
    pc_class_reg <= pc_class;
    pc_reach_reg <= pc_reach;
  end

  // A grant takes effect from a register in the next cycle. The pick of that
  // cycle is held back, because its stage 2 would test the pool without it.
  reg pc_go_last;
  reg pc_go_last2;
  reg pc_host_reg;
  wire [2:0] il_reach = {1'b0, port_enable[1:0]};
  wire [2:0] host_reach = port_enable[2:0] & pc_reach_reg;
  wire [1:0] il_k = port_enable[0] + port_enable[1];
  wire [1:0] host_k = host_reach[0] + host_reach[1] + host_reach[2];
  wire [8:0] il_amount = (il_k == 2'd2) ? max_x2 : {2'b00, max_cells};
  wire [8:0] host_amount = (host_k == 2'd3) ? max_x3 : (host_k == 2'd2) ? max_x2 :
                           {2'b00, max_cells};
  wire il_open = (il_reach & egress_closed_reg) == 3'd0;

  reg [2:0] host_ok;
  reg [4:0] hq;
  integer b;
  always @(*) begin
    for (b = 0; b < 3; b = b + 1) begin
      hq = {b[1:0], pc_class_reg};
      host_ok[b] = !host_reach[b] || small_lim_reg[hq] ||
          (fit_lim_reg[hq] && (strict[hq] ? few_above_reg[hq] : few_above_reg[b*8]));
    end
  end
  wire host_open = (host_ok == 3'b111);

  // granted amounts of each stream, in grant order
  reg [12:0] pc_fifo_amount[0:7];
  reg [2:0] pc_wp[0:1];
  reg [2:0] pc_rp[0:1];

  // A stream holds at most four granted amounts. Interlink decisions can wait
  // for a lookup or a settlement, so frames may queue up behind them.
  wire [1:0] pc_room;
  assign pc_room[0] = (pc_wp[0] - pc_rp[0]) != 3'd4;
  assign pc_room[1] = (pc_wp[1] - pc_rp[1]) != 3'd4;
  wire il_go = pc_req_reg[0] && !pc_cancel[0] && pc_room[0] && il_open &&
               ({{(PW - 9) {1'b0}}, il_amount} <= free);
  wire host_go = pc_req_reg[1] && !pc_cancel[1] && pc_room[1] && host_open &&
                 ({{(PW - 9) {1'b0}}, host_amount} <= free);
  wire pc_quiet = !busy && !pc_go_last && !pc_go_last2;
  assign pc_go = pc_quiet && (il_go || host_go);
  wire pc_host = !il_go;
  wire [8:0] pc_amount = pc_host ? host_amount : il_amount;
  always @(*) begin
    pc_taken = 2'd0;
    if (pc_go_reg) pc_taken[pc_host_reg] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Withdrawals
  // ---------------------------------------------------------------------------
  // A cancel comes from a register at the ingress, in the cycle after the
  // first beat was withdrawn. It stops the request at every stage: the pick,
  // the grant being registered, and the grant of this cycle, which is masked
  // so that neither the ingress nor the switch keeps it. That grant and a
  // grant already delivered (the return) give back the newest amount of
  // their stream. The older amounts belong to frames already taken, so the
  // return never meets the entry popped by a decision.
  wire [1:0] pc_back = pc_return | (pc_cancel & pc_gnt_reg);
  assign pc_gnt    = pc_gnt_reg & ~pc_cancel;
  assign pc_charge = pc_go_reg && !pc_cancel[pc_host_reg];

  wire [2:0] il_newest = pc_wp[0] - 3'd1;
  wire [2:0] host_newest = pc_wp[1] - 3'd1;
  wire [12:0] il_back = pc_fifo_amount[{1'b0, il_newest[1:0]}];
  wire [12:0] host_back = pc_fifo_amount[{1'b1, host_newest[1:0]}];
  wire [12:0] pc_back_sum = (pc_back[0] ? il_back : 13'd0) + (pc_back[1] ? host_back : 13'd0);

  // ---------------------------------------------------------------------------
  // Granted amounts
  // ---------------------------------------------------------------------------
  assign pc_head_amount = {
    pc_fifo_amount[{1'b1, pc_rp[1][1:0]}], pc_fifo_amount[{1'b0, pc_rp[0][1:0]}]
  };

  integer z;
  always @(posedge clk) begin
    if (rst) begin
      pc_gnt_reg        <= 2'd0;
      pc_go_last        <= 1'b0;
      pc_go_last2       <= 1'b0;
      pc_go_reg         <= 1'b0;
      pc_back_reg       <= 13'd0;
      egress_closed_reg <= 3'd0;
      fit_lim_reg       <= {NQ{1'b0}};
      few_above_reg     <= {NQ{1'b0}};
      small_lim_reg     <= {NQ{1'b0}};
      for (z = 0; z < 2; z = z + 1) begin
        pc_wp[z] <= 3'd0;
        pc_rp[z] <= 3'd0;
      end
    end else begin
      egress_closed_reg <= egress_closed;
      fit_lim_reg       <= fit_lim;
      few_above_reg     <= few_above;
      small_lim_reg     <= small_lim;
      pc_go_last        <= pc_go;
      pc_go_last2       <= pc_go_last;
      pc_go_reg         <= pc_go;
      pc_gnt_reg        <= 2'd0;
      pc_back_reg       <= pc_back_sum;

      if (pc_go) begin
        pc_host_reg   <= pc_host;
        pc_amount_reg <= pc_amount;
      end
      if (pc_charge) begin
        pc_gnt_reg[pc_host_reg]                                <= 1'b1;
        pc_fifo_amount[{pc_host_reg, pc_wp[pc_host_reg][1:0]}] <= {4'd0, pc_amount_reg};
        pc_wp[pc_host_reg]                                     <= pc_wp[pc_host_reg] + 1'b1;
      end
      for (z = 0; z < 2; z = z + 1) begin
        if (pc_back[z]) pc_wp[z] <= (z == 0) ? il_newest : host_newest;
        if (pc_pop[z]) pc_rp[z] <= pc_rp[z] + 1'b1;
      end
    end
  end

endmodule
