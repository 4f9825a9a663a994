// =============================================================================
// tm_seq_unit.v : sequence numbers shared by both ring copies
// =============================================================================
`include "tm_defs.vh"

module tm_seq_unit (
    input wire clk,
    input wire rst,

    // a new-tag frame was admitted to a ring egress
    input wire                  clr_valid,
    input wire [`TM_CELL_W-1:0] clr_head,

    // ring egress commits
    input  wire [             1:0] req,
    input  wire [2*`TM_CELL_W-1:0] req_head,
    input  wire [        2*48-1:0] req_src,
    output reg  [             1:0] gnt,
    output reg  [            15:0] num,

    output wire        seq_take,
    output wire [47:0] seq_take_src,
    input  wire [15:0] seq_next
);

  localparam CW = `TM_CELL_W;
  localparam S_IDLE = 1'b0;
  localparam S_READ = 1'b1;

  // Each row holds the number of a frame and whether a ring egress has taken
  // it. Admission clears the flag, first through a one-entry buffer when the
  // RAM is busy, and a clear is always served before the next request, so a
  // request never reads the flag of the frame that used the cell before.
  reg             state_reg;
  reg             who_reg;
  reg             rr_reg;
  reg  [  CW-1:0] head_reg;
  reg  [    47:0] src_reg;
  reg             clr_pend_reg;
  reg  [  CW-1:0] clr_head_reg;

  wire            pick_b = req[1] && (!req[0] || rr_reg);
  wire            any = |req;
  wire [  CW-1:0] head = pick_b ? req_head[CW+:CW] : req_head[0+:CW];
  wire [    47:0] src = pick_b ? req_src[48+:48] : req_src[0+:48];
  wire            clr_now = (state_reg == S_IDLE) && (clr_pend_reg || clr_valid);
  wire [  CW-1:0] clr_addr = clr_pend_reg ? clr_head_reg : clr_head;
  wire            start = (state_reg == S_IDLE) && !clr_now && any && !gnt[pick_b];
  wire [    16:0] stored;
  wire            taken = stored[16];
  wire            fresh = (state_reg == S_READ) && !taken;

  tm_ram_sp #(
      .DEPTH(`TM_NCELL),
      .WIDTH(17)
  ) u_seq (
      .clk  (clk),
      .en   (clr_now || start || fresh),
      .we   (clr_now || fresh),
      .addr (clr_now ? clr_addr : fresh ? head_reg : head),
      .wdata(clr_now ? 17'd0 : {1'b1, seq_next}),
      .rdata(stored)
  );

  // the counter in the decision unit advances on this same edge
  assign seq_take     = fresh;
  assign seq_take_src = src_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg    <= S_IDLE;
      rr_reg       <= 1'b0;
      gnt          <= 2'd0;
      clr_pend_reg <= 1'b0;
    end else begin
      gnt <= 2'd0;

      // clear buffer
      if (clr_now) clr_pend_reg <= clr_pend_reg && clr_valid;
      else if (clr_valid) clr_pend_reg <= 1'b1;
      if (clr_valid && !(clr_now && !clr_pend_reg)) clr_head_reg <= clr_head;

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            who_reg   <= pick_b;
            rr_reg    <= !pick_b;
            head_reg  <= head;
            src_reg   <= src;
            state_reg <= S_READ;
          end
        end
        default: begin
          num          <= taken ? stored[15:0] : seq_next;
          gnt[who_reg] <= 1'b1;
          state_reg    <= S_IDLE;
        end
      endcase
    end
  end

endmodule
