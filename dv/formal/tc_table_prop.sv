// =============================================================================
// tc_table_prop.sv : residence table takes, marks, keys and reads
// =============================================================================
`include "tm_defs.vh"

module tc_table_prop (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [15:0] cfg_age,

    input wire [             1:0] pre_load,
    input wire [`TM_TC_KEY_W-1:0] load_key,
    input wire [`TM_TC_KEY_W-1:0] byp_key,
    input wire                    byp_sel,
    input wire                    pre_sel,
    input wire                    alloc_valid,
    input wire                    mark_valid,
    input wire                    mark_good,
    input wire                    look_valid,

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

  integer i;
  integer j;
  integer k;

  // ---------------------------------------------------------------------------
  // Prefetch registers and commit key, wired as in the egress
  // ---------------------------------------------------------------------------
  reg [KW-1:0] pf_key_reg[0:1];
  always @(posedge clk) begin
    if (pre_load[0]) pf_key_reg[0] <= load_key;
    if (pre_load[1]) pf_key_reg[1] <= load_key;
  end

  wire [2*KW-1:0] pre_key = {pf_key_reg[1], pf_key_reg[0]};
  wire [  KW-1:0] look_key = byp_sel ? byp_key : pf_key_reg[pre_sel];

  wire [  IW-1:0] alloc_idx;
  wire            byp_hit;
  wire            pre_hit;
  wire [  IW-1:0] look_idx;
  reg  [  IW-1:0] mark_idx;

  wire            look_hit = byp_sel ? byp_hit : pre_hit;

  tm_tc_table dut (
      .clk        (clk),
      .rst        (rst),
      .cfg_enable (cfg_enable),
      .cfg_age    (cfg_age),
      .pre_key    (pre_key),
      .pre_load   (pre_load),
      .load_key   (load_key),
      .byp_key    (byp_key),
      .byp_sel    (byp_sel),
      .pre_sel    (pre_sel),
      .alloc_valid(alloc_valid),
      .alloc_key  (look_key),
      .alloc_idx  (alloc_idx),
      .mark_valid (mark_valid),
      .mark_idx   (mark_idx),
      .mark_good  (mark_good),
      .look_valid (look_valid),
      .byp_hit    (byp_hit),
      .pre_hit    (pre_hit),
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
  // The two-step Sync in progress, and the takes awaiting their read
  // ---------------------------------------------------------------------------
  reg         started_reg = 1'b0;
  reg         armed_reg;
  reg         sync_open_reg;
  reg [  1:0] sync_age_reg;
  reg         alloc_prev_reg;
  reg [N-1:0] wait_reg;
  reg [  3:0] wait_count;

  always @(*) begin
    wait_count = 4'd0;
    for (i = 0; i < N; i = i + 1) wait_count = wait_count + {3'd0, wait_reg[i]};
  end

  always @(posedge clk) begin
    started_reg <= 1'b1;
    armed_reg   <= started_reg && !rst;
    if (rst) begin
      sync_open_reg  <= 1'b0;
      sync_age_reg   <= 2'd0;
      alloc_prev_reg <= 1'b0;
      wait_reg       <= {N{1'b0}};
    end else begin
      alloc_prev_reg <= alloc_valid;
      if (mark_valid) sync_open_reg <= 1'b0;
      if (alloc_valid) begin
        sync_open_reg <= 1'b1;
        sync_age_reg  <= 2'd0;
        mark_idx      <= alloc_idx;
      end else if (sync_age_reg != 2'd3) sync_age_reg <= sync_age_reg + 2'd1;

      if (rd_valid) wait_reg[rd_idx] <= 1'b0;
      if (look_valid && look_hit) wait_reg[look_idx] <= 1'b1;
      if (!cfg_enable) wait_reg <= {N{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Commit rules of the egress
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg && !rst) begin
      // one commit a cycle, and none while a two-step Sync streams
      assume (!(alloc_valid && look_valid));
      if (sync_open_reg && !mark_valid) assume (!alloc_valid && !look_valid);

      // the mark is the last beat of the open Sync, two or more cycles on
      if (mark_valid) assume (sync_open_reg && sync_age_reg >= 2'd1);

      // the editor reads only entries taken and not yet read, and fewer
      // than eight Follow_Ups lie between their commit and their read
      if (rd_valid) assume (wait_reg[rd_idx]);
      if (look_valid) assume (wait_count < 4'd7);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow state: entries marked bad, and the last lookup
  // ---------------------------------------------------------------------------
  reg [ N-1:0] bad_reg;
  reg          look_prev_reg;
  reg          hit_prev_reg;
  reg [IW-1:0] look_idx_prev_reg;
  reg [KW-1:0] look_key_prev_reg;
  reg [   2:0] state_prev_reg    [0:N-1];

  always @(posedge clk) begin
    look_prev_reg     <= !rst && look_valid;
    hit_prev_reg      <= look_hit;
    look_idx_prev_reg <= look_idx;
    look_key_prev_reg <= look_key;
    for (i = 0; i < N; i = i + 1) state_prev_reg[i] <= dut.state_now[i];
    if (rst) bad_reg <= {N{1'b0}};
    else begin
      if (mark_valid && !mark_good) bad_reg[mark_idx] <= 1'b1;
      if (alloc_valid) bad_reg[alloc_idx] <= 1'b0;
    end
  end

  reg [N-1:0] taken_vec;
  reg [N-1:0] live_vec;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      taken_vec[i] = (dut.state_now[i] == ST_TAKEN) && (state_prev_reg[i] != ST_TAKEN);
      live_vec[i]  = (dut.state_now[i] != ST_FREE) && (dut.state_now[i] != ST_TAKEN);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (armed_reg && !rst) begin
      // a lookup takes at most one entry, the one it names, of its own key
      // and never one marked bad
      assert ((taken_vec & (taken_vec - 1'b1)) == {N{1'b0}});
      for (i = 0; i < N; i = i + 1) begin
        if (taken_vec[i]) begin
          assert (look_prev_reg && hit_prev_reg && look_idx_prev_reg == i[IW-1:0]);
          assert (dut.key_now[i] == look_key_prev_reg);
          assert (!bad_reg[i]);
        end
      end

      // no two live entries share a key
      for (i = 0; i < N; i = i + 1)
      for (j = i + 1; j < N; j = j + 1)
      if (live_vec[i] && live_vec[j]) assert (dut.key_now[i] != dut.key_now[j]);

      // a taken entry stays taken until its read
      for (i = 0; i < N; i = i + 1) if (wait_reg[i]) assert (dut.state_now[i] == ST_TAKEN);

      // induction strengthening: the pending allocation is the open Sync's
      // and its entry the only one allocated, an entry marked bad stays so,
      // every taken entry awaits its read, and the registered compare is
      // current unless an allocation was made in the cycle before
      assert (wait_count < 4'd8);
      assert (dut.pend_reg == alloc_prev_reg);
      if (dut.pend_reg) assert (dut.pend_idx_reg == mark_idx && sync_open_reg);
      for (i = 0; i < N; i = i + 1) begin
        if (dut.state_now[i] == ST_ALLOC) assert (sync_open_reg && mark_idx == i[IW-1:0]);
        if (sync_open_reg && mark_idx == i[IW-1:0])
          assert (dut.state_now[i] == ST_FREE || dut.state_now[i] == ST_ALLOC);
        if (bad_reg[i]) assert (dut.state_now[i] == ST_FREE || dut.state_now[i] == ST_BAD);
        if (dut.state_now[i] == ST_TAKEN) assert (wait_reg[i]);
        assert (dut.state_reg[i] <= ST_TAKEN);
      end
      // allocation order of the entries in use is total
      for (i = 0; i < N; i = i + 1)
      for (j = 0; j < N; j = j + 1)
      if (i != j && dut.state_now[i] != ST_FREE && dut.state_now[j] != ST_FREE) begin
        assert (dut.older_now[i][j] != dut.older_now[j][i]);
        for (k = 0; k < N; k = k + 1)
        if (dut.state_now[k] != ST_FREE && dut.older_now[i][j] && dut.older_now[j][k])
          assert (dut.older_now[i][k]);
      end

      for (i = 0; i < N; i = i + 1)
      if (!alloc_prev_reg) begin
        assert (dut.pre_eq_reg[0][i] == (pf_key_reg[0] == dut.key_now[i]));
        assert (dut.pre_eq_reg[1][i] == (pf_key_reg[1] == dut.key_now[i]));
      end
    end
  end

endmodule
