// =============================================================================
// node_table_prop.sv : one way per MAC in the node table
// =============================================================================
`include "tm_defs.vh"

module node_table_prop (
    input wire clk,
    input wire rst,
    input wire sweep_start,

    input wire [`TM_MODE_W-1:0] cfg_mode,
    input wire [          47:0] cfg_own_mac,
    input wire                  cfg_il_enable,
    input wire                  cfg_tx_enable,
    input wire                  cfg_table_enable,
    input wire [          14:0] cfg_forget,
    input wire [          14:0] cfg_break,
    input wire [          15:0] now,
    input wire                  sweep_tick,

    input wire        rx_a_take,
    input wire        rx_a_own,
    input wire [47:0] rx_a_mac,
    input wire        rx_b_take,
    input wire        rx_b_own,
    input wire [47:0] rx_b_mac,
    input wire        learn_valid,
    input wire [47:0] learn_mac,
    input wire        host_read,
    input wire [ 7:0] host_index,
    input wire        walk_req,
    input wire [ 7:0] walk_index,

    // the set watched, free but fixed
    input wire [5:0] watched
);

  localparam WAYS = 4;
  localparam ENTRY_W = 83;
  localparam VALID_BIT = 80;

  tm_sup_table dut (
      .clk             (clk),
      .rst             (rst),
      .sweep_start     (sweep_start),
      .cfg_mode        (cfg_mode),
      .cfg_own_mac     (cfg_own_mac),
      .cfg_il_enable   (cfg_il_enable),
      .cfg_tx_enable   (cfg_tx_enable),
      .cfg_table_enable(cfg_table_enable),
      .cfg_forget      (cfg_forget),
      .cfg_break       (cfg_break),
      .now             (now),
      .sweep_tick      (sweep_tick),
      .rx_a_take       (rx_a_take),
      .rx_a_own        (rx_a_own),
      .rx_a_mac        (rx_a_mac),
      .rx_b_take       (rx_b_take),
      .rx_b_own        (rx_b_own),
      .rx_b_mac        (rx_b_mac),
      .learn_valid     (learn_valid),
      .learn_mac       (learn_mac),
      .host_read       (host_read),
      .host_index      (host_index),
      .node_latched    (),
      .node_valid      (),
      .node_proxy      (),
      .node_one_path   (),
      .node_mac        (),
      .node_seen_a     (),
      .node_seen_b     (),
      .walk_req        (walk_req),
      .walk_index      (walk_index),
      .walk_done       (),
      .walk_done_index (),
      .walk_proxy      (),
      .walk_mac        (),
      .init_done       (),
      .node_count      (),
      .own_one_path    (),
      .ev_node_full    (),
      .ev_learn_drop   (),
      .ev_ring_break   ()
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, then every input free
  // ---------------------------------------------------------------------------
  reg       started_reg = 1'b0;
  reg [5:0] watched_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watched_reg <= watched;
  end

  always @(*) begin
    if (!started_reg) assume (rst);
    else assume (watched == watched_reg);
  end

  // ---------------------------------------------------------------------------
  // Watched set
  // ---------------------------------------------------------------------------

  function [5:0] set_of;
    input [47:0] mac;
    begin
      set_of = mac[5:0] ^ mac[11:6] ^ mac[17:12] ^ mac[23:18] ^
               mac[29:24] ^ mac[35:30] ^ mac[41:36] ^ mac[47:42];
    end
  endfunction

  function row_unique;
    input [WAYS*ENTRY_W-1:0] row;
    integer i, j;
    begin
      row_unique = 1'b1;
      for (i = 0; i < WAYS; i = i + 1)
        for (j = i + 1; j < WAYS; j = j + 1)
          if (row[i*ENTRY_W+VALID_BIT] && row[j*ENTRY_W+VALID_BIT] &&
              row[i*ENTRY_W+:48] == row[j*ENTRY_W+:48])
            row_unique = 1'b0;
    end
  endfunction

  function row_own_set;
    input [WAYS*ENTRY_W-1:0] row;
    input [5:0] set;
    integer i;
    begin
      row_own_set = 1'b1;
      for (i = 0; i < WAYS; i = i + 1)
        if (row[i*ENTRY_W+VALID_BIT] && set_of(row[i*ENTRY_W+:48]) != set) row_own_set = 1'b0;
    end
  endfunction

  wire [WAYS*ENTRY_W-1:0] stored = dut.u_rows.g_array.mem[watched];
  wire [WAYS*ENTRY_W-1:0] on_ram = dut.row;

  // The watched row holds table data once the initialization has cleared it.
  wire cleared = !dut.init_reg || (dut.init_row_reg > watched);
  wire op_here = dut.op_valid_reg && (dut.op_set_reg == watched);
  wire keyed = (dut.op_kind_reg == 3'd0) || (dut.op_kind_reg == 3'd1) || (dut.op_kind_reg == 3'd2);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (started_reg && !rst && cleared) begin
      // a MAC is held in at most one way, and only in its own set
      assert (row_unique(stored));
      assert (row_own_set(stored, watched));

      // invariants for the induction: the operation on the watched set works
      // on the row as stored, with compare results of that row and its MAC
      if (dut.op_valid_reg && keyed) assert (dut.op_set_reg == set_of(dut.op_mac_reg));
      if (op_here && !dut.phase_read) assert (on_ram == stored);
      if (op_here && dut.phase_write) begin
        assert (dut.match_reg == dut.match);
        assert (dut.free_reg == dut.free);
      end
    end
  end

endmodule
