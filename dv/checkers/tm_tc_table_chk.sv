// =============================================================================
// tm_tc_table_chk.sv : residence table lookups and keys
// =============================================================================
`include "tm_defs.vh"

module tm_tc_table_chk (
    input wire clk,
    input wire rst,

    input wire                          alloc_valid,
    input wire [   `TM_TC_IDX_W-1:0]    alloc_idx,
    input wire                          mark_valid,
    input wire [   `TM_TC_IDX_W-1:0]    mark_idx,
    input wire                          mark_good,
    input wire                          look_valid,
    input wire                          look_sel,
    input wire                          look_hit,
    input wire [ `TM_TC_ENTRIES-1:0]    hit_vec,
    input wire [   `TM_TC_IDX_W-1:0]    look_idx,
    input wire [ 2*`TM_TC_KEY_W-1:0]    pre_key,
    input wire [`TM_TC_ENTRIES*3-1:0]   states,
    input wire [`TM_TC_ENTRIES*`TM_TC_KEY_W-1:0] keys
);

  localparam N = `TM_TC_ENTRIES;
  localparam KW = `TM_TC_KEY_W;
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_BAD = 3'd3;
  localparam [2:0] ST_TAKEN = 3'd4;

  integer i;
  integer j;

  wire [KW-1:0] look_key = pre_key[look_sel*KW+:KW];
  wire [KW-1:0] hit_key = keys[look_idx*KW+:KW];

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  a_one_entry_taken :
  assert property (@(posedge clk) disable iff (rst) look_valid |-> $onehot0(hit_vec))
  else $error("tm_tc_table_chk: a Follow_Up takes entries %b", hit_vec);

  a_own_key_taken :
  assert property (@(posedge clk) disable iff (rst) look_valid && hit_vec != 0 |-> hit_key == look_key)
  else $error("tm_tc_table_chk: entry %0d of key %h taken for key %h", look_idx, hit_key, look_key);

  a_bad_never_taken :
  assert property (@(posedge clk) disable iff (rst)
                   look_valid && hit_vec != 0 |-> states[look_idx*3+:3] != ST_BAD)
  else $error("tm_tc_table_chk: bad entry %0d taken", look_idx);

  // takes of an entry marked in the same cycle, read by the testbench
  localparam [2:0] ST_ALLOC = 3'd1;
  integer marked_takes;
  always @(posedge clk) begin
    if (rst) marked_takes <= 0;
    else if (look_valid && hit_vec != 0 && states[look_idx*3+:3] == ST_ALLOC) marked_takes <= marked_takes + 1;
  end

  // ---------------------------------------------------------------------------
  // Takes seen in the entry states, as the formal proof states them
  // ---------------------------------------------------------------------------
  reg [N-1:0] bad_reg;
  always @(posedge clk) begin
    if (rst) bad_reg <= {N{1'b0}};
    else begin
      if (mark_valid && !mark_good) bad_reg[mark_idx] <= 1'b1;
      if (alloc_valid) bad_reg[alloc_idx] <= 1'b0;
    end
  end

  reg [N*3-1:0] states_prev_reg;
  always @(posedge clk) states_prev_reg <= states;

  reg [N-1:0] taken_vec;
  always @(*) begin
    for (i = 0; i < N; i = i + 1)
    taken_vec[i] = (states[i*3+:3] == ST_TAKEN) && (states_prev_reg[i*3+:3] != ST_TAKEN);
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (rst) $onehot0(taken_vec))
  else $error("tm_tc_table_chk: entries %b taken in one cycle", taken_vec);

  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_entry
      a_take_named :
      assert property (@(posedge clk) disable iff (rst) !$past(rst) && taken_vec[e] |->
                       $past(look_valid && look_hit && look_idx == e))
      else $error("tm_tc_table_chk: entry %0d taken without a lookup naming it", e);

      a_take_own_key :
      assert property (@(posedge clk) disable iff (rst) !$past(rst) && taken_vec[e] |->
                       keys[e*KW+:KW] == $past(look_key))
      else $error("tm_tc_table_chk: entry %0d taken by another key", e);

      a_marked_bad_not_taken :
      assert property (@(posedge clk) disable iff (rst) !$past(rst) && taken_vec[e] |-> !bad_reg[e])
      else $error("tm_tc_table_chk: entry %0d taken after a bad mark", e);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // At most one untaken entry per key
  // ---------------------------------------------------------------------------
  reg twice;
  always @(*) begin
    twice = 1'b0;
    for (i = 0; i < N; i = i + 1)
    for (j = i + 1; j < N; j = j + 1)
    if (states[i*3+:3] != ST_FREE && states[i*3+:3] != ST_TAKEN &&
        states[j*3+:3] != ST_FREE && states[j*3+:3] != ST_TAKEN && keys[i*KW+:KW] == keys[j*KW+:KW])
      twice = 1'b1;
  end

  a_one_entry_per_key :
  assert property (@(posedge clk) disable iff (rst) !twice)
  else $error("tm_tc_table_chk: two untaken entries hold one key");

endmodule

bind tm_tc_table tm_tc_table_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .alloc_valid(alloc_valid),
    .alloc_idx (alloc_idx),
    .mark_valid(mark_valid),
    .mark_idx  (mark_idx),
    .mark_good (mark_good),
    .look_valid(look_valid),
    .look_sel  (look_sel),
    .look_hit  (look_hit),
    .hit_vec   (hit_vec),
    .look_idx  (look_idx),
    .pre_key   (pre_key),
    .states    ({state_reg[7], state_reg[6], state_reg[5], state_reg[4],
                 state_reg[3], state_reg[2], state_reg[1], state_reg[0]}),
    .keys      ({key_reg[7], key_reg[6], key_reg[5], key_reg[4], key_reg[3], key_reg[2], key_reg[1], key_reg[0]})
);
