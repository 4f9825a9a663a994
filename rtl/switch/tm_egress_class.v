// =============================================================================
// tm_egress_class.v : strict classes and deficit round robin search
// =============================================================================
`include "tm_defs.vh"

module tm_egress_class (
    input wire clk,

    input wire [              3:0] cfg_strict,
    input wire [`TM_NCLASS*16-1:0] cfg_quantum,
    input wire [   `TM_NCLASS-1:0] q_nonempty,
    input wire [   `TM_NCLASS-1:0] q_head_valid,

    // deficit round robin state of the egress
    input wire [              2:0] drr_cls,
    input wire [`TM_NCLASS*18-1:0] deficit,

    output wire        [`TM_NCLASS-1:0] strict_busy,
    output wire        [`TM_NCLASS-1:0] drr_busy,
    output reg         [           2:0] best_strict,
    output reg         [           2:0] drr_step,
    output reg                          drr_found,
    output wire signed [          17:0] drr_refill,
    output wire                         drr_refill_go,
    output wire                         drr_cur_ok
);

  localparam NC = `TM_NCLASS;

  // ---------------------------------------------------------------------------
  // Class sets
  // ---------------------------------------------------------------------------
  // The strict set is registered from its configuration so that no path
  // starts at cfg_strict. It follows a change one cycle later.
  wire [3:0] strict_n = (cfg_strict > 4'd8) ? 4'd8 : cfg_strict;
  reg [NC-1:0] strict_next;
  reg [NC-1:0] strict_set;
  integer i;
  always @(*) begin
    for (i = 0; i < NC; i = i + 1) strict_next[i] = ({1'b0, i[3:0]} + {1'b0, strict_n} >= 5'd8);
  end

  always @(posedge clk) strict_set <= strict_next;
  assign strict_busy = q_nonempty & strict_set;
  assign drr_busy    = q_nonempty & ~strict_set;

  always @(*) begin
    best_strict = 3'd0;
    for (i = 0; i < NC; i = i + 1) if (strict_busy[i]) best_strict = i[2:0];
  end

  // ---------------------------------------------------------------------------
  // Deficit round robin
  // ---------------------------------------------------------------------------
  reg [2:0] cand;
  always @(*) begin
    drr_step  = drr_cls;
    drr_found = 1'b0;
    for (i = NC; i >= 1; i = i - 1) begin
      cand = drr_cls + i[2:0];
      if (drr_busy[cand]) begin
        drr_step  = cand;
        drr_found = 1'b1;
      end
    end
  end

  // every class's refilled deficit in parallel, selected after the search
  reg signed [17:0] refill[0:NC-1];
  always @(*) begin
    for (i = 0; i < NC; i = i + 1)
    refill[i] = $signed(deficit[i*18+:18]) + $signed({2'b00, cfg_quantum[i*16+:16]});
  end

  reg [NC-1:0] refill_go;
  always @(*) begin
    for (i = 0; i < NC; i = i + 1) refill_go[i] = (refill[i] > 0) && q_head_valid[i];
  end

  wire signed [17:0] cur_deficit = deficit[drr_cls*18+:18];
  assign drr_refill    = refill[drr_step];
  assign drr_refill_go = refill_go[drr_step];
  assign drr_cur_ok    = drr_busy[drr_cls] && (cur_deficit > 0);

endmodule
