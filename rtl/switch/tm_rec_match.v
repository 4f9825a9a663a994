// =============================================================================
// tm_rec_match.v : finds a frame among the writers' open records
// =============================================================================
`include "tm_defs.vh"

module tm_rec_match #(
    parameter NREC  = 16,
    parameter END_W = `TM_CELL_W + 12 + `TM_STAT_W + 7,
    parameter REC_W = 2 + `TM_CELL_W + 7 + END_W
) (
    input  wire [NREC*REC_W-1:0] rec_bus,
    input  wire [`TM_CELL_W-1:0] head,
    output reg                   found,
    output reg                   done,
    output reg  [           6:0] written,
    output reg  [     END_W-1:0] info
);

  localparam CW = `TM_CELL_W;

  integer i;
  reg [REC_W-1:0] rec;
  always @(*) begin
    found   = 1'b0;
    done    = 1'b0;
    written = 7'd0;
    info    = {END_W{1'b0}};
    for (i = 0; i < NREC; i = i + 1) begin
      rec = rec_bus[i*REC_W+:REC_W];
      if (rec[REC_W-1] && rec[END_W+7+:CW] == head) begin
        found   = 1'b1;
        done    = rec[REC_W-2];
        written = rec[END_W+:7];
        info    = rec[END_W-1:0];
      end
    end
  end

endmodule
