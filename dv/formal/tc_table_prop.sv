// =============================================================================
// tc_table_prop.sv : residence table takes, marks and keys
// =============================================================================
`include "tm_defs.vh"

module tc_table_prop (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [15:0] cfg_age,

    input wire                      alloc_valid,
    input wire                      alloc_pre,
    input wire [  `TM_TC_KEY_W-1:0] alloc_key,
    input wire                      mark_valid,
    input wire                      mark_good,
    input wire [2*`TM_TC_KEY_W-1:0] pre_key,
    input wire                      look_valid,
    input wire                      look_sel,

    input wire                      fill_valid,
    input wire [  `TM_TC_IDX_W-1:0] fill_idx,
    input wire [`TM_TC_DELTA_W-1:0] fill_delta,
    input wire                      rd_valid,
    input wire [  `TM_TC_IDX_W-1:0] rd_idx
);

  localparam N = `TM_TC_ENTRIES;
  localparam KW = `TM_TC_KEY_W;
  localparam IW = `TM_TC_IDX_W;
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_ALLOC = 3'd1;
  localparam [2:0] ST_BAD = 3'd3;
  localparam [2:0] ST_TAKEN = 3'd4;

  wire [IW-1:0] alloc_idx;
  wire          look_hit;
  wire [IW-1:0] look_idx;
  reg  [IW-1:0] mark_idx;

  tm_tc_table dut (
      .clk        (clk),
      .rst        (rst),
      .cfg_enable (cfg_enable),
      .cfg_age    (cfg_age),
      .alloc_valid(alloc_valid),
      .alloc_pre  (alloc_pre),
      .alloc_key  (alloc_key),
      .alloc_idx  (alloc_idx),
      .mark_valid (mark_valid),
      .mark_idx   (mark_idx),
      .mark_good  (mark_good),
      .pre_key    (pre_key),
      .look_valid (look_valid),
      .look_sel   (look_sel),
      .look_hit   (look_hit),
      .look_idx   (look_idx),
      .fill_valid (fill_valid),
      .fill_idx   (fill_idx),
      .fill_delta (fill_delta),
      .rd_valid   (rd_valid),
      .rd_idx     (rd_idx),
      .rd_delta   (),
      .ev_replace ()
  );

  // ---------------------------------------------------------------------------
  // The two-step Sync in progress, as the egress sends it
  // ---------------------------------------------------------------------------
  reg           started_reg = 1'b0;
  reg           sync_open_reg;
  reg  [   1:0] sync_age_reg;
  reg  [KW-1:0] pre_key_prev_reg                    [0:1];
  reg           alloc_prev_reg;
  reg           armed_reg;

  wire [KW-1:0] look_key = pre_key[look_sel*KW+:KW];

  always @(posedge clk) begin
    started_reg         <= 1'b1;
    armed_reg           <= started_reg && !rst;
    pre_key_prev_reg[0] <= pre_key[0+:KW];
    pre_key_prev_reg[1] <= pre_key[KW+:KW];
    if (rst) begin
      sync_open_reg  <= 1'b0;
      sync_age_reg   <= 2'd0;
      alloc_prev_reg <= 1'b0;
    end else begin
      alloc_prev_reg <= alloc_valid;
      if (mark_valid) sync_open_reg <= 1'b0;
      if (alloc_valid) begin
        sync_open_reg <= 1'b1;
        sync_age_reg  <= 2'd0;
        mark_idx      <= alloc_idx;
      end else if (sync_age_reg != 2'd3) sync_age_reg <= sync_age_reg + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg && !rst) begin
      // one commit a cycle, and none while a Sync streams before its last beat
      assume (!(alloc_valid && look_valid));
      if (sync_open_reg && !mark_valid) assume (!alloc_valid && !look_valid);

      // the mark is the last beat of the open Sync, which has more than two beats
      if (mark_valid) assume (sync_open_reg && sync_age_reg >= 2'd1);

      // a prefetched frame commits a cycle or more after its descriptor came,
      // and its key is that of the selected prefetch register
      if (look_valid || (alloc_valid && alloc_pre)) assume (look_key == pre_key_prev_reg[look_sel]);
      if (alloc_valid && alloc_pre) assume (alloc_key == look_key);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow state: entries marked bad, and the take of the last lookup
  // ---------------------------------------------------------------------------
  reg     [ N-1:0] bad_reg;
  reg              look_prev_reg;
  reg              hit_prev_reg;
  reg     [IW-1:0] look_idx_prev_reg;
  reg     [KW-1:0] look_key_prev_reg;
  reg     [   2:0] state_prev_reg    [0:N-1];
  integer          i;
  integer          j;

  always @(posedge clk) begin
    look_prev_reg     <= !rst && look_valid;
    hit_prev_reg      <= look_hit;
    look_idx_prev_reg <= look_idx;
    look_key_prev_reg <= look_key;
    for (i = 0; i < N; i = i + 1) state_prev_reg[i] <= dut.state_reg[i];
    if (rst) bad_reg <= {N{1'b0}};
    else begin
      if (mark_valid && !mark_good) bad_reg[mark_idx] <= 1'b1;
      if (alloc_valid) bad_reg[alloc_idx] <= 1'b0;
    end
  end

  // entries that became taken in the last cycle
  reg [N-1:0] taken_vec;
  reg [N-1:0] live_vec;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      taken_vec[i] = (dut.state_reg[i] == ST_TAKEN) && (state_prev_reg[i] != ST_TAKEN);
      live_vec[i]  = (dut.state_reg[i] != ST_FREE) && (dut.state_reg[i] != ST_TAKEN);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (armed_reg && !rst) begin
      // a lookup takes at most one entry, of its own key, and names it
      assert ((taken_vec & (taken_vec - 1'b1)) == {N{1'b0}});
      for (i = 0; i < N; i = i + 1) begin
        if (taken_vec[i]) begin
          assert (look_prev_reg && hit_prev_reg && look_idx_prev_reg == i[IW-1:0]);
          assert (dut.key_reg[i] == look_key_prev_reg);
          assert (!bad_reg[i]);
        end
      end

      // no two live entries share a key
      for (i = 0; i < N; i = i + 1)
      for (j = i + 1; j < N; j = j + 1)
      if (live_vec[i] && live_vec[j]) assert (dut.key_reg[i] != dut.key_reg[j]);

      // induction strengthening: the registered key compare is current, only
      // the open Sync's entry is allocated, and an entry marked bad stays so
      for (i = 0; i < N; i = i + 1) begin
        if (dut.state_reg[i] == ST_ALLOC) assert (sync_open_reg && mark_idx == i[IW-1:0]);
        if (sync_open_reg && mark_idx == i[IW-1:0])
          assert (dut.state_reg[i] == ST_FREE || dut.state_reg[i] == ST_ALLOC);
        if (bad_reg[i]) assert (dut.state_reg[i] == ST_FREE || dut.state_reg[i] == ST_BAD);
      end
      for (i = 0; i < N; i = i + 1)
      if (!alloc_prev_reg) begin
        assert (dut.pre_eq_reg[0][i] == (pre_key_prev_reg[0] == dut.key_reg[i]));
        assert (dut.pre_eq_reg[1][i] == (pre_key_prev_reg[1] == dut.key_reg[i]));
      end
    end
  end

endmodule
