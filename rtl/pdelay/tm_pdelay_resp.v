// =============================================================================
// tm_pdelay_resp.v : peer-delay responder, one response outstanding
// =============================================================================
`include "tm_defs.vh"

module tm_pdelay_resp (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 cfg_enable,
    input  wire                 cfg_one_step,
    // received request
    input  wire                 rx_valid,
    input  wire [          3:0] rx_type,
    input  wire [          3:0] rx_sdo,
    input  wire [          7:0] rx_domain,
    input  wire [         63:0] rx_corr,
    input  wire [         79:0] rx_source,
    input  wire [         15:0] rx_seq,
    input  wire [         79:0] rx_ingress,
    input  wire [`TM_RAW_W-1:0] rx_raw,
    // egress report
    input  wire                 ts_valid,
    input  wire [          7:0] ts_tag,
    input  wire [`TM_RAW_W-1:0] ts_raw,
    // frame builder
    output wire                 tx_go,
    output wire [          1:0] tx_kind,
    output wire [          3:0] tx_sdo,
    output wire [          7:0] tx_domain,
    output wire [         15:0] tx_seq,
    output wire [         63:0] tx_corr,
    output wire [         47:0] tx_sec,
    output wire [         31:0] tx_ns,
    output wire [         79:0] tx_requester,
    input  wire                 tx_ack,
    input  wire                 tx_sent,
    output wire                 tx_abandon,
    // status
    output wire                 pending,
    output wire                 ev_busy,
    output wire                 ev_answered
);

  localparam [1:0] KIND_RESP_ONE = 2'd1;
  localparam [1:0] KIND_RESP_TWO = 2'd2;
  localparam [1:0] KIND_FOLLOW = 2'd3;

  localparam [31:0] NS_PER_SEC = 32'd1_000_000_000;

  // A response that has not left whole this long after its request is
  // abandoned, so that a blocked egress or a lost report cannot hold the port.
  localparam [19:0] ANSWER_WAIT = 20'hFFFFF;

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CORR = 4'd1;  // one-step correction
  localparam [3:0] ST_SEND = 4'd2;  // response offered to the builder
  localparam [3:0] ST_SENT = 4'd3;  // one-step response on its way out
  localparam [3:0] ST_REPORT = 4'd4;  // two-step: waiting for the egress report
  localparam [3:0] ST_TURN = 4'd5;  // turnaround
  localparam [3:0] ST_FRAC = 4'd6;  // follow-up correction
  localparam [3:0] ST_NS = 4'd7;  // t3 nanoseconds
  localparam [3:0] ST_WRAP = 4'd8;  // t3 nanoseconds past one second
  localparam [3:0] ST_SEC = 4'd9;  // t3 seconds
  localparam [3:0] ST_FOLLOW = 4'd10;  // follow-up offered to the builder
  localparam [3:0] ST_LAST = 4'd11;  // follow-up on its way out

  reg  [ 3:0] state_reg;
  reg         half_reg;
  reg         carry_reg;
  reg  [31:0] low_reg;
  reg         one_step_reg;
  reg  [19:0] wait_reg;

  reg  [ 3:0] sdo_reg;
  reg  [ 7:0] domain_reg;
  reg  [15:0] seq_reg;
  reg  [63:0] req_corr_reg;
  reg  [79:0] requester_reg;
  reg  [47:0] t2_sec_reg;
  reg  [31:0] t2_ns_reg;
  reg  [63:0] req_raw_reg;
  reg  [63:0] egress_raw_reg;
  reg  [47:0] turn_reg;
  reg  [63:0] out_corr_reg;
  reg  [63:0] ns_sum_reg;
  reg  [31:0] t3_ns_reg;
  reg         sec_carry_reg;
  reg  [47:0] t3_sec_reg;

  wire        idle = (state_reg == ST_IDLE);
  wire        request = rx_valid && (rx_type == `TM_PTP_PDELAY_REQ);

  // Abandonment frees the port for a request ending in the same cycle. It
  // does not look at the last beat's ready, which keeps the egress handshake
  // out of the builder's arbitration and the event outputs.
  wire        expire = !idle && (wait_reg == ANSWER_WAIT) && cfg_enable;
  wire        abandon = expire || (!idle && !cfg_enable);
  wire        accept = request && cfg_enable && (idle || expire);
  wire        report = ts_valid && (ts_tag == {1'b1, seq_reg[6:0]}) && (state_reg == ST_REPORT);

  // ---------------------------------------------------------------------------
  // Split 64-bit adder
  // ---------------------------------------------------------------------------
  // Each 64-bit sum takes two cycles, the low word first with its carry kept,
  // to keep every adder at 32 bits. The operand words are selected by
  // one-hot rows of the adding states, registered for the next cycle: row 0
  // in the low half and row 1 in the high half, so no state decode or half
  // select lies in front of the adder.
  localparam R_CORR = 0;
  localparam R_TURN = 1;
  localparam R_FRAC = 2;
  localparam R_NS = 3;
  localparam R_WRAP = 4;
  localparam R_SEC = 5;

  wire add_done = half_reg;

  reg [5:0] row_reg[0:1];
  reg [5:0] row_now;
  reg [5:0] row_enter;
  always @(*) begin
    row_now = 6'd0;
    case (state_reg)
      ST_CORR: row_now[R_CORR] = 1'b1;
      ST_TURN: row_now[R_TURN] = 1'b1;
      ST_FRAC: row_now[R_FRAC] = 1'b1;
      ST_NS:   row_now[R_NS] = 1'b1;
      ST_WRAP: row_now[R_WRAP] = 1'b1;
      ST_SEC:  row_now[R_SEC] = 1'b1;
      default: ;
    endcase

    // adding state entered at the next edge, as the sequence below moves
    row_enter         = 6'd0;
    row_enter[R_CORR] = accept && cfg_one_step;
    row_enter[R_TURN] = report && !abandon;
    row_enter[R_FRAC] = add_done && row_now[R_TURN] && !abandon;
    row_enter[R_NS]   = add_done && row_now[R_FRAC] && !abandon;
    row_enter[R_WRAP] = add_done && row_now[R_NS] && !abandon;
    row_enter[R_SEC]  = add_done && row_now[R_WRAP] && !abandon;
  end

  wire add_sub = (state_reg == ST_CORR) || (state_reg == ST_TURN) || (state_reg == ST_WRAP);

  reg [31:0] a_word;
  reg [31:0] b_word;
  integer h;
  always @(*) begin
    a_word = 32'd0;
    b_word = 32'd0;
    for (h = 0; h < 2; h = h + 1) begin
      a_word = a_word | ({32{row_reg[h][R_CORR] || row_reg[h][R_FRAC]}} & req_corr_reg[h*32+:32]) |
          ({32{row_reg[h][R_TURN]}} & egress_raw_reg[h*32+:32]) |
          ({32{row_reg[h][R_NS] && h == 0}} & t2_ns_reg) |
          ({32{row_reg[h][R_WRAP]}} & ns_sum_reg[h*32+:32]) |
          ({32{row_reg[h][R_SEC]}} & (h == 0 ? t2_sec_reg[31:0] : {16'd0, t2_sec_reg[47:32]}));
      b_word = b_word | ({32{row_reg[h][R_CORR] || row_reg[h][R_TURN]}} & req_raw_reg[h*32+:32]) |
          ({32{row_reg[h][R_FRAC] && h == 0}} & {16'd0, turn_reg[15:0]}) |
          ({32{row_reg[h][R_NS] && h == 0}} & turn_reg[47:16]) |
          ({32{row_reg[h][R_WRAP] && h == 0}} & NS_PER_SEC) |
          ({32{row_reg[h][R_SEC] && h == 0}} & {31'd0, sec_carry_reg});
    end
  end

  wire [32:0] word_sum = {1'b0, a_word} + {1'b0, add_sub ? ~b_word : b_word} +
                         {32'd0, half_reg ? carry_reg : add_sub};
  wire [63:0] add_result = {word_sum[31:0], low_reg};

  // The carry of the wrap subtraction is the compare of its registered sum
  // with one second, and its low word is already in low_reg, so the t3
  // update waits on neither half of the adder.
  wire wrap = (ns_sum_reg >= {32'd0, NS_PER_SEC});

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= ST_IDLE;
      row_reg[0] <= 6'd0;
      row_reg[1] <= 6'd0;
      half_reg   <= 1'b0;
      carry_reg  <= 1'b0;
      wait_reg   <= 20'd0;
    end else begin
      half_reg   <= 1'b0;
      carry_reg  <= word_sum[32];
      row_reg[0] <= row_enter;
      row_reg[1] <= (half_reg || abandon) ? 6'd0 : row_now;
      wait_reg   <= (wait_reg == ANSWER_WAIT) ? wait_reg : wait_reg + 20'd1;
      case (state_reg)
        ST_IDLE:   ;
        ST_CORR: begin
          half_reg <= !half_reg;
          if (add_done) state_reg <= ST_SEND;
        end
        ST_SEND:   if (tx_ack) state_reg <= one_step_reg ? ST_SENT : ST_REPORT;
        ST_SENT:   if (tx_sent) state_reg <= ST_IDLE;
        ST_REPORT: if (report) state_reg <= ST_TURN;
        ST_TURN, ST_FRAC, ST_NS, ST_WRAP: begin
          half_reg <= !half_reg;
          if (add_done) state_reg <= state_reg + 4'd1;
        end
        ST_SEC: begin
          half_reg <= !half_reg;
          if (add_done) state_reg <= ST_FOLLOW;
        end
        ST_FOLLOW: if (tx_ack) state_reg <= ST_LAST;
        ST_LAST:   if (tx_sent) state_reg <= ST_IDLE;
        default:   state_reg <= ST_IDLE;
      endcase

      if (abandon) begin
        state_reg <= ST_IDLE;
        half_reg  <= 1'b0;
      end
      if (accept) begin
        state_reg <= cfg_one_step ? ST_CORR : ST_SEND;
        wait_reg  <= 20'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (!half_reg) low_reg <= word_sum[31:0];

    if (accept) begin
      one_step_reg  <= cfg_one_step;
      sdo_reg       <= rx_sdo;
      domain_reg    <= rx_domain;
      seq_reg       <= rx_seq;
      req_corr_reg  <= rx_corr;
      requester_reg <= rx_source;
      t2_sec_reg    <= rx_ingress[79:32];
      t2_ns_reg     <= rx_ingress[31:0];
      req_raw_reg   <= rx_raw;
      out_corr_reg  <= 64'd0;
    end

    if (report) egress_raw_reg <= ts_raw;

    if (add_done) begin
      case (state_reg)
        ST_CORR: out_corr_reg <= add_result;
        ST_TURN: turn_reg <= add_result[47:0];
        ST_FRAC: out_corr_reg <= add_result;
        ST_NS: begin
          ns_sum_reg    <= add_result;
          t3_ns_reg     <= add_result[31:0];
          sec_carry_reg <= 1'b0;
        end
        ST_WRAP: begin
          if (wrap) begin
            t3_ns_reg     <= low_reg;
            sec_carry_reg <= 1'b1;
          end
        end
        ST_SEC:  t3_sec_reg <= add_result[47:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Builder requests
  // ---------------------------------------------------------------------------
  wire follow = (state_reg == ST_FOLLOW);

  assign tx_go        = ((state_reg == ST_SEND) || follow) && !abandon;
  assign tx_kind      = follow ? KIND_FOLLOW : one_step_reg ? KIND_RESP_ONE : KIND_RESP_TWO;
  assign tx_sdo       = sdo_reg;
  assign tx_domain    = domain_reg;
  assign tx_seq       = seq_reg;
  assign tx_corr      = out_corr_reg;
  assign tx_sec       = follow ? t3_sec_reg : one_step_reg ? 48'd0 : t2_sec_reg;
  assign tx_ns        = follow ? t3_ns_reg : one_step_reg ? 32'd0 : t2_ns_reg;
  assign tx_requester = requester_reg;

  assign tx_abandon   = abandon;
  assign pending      = !idle;
  assign ev_busy      = expire || (request && cfg_enable && !idle && !abandon);
  assign ev_answered  = accept;

endmodule
