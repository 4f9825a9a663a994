// =============================================================================
// tm_tc_table_chk.sv : residence table lookups and keys
// =============================================================================
`include "tm_defs.vh"

module tm_tc_table_chk (
    input wire clk,
    input wire rst,

    input wire                          cfg_enable,
    input wire                          alloc_valid,
    input wire [   `TM_TC_IDX_W-1:0]    alloc_idx,
    input wire                          mark_valid,
    input wire [   `TM_TC_IDX_W-1:0]    mark_idx,
    input wire                          mark_good,
    input wire                          rd_valid,
    input wire [   `TM_TC_IDX_W-1:0]    rd_idx,
    input wire                          byp_hit,
    input wire                          pre_hit,
    input wire                          look_valid,
    input wire                          byp_sel,
    input wire                          pre_sel,
    input wire [   `TM_TC_KEY_W-1:0]    byp_key,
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

  wire [KW-1:0] look_key = byp_sel ? byp_key : pre_key[pre_sel*KW+:KW];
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
  wire look_hit = byp_sel ? byp_hit : pre_hit;

  reg [N-1:0] bad_reg;
  reg [N-1:0] wait_reg;
  always @(posedge clk) begin
    if (rst) begin
      bad_reg  <= {N{1'b0}};
      wait_reg <= {N{1'b0}};
    end else begin
      if (mark_valid && !mark_good) bad_reg[mark_idx] <= 1'b1;
      if (alloc_valid) bad_reg[alloc_idx] <= 1'b0;

      // a disable frees every entry, taken ones included
      if (rd_valid) wait_reg[rd_idx] <= 1'b0;
      if (look_valid && look_hit) wait_reg[look_idx] <= 1'b1;
      if (!cfg_enable) wait_reg <= {N{1'b0}};
    end
  end

  reg [N*3-1:0] states_prev_reg;
  always @(posedge clk) states_prev_reg <= states;

  reg [N-1:0] taken_vec;
  integer t;
  always @(*) begin
    for (t = 0; t < N; t = t + 1)
    taken_vec[t] = (states[t*3+:3] == ST_TAKEN) && (states_prev_reg[t*3+:3] != ST_TAKEN);
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (rst) $onehot0(taken_vec))
  else $error("tm_tc_table_chk: entries %b taken in one cycle", taken_vec);

  a_alloc_not_waiting :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !wait_reg[alloc_idx])
  else $error("tm_tc_table_chk: entry %0d allocated before its read", alloc_idx);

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
      assert property (@(posedge clk) disable iff (rst) !$past(rst) && taken_vec[e] |-> !$past(bad_reg[e]))
      else $error("tm_tc_table_chk: entry %0d taken after a bad mark", e);

      a_taken_until_read :
      assert property (@(posedge clk) disable iff (rst) wait_reg[e] |-> states[e*3+:3] == ST_TAKEN)
      else $error("tm_tc_table_chk: entry %0d left the taken state before its read", e);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // At most one untaken entry per key
  // ---------------------------------------------------------------------------
  reg twice;
  integer i;
  integer j;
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
    .cfg_enable(cfg_enable),
    .alloc_valid(alloc_valid),
    .alloc_idx (alloc_idx),
    .mark_valid(mark_valid),
    .mark_idx  (mark_idx),
    .mark_good (mark_good),
    .rd_valid  (rd_valid),
    .rd_idx    (rd_idx),
    .byp_hit   (byp_hit),
    .pre_hit   (pre_hit),
    .look_valid(look_valid),
    .byp_sel   (byp_sel),
    .pre_sel   (pre_sel),
    .byp_key   (byp_key),
    .hit_vec   (hit_vec),
    .look_idx  (look_idx),
    .pre_key   (pre_key),
    .states    ({state_now[7], state_now[6], state_now[5], state_now[4],
                 state_now[3], state_now[2], state_now[1], state_now[0]}),
    .keys      ({key_now[7], key_now[6], key_now[5], key_now[4], key_now[3], key_now[2], key_now[1], key_now[0]})
);
