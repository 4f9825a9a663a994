// =============================================================================
// tm_axis_rx.v : AXI4-Stream ingress adapter to the internal stream
// =============================================================================
`include "tm_defs.vh"

module tm_axis_rx (
    input wire clk,
    input wire rst,

    // configuration and status
    input wire                 cfg_enable,
    input wire                 init_done,
    input wire                 sweep_start,
    input wire [`TM_LEN_W-1:0] cfg_max_len,

    // AXI4-Stream slave
    input  wire [`TM_DATA_W-1:0] s_axis_tdata,
    input  wire [`TM_KEEP_W-1:0] s_axis_tkeep,
    input  wire                  s_axis_tlast,
    input  wire [ `TM_HTX_W-1:0] s_axis_tuser,
    input  wire                  s_axis_tvalid,
    output wire                  s_axis_tready,

    // internal stream
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`TM_DATA_W-1:0] m_data,
    output wire [`TM_KEEP_W-1:0] m_keep,
    output wire                  m_sof,
    output wire                  m_eof,
    output wire [`TM_STAT_W-1:0] m_status,
    output wire [`TM_CLASS_W-1:0] m_class,
    output wire [              2:0] m_reach,

    // first beat held outside until the buffer grants its frame, and the
    // request or grant of a first beat withdrawn before it was taken
    output reg  start_wait,
    input  wire start_grant,
    output reg  start_cancel,
    output reg  start_return,

    // frame start with its sideband, frame end with status and length
    output wire                  start_valid,
    output wire [ `TM_HTX_W-1:0] start_side,
    output wire                  end_valid,
    output wire [`TM_STAT_W-1:0] end_status,
    output wire [ `TM_LEN_W-1:0] end_len,

    // counter events
    output wire ev_rx,
    output wire ev_fcs_error,
    output wire ev_runt,
    output wire ev_oversize,
    output wire ev_bad_preamble
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam MIN_BYTES = 14;
  localparam FCS_BYTES = 4;
  localparam DEPTH = 2;
  localparam COUNT_W = 2;
  localparam ENTRY_W = `TM_DATA_W + `TM_KEEP_W + 2 + `TM_STAT_W + `TM_HTX_W;

  localparam [`TM_STAT_W-1:0] STAT_OK = {`TM_STAT_W{1'b0}};
  localparam [`TM_STAT_W-1:0] STAT_BAD = 5'b1 << `TM_STAT_XGMII;
  localparam [`TM_STAT_W-1:0] STAT_CUT = (5'b1 << `TM_STAT_XGMII) | (5'b1 << `TM_STAT_TRUNC);
  localparam [`TM_STAT_W-1:0] STAT_OVERSIZE = 5'b1 << `TM_STAT_OVERSIZE;
  localparam [`TM_STAT_W-1:0] STAT_RUNT = 5'b1 << `TM_STAT_RUNT;

  // ===========================================================================
  // Input state
  // ===========================================================================
  reg                  ready_reg;
  reg                  open_reg;
  reg                  discard_reg;
  reg  [`TM_LEN_W-1:0] in_len_reg;
  reg  [`TM_LEN_W-1:0] limit_reg;
  reg  [`TM_LEN_W-1:0] frame_limit_reg;

  // held beat: the newest beat of the open frame, or a finished last beat
  reg                  held_valid_reg;
  reg                  held_done_reg;
  reg                  held_cut_reg;
  reg  [  ENTRY_W-1:0] held_reg;

  // output queue
  reg  [  ENTRY_W-1:0] entry0_reg;
  reg  [  ENTRY_W-1:0] entry1_reg;
  reg  [  COUNT_W-1:0] count_reg;

  wire                 beat = s_axis_tvalid & ready_reg;
  wire                 beat_sof = s_axis_tuser[`TM_TUSER_SOF];
  wire                 beat_bad = s_axis_tuser[`TM_TUSER_BAD];
  wire                 pop = m_valid & m_ready;

  // byte count of the beat, assuming contiguous keep
  reg  [          2:0] beat_bytes;
  always @(*) begin
    if (!s_axis_tlast || s_axis_tkeep[3]) beat_bytes = 3'd4;
    else if (s_axis_tkeep[2]) beat_bytes = 3'd3;
    else if (s_axis_tkeep[1]) beat_bytes = 3'd2;
    else if (s_axis_tkeep[0]) beat_bytes = 3'd1;
    else beat_bytes = 3'd0;
  end

  // ===========================================================================
  // Frame tracking
  // ===========================================================================
  wire                  start_frame = beat & beat_sof;
  wire                  cut_frame = start_frame & open_reg;
  wire                  continue_frame = beat & ~beat_sof & open_reg;
  wire                  take_beat = start_frame | continue_frame;

  // The length and its tests are formed from registers for every byte count,
  // so that the beat only selects finished results and no adder follows the
  // port. The start bit rather than tvalid selects, because they are used only
  // where the beat is taken.
  wire [`TM_LEN_W-1:0] frame_sum[0:7];
  wire [          7:0] long_at_start;
  wire [          7:0] long_in_frame;
  wire [          7:0] short_at_start;
  wire [          7:0] short_in_frame;

  genvar count;
  generate
    for (count = 0; count < 8; count = count + 1) begin : g_long
      localparam [`TM_LEN_W-1:0] BYTES = count;
      assign frame_sum[count] = in_len_reg + BYTES;
      if (count == 0) begin : g_empty
        assign long_at_start[count] = 1'b0;
      end else begin : g_bytes
        assign long_at_start[count] = BYTES > limit_reg;
      end
      assign long_in_frame[count]  = frame_sum[count] > frame_limit_reg;
      assign short_at_start[count] = BYTES < MIN_BYTES;
      assign short_in_frame[count] = frame_sum[count] < MIN_BYTES;
    end
  endgenerate

  wire [`TM_LEN_W-1:0] len_sum = beat_sof ? {{(`TM_LEN_W - 3) {1'b0}}, beat_bytes} : frame_sum[beat_bytes];
  wire too_long = beat_sof ? long_at_start[beat_bytes] : long_in_frame[beat_bytes];
  wire too_short = beat_sof ? short_at_start[beat_bytes] : short_in_frame[beat_bytes];

  // a beat ends its frame at tlast or where it first passes the limit
  wire                  beat_ends = s_axis_tlast | too_long;

  reg  [`TM_STAT_W-1:0] beat_status;
  always @(*) begin
    if (!s_axis_tlast) beat_status = STAT_OVERSIZE;
    else if (beat_bad) beat_status = STAT_BAD;
    else if (too_long) beat_status = STAT_OVERSIZE;
    else if (too_short) beat_status = STAT_RUNT;
    else beat_status = STAT_OK;
  end

  wire [ENTRY_W-1:0] beat_entry = {
    s_axis_tuser, beat_ends ? beat_status : STAT_OK, beat_ends, beat_sof, s_axis_tkeep, s_axis_tdata
  };

  // the held beat leaves when a beat follows it in the frame, when a new start
  // cuts the frame, or on its own once it is a last beat
  wire room = (count_reg < DEPTH) | pop;
  wire push = held_valid_reg & ((held_done_reg & room) | take_beat);
  wire [ENTRY_W-1:0] push_entry = (cut_frame | held_cut_reg) ?
      {held_reg[ENTRY_W-1:ENTRY_W-`TM_HTX_W], STAT_CUT, 1'b1,
       held_reg[`TM_DATA_W+`TM_KEEP_W], held_reg[`TM_DATA_W+`TM_KEEP_W-1:0]} :
      held_reg;

  wire open_next = take_beat ? ~beat_ends : open_reg;
  wire discard_next = (take_beat & ~s_axis_tlast & too_long) |
                      (discard_reg & ~(beat & (s_axis_tlast | beat_sof)));

  // A frame still open at a mode change was taken for the old mode. Its
  // newest beat ends it as a cut frame, and the rest is discarded once
  // tready rises again. The cut is kept as a flag beside the held beat and
  // applied at the push, so the held beat loads only on take_beat.
  wire sweep_cut = sweep_start & open_next;

  // ===========================================================================
  // Start grants
  // ===========================================================================
  // A first beat is taken only with a grant from the buffer, so a frame that
  // may not enter waits outside with tready low. A start bit inside an open
  // or discarded frame is taken at once, and the grant the buffer then gives
  // that frame pays it off instead of opening the next one. Start bits can
  // follow each other before the first is paid, so the owed grants are
  // counted and each grant pays the oldest. Every owed frame keeps its first
  // beat in the held beat or the output queue until it is paid, so at most
  // three are owed. No request is raised while a grant is owed, so every
  // grant that arrives outside an owed one belongs to the waiting first beat.
  //
  // A request or grant whose first beat is gone (withdrawn, port disabled or
  // mode write) is dropped at the next edge. The cancel stops the request in
  // the buffer and the return gives back a grant already delivered.
  //
  // The buffer sizes the precharge from MAX_LEN at most two cycles before the
  // grant, and the adapter takes the frame limit at the first beat. A MAX_LEN
  // write seen while a first beat waits therefore drops its request or grant
  // as well, and the beat asks again under the new value. A frame whose grant
  // is owed already has its limit, so a write lowers that limit instead.
  reg                  token_reg;
  reg [              1:0] owed_reg;
  reg [`TM_CLASS_W-1:0] start_class_reg;
  reg [              2:0] start_reach_reg;
  reg [  `TM_LEN_W-1:0] max_len_last_reg;

  // egresses a host frame may leave by: both rings if redundant, else its mask
  wire [3:0] beat_mask = s_axis_tuser[`TM_HTX_MASK];
  wire [2:0] beat_reach = s_axis_tuser[`TM_HTX_REDUNDANT] ? 3'b011 : beat_mask[2:0];

  wire start_allowed = init_done & cfg_enable & ~sweep_start;
  wire start_open = start_allowed & s_axis_tvalid & beat_sof;
  wire max_len_moved = cfg_max_len != max_len_last_reg;
  wire start_kept = beat_sof & (ready_reg | (start_allowed & ~max_len_moved));
  wire claim = start_wait | token_reg;
  wire drop = claim & ~(s_axis_tvalid & start_kept);

  // owed grants, the oldest paid first
  wire       owing = owed_reg != 2'd0;
  wire [1:0] owed_paid = owed_reg - {1'b0, start_grant & owing};
  wire       owe_left = owed_paid != 2'd0;

  // frame limit under the value written now, for a frame that owes its grant
  wire [`TM_LEN_W-1:0] limit_now = (cfg_max_len < FCS_BYTES) ? {`TM_LEN_W{1'b0}} : cfg_max_len - FCS_BYTES;
  wire                 lower_at_start = max_len_moved & (limit_now < limit_reg);
  wire                 lower_owed = max_len_moved & owe_left & (limit_now < frame_limit_reg);

  always @(posedge clk) begin
    max_len_last_reg <= cfg_max_len;
  end

  wire token_now = token_reg | (start_grant & ~owing);
  wire token_next = token_now & ~start_frame & ~drop;
  wire [1:0] owed_next = owed_paid + {1'b0, start_frame & ~token_now};
  wire owe_next = owe_left | (start_frame & ~token_now);
  wire first_waits = s_axis_tvalid & beat_sof & ~beat;
  wire stray_waits = s_axis_tvalid & ~beat_sof & ~beat;
  wire gate_next = open_next | discard_next | token_next | stray_waits;

  wire [COUNT_W-1:0] count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
                                  {{(COUNT_W - 1) {1'b0}}, pop};
  // init_done falls in the cycle after a sweep starts, so the start itself
  // clears the registered ready for that cycle.
  wire active_next = init_done & ~sweep_start & (open_next | discard_next | cfg_enable);

  always @(posedge clk) begin
    if (rst) begin
      ready_reg       <= 1'b0;
      token_reg       <= 1'b0;
      owed_reg        <= 2'd0;
      start_wait      <= 1'b0;
      start_cancel    <= 1'b0;
      start_return    <= 1'b0;
      open_reg        <= 1'b0;
      discard_reg     <= 1'b0;
      in_len_reg      <= {`TM_LEN_W{1'b0}};
      held_valid_reg  <= 1'b0;
      held_done_reg   <= 1'b0;
      limit_reg       <= {`TM_LEN_W{1'b0}};
      frame_limit_reg <= {`TM_LEN_W{1'b0}};
    end else begin
      ready_reg    <= active_next & (count_next < DEPTH) & gate_next;
      token_reg    <= token_next;
      owed_reg     <= owed_next;
      start_wait   <= start_open & ~beat & ~open_next & ~discard_next & ~token_next & ~owe_next & ~drop;
      start_cancel <= drop;
      start_return <= drop & token_now;
      open_reg     <= open_next & ~sweep_cut;
      discard_reg  <= discard_next | sweep_cut;
      limit_reg    <= limit_now;

      if (take_beat) begin
        in_len_reg     <= len_sum;
        held_valid_reg <= 1'b1;
        held_done_reg  <= beat_ends | sweep_cut;
      end else if (push) begin
        held_valid_reg <= 1'b0;
        held_done_reg  <= 1'b0;
      end else if (sweep_cut) begin
        held_done_reg <= 1'b1;
      end

      if (start_frame) frame_limit_reg <= (~token_now & lower_at_start) ? limit_now : limit_reg;
      else if (lower_owed) frame_limit_reg <= limit_now;
    end
  end

  always @(posedge clk) begin
    if (take_beat) held_reg <= beat_entry;
    held_cut_reg <= sweep_cut | (held_cut_reg & ~take_beat);
    if (first_waits) start_class_reg <= s_axis_tuser[`TM_HTX_CLASS];
    if (first_waits) start_reach_reg <= beat_reach;
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  // A free entry takes the pushed beat whether or not a push comes, so the
  // source's tvalid only moves the count and never the entry enables. An
  // entry past the count is never read.
  always @(posedge clk) begin
    if (pop) begin
      entry0_reg <= (count_reg == 2'd2) ? entry1_reg : push_entry;
      if (count_reg == 2'd2) entry1_reg <= push_entry;
    end else begin
      if (count_reg == 2'd0) entry0_reg <= push_entry;
      if (count_reg == 2'd1) entry1_reg <= push_entry;
    end
  end

  assign s_axis_tready = ready_reg;
  assign m_valid       = (count_reg != 2'd0);
  assign m_data        = entry0_reg[`TM_DATA_W-1:0];
  assign m_keep        = entry0_reg[`TM_DATA_W+:`TM_KEEP_W];
  assign m_sof         = entry0_reg[`TM_DATA_W+`TM_KEEP_W];
  assign m_eof         = entry0_reg[`TM_DATA_W+`TM_KEEP_W+1];
  assign m_status      = entry0_reg[`TM_DATA_W+`TM_KEEP_W+2+:`TM_STAT_W];

  // class of the waiting first beat, else of the head beat, valid with m_sof
  wire [`TM_HTX_W-1:0] head_side = entry0_reg[ENTRY_W-1-:`TM_HTX_W];
  wire [3:0] head_mask = head_side[`TM_HTX_MASK];
  assign m_class = start_wait ? start_class_reg : head_side[`TM_HTX_CLASS];
  assign m_reach = start_wait ? start_reach_reg :
                   head_side[`TM_HTX_REDUNDANT] ? 3'b011 : head_mask[2:0];

  // ===========================================================================
  // Frame start and end reports
  // ===========================================================================
  reg [           2:0] out_bytes;
  reg [ `TM_LEN_W-1:0] out_len_reg;
  reg                  start_valid_reg;
  reg [ `TM_HTX_W-1:0] start_side_reg;
  reg                  end_valid_reg;
  reg [`TM_STAT_W-1:0] end_status_reg;
  reg [ `TM_LEN_W-1:0] end_len_reg;

  always @(*) begin
    if (m_keep[3]) out_bytes = 3'd4;
    else if (m_keep[2]) out_bytes = 3'd3;
    else if (m_keep[1]) out_bytes = 3'd2;
    else if (m_keep[0]) out_bytes = 3'd1;
    else out_bytes = 3'd0;
  end

  wire [`TM_LEN_W-1:0] out_len_sum = (m_sof ? {`TM_LEN_W{1'b0}} : out_len_reg) +
                                     {{(`TM_LEN_W - 3) {1'b0}}, out_bytes};

  always @(posedge clk) begin
    if (rst) begin
      out_len_reg     <= {`TM_LEN_W{1'b0}};
      start_valid_reg <= 1'b0;
      end_valid_reg   <= 1'b0;
    end else begin
      start_valid_reg <= pop & m_sof;
      end_valid_reg   <= pop & m_eof;
      if (pop) out_len_reg <= out_len_sum;
    end
  end

  always @(posedge clk) begin
    if (pop && m_sof) start_side_reg <= entry0_reg[ENTRY_W-1-:`TM_HTX_W];
    if (pop && m_eof) begin
      end_status_reg <= m_status;
      end_len_reg    <= out_len_sum;
    end
  end

  assign start_valid = start_valid_reg;
  assign start_side = start_side_reg;
  assign end_valid = end_valid_reg;
  assign end_status = end_status_reg;
  assign end_len = end_len_reg;

  // one reason is counted for each bad frame
  assign ev_rx = end_valid_reg;
  assign ev_bad_preamble = end_valid_reg & end_status_reg[`TM_STAT_TRUNC];
  assign ev_fcs_error    = end_valid_reg & end_status_reg[`TM_STAT_XGMII] & ~end_status_reg[`TM_STAT_TRUNC];
  assign ev_oversize = end_valid_reg & end_status_reg[`TM_STAT_OVERSIZE];
  assign ev_runt = end_valid_reg & end_status_reg[`TM_STAT_RUNT];

endmodule
