// =============================================================================
// tm_tc_table_chk.sv : residence table lookups and keys
// =============================================================================
`include "tm_defs.vh"

module tm_tc_table_chk (
    input wire clk,
    input wire rst,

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
