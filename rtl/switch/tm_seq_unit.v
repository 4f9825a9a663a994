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
  localparam S_IDLE = 2'd0;
  localparam S_READ = 2'd1;

  reg  [`TM_NCELL-1:0] taken_reg;
  reg  [          1:0] state_reg;
  reg                  who_reg;
  reg                  rr_reg;

  wire                 pick_b = req[1] && (!req[0] || rr_reg);
  wire                 any = |req;
  wire [       CW-1:0] head = pick_b ? req_head[CW+:CW] : req_head[0+:CW];
  wire [         47:0] src = pick_b ? req_src[48+:48] : req_src[0+:48];
  wire                 start = (state_reg == S_IDLE) && any && !gnt[pick_b];
  wire                 fresh = start && !taken_reg[head];
  wire [         15:0] stored;

  tm_ram_sp #(
      .DEPTH(`TM_NCELL),
      .WIDTH(16)
  ) u_seq (
      .clk  (clk),
      .en   (start),
      .we   (fresh),
      .addr (head),
      .wdata(seq_next),
      .rdata(stored)
  );

  // the counter in the decision unit advances on this same edge
  assign seq_take     = fresh;
  assign seq_take_src = src;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= {`TM_NCELL{1'b0}};
      state_reg <= S_IDLE;
      rr_reg    <= 1'b0;
      gnt       <= 2'd0;
    end else begin
      gnt <= 2'd0;
      if (clr_valid) taken_reg[clr_head] <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            who_reg <= pick_b;
            rr_reg  <= !pick_b;
            if (fresh) begin
              taken_reg[head] <= 1'b1;
              num             <= seq_next;
              gnt[pick_b]     <= 1'b1;
            end else begin
              state_reg <= S_READ;
            end
          end
        end
        default: begin
          num          <= stored;
          gnt[who_reg] <= 1'b1;
          state_reg    <= S_IDLE;
        end
      endcase
    end
  end

endmodule
