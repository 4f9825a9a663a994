// =============================================================================
// tm_frame_edit_cut.v : PRP trailer removal ahead of the tag editor
// =============================================================================
`include "tm_defs.vh"

module tm_frame_edit_cut (
    input wire clk,
    input wire rst,

    // from the egress scheduler
    input  wire                  s_valid,
    output reg                   s_ready,
    input  wire [`TM_DATA_W-1:0] s_data,
    input  wire [`TM_KEEP_W-1:0] s_keep,
    input  wire                  s_sof,
    input  wire                  s_eof,
    input  wire [`TM_STAT_W-1:0] s_status,
    input  wire [`TM_DESC_W-1:0] s_desc,
    input  wire [`TM_TIME_W-1:0] s_ts,
    input  wire [ `TM_RAW_W-1:0] s_raw,
    input  wire                  s_strip,

    // to the tag editor
    output reg                   m_valid,
    input  wire                  m_ready,
    output reg  [`TM_DATA_W-1:0] m_data,
    output reg  [`TM_KEEP_W-1:0] m_keep,
    output reg                   m_sof,
    output reg                   m_eof,
    output reg  [`TM_STAT_W-1:0] m_status,
    output reg  [`TM_DESC_W-1:0] m_desc,
    output reg  [`TM_TIME_W-1:0] m_ts,
    output reg  [ `TM_RAW_W-1:0] m_raw
);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  // A stripped frame keeps its two newest beats back, which always cover the
  // six trailer bytes. Every other frame passes through without a register.
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_PASS = 2'd0;  // between frames, or a frame kept whole
  localparam [STATE_W-1:0] ST_ONE = 2'd1;  // first beat held
  localparam [STATE_W-1:0] ST_TWO = 2'd2;  // two beats held, the older one goes out next
  localparam [STATE_W-1:0] ST_LAST = 2'd3;  // the held beat is the frame's last

  localparam [`TM_STAT_W-1:0] STAT_TRUNC = 1 << `TM_STAT_TRUNC;

  reg  [   STATE_W-1:0] state_reg;
  reg  [`TM_DATA_W-1:0] older_reg;
  reg                   older_sof_reg;
  reg  [`TM_DATA_W-1:0] newer_reg;
  reg  [`TM_KEEP_W-1:0] last_keep_reg;
  reg  [`TM_STAT_W-1:0] last_status_reg;
  reg  [`TM_DESC_W-1:0] desc_reg;
  reg  [`TM_TIME_W-1:0] ts_reg;
  reg  [ `TM_RAW_W-1:0] raw_reg;

  wire                  start_strip = s_valid && s_sof && s_strip;

  // ---------------------------------------------------------------------------
  // Bytes left on the last output beat
  // ---------------------------------------------------------------------------
  reg  [           2:0] in_bytes;
  always @(*) begin
    case (s_keep)
      4'b0001: in_bytes = 3'd1;
      4'b0011: in_bytes = 3'd2;
      4'b0111: in_bytes = 3'd3;
      default: in_bytes = 3'd4;
    endcase
  end

  // what is left of the held beat when the last beat holds three or four bytes
  wire [`TM_KEEP_W-1:0] rest_keep = in_bytes == 3'd4 ? 4'b0011 : 4'b0001;

  // ---------------------------------------------------------------------------
  // Output selection
  // ---------------------------------------------------------------------------
  reg                   take;
  reg  [   STATE_W-1:0] state_next;

  always @(*) begin
    m_valid    = 1'b0;
    m_data     = older_reg;
    m_keep     = 4'b1111;
    m_sof      = older_sof_reg;
    m_eof      = 1'b0;
    m_status   = {`TM_STAT_W{1'b0}};
    m_desc     = desc_reg;
    m_ts       = ts_reg;
    m_raw      = raw_reg;
    s_ready    = 1'b0;
    take       = 1'b0;
    state_next = state_reg;

    case (state_reg)
      ST_ONE: begin
        // a two-beat frame keeps all but six of its 4 + in_bytes bytes
        s_ready = !(s_valid && s_eof) || m_ready;
        take    = s_valid && s_ready;
        if (s_valid && s_eof) begin
          m_valid  = 1'b1;
          m_keep   = rest_keep;
          m_eof    = 1'b1;
          m_status = in_bytes > 3'd2 ? s_status : s_status | STAT_TRUNC;
          if (take) state_next = ST_PASS;
        end else if (take) begin
          state_next = ST_TWO;
        end
      end

      ST_TWO: begin
        m_valid = s_valid;
        s_ready = m_ready;
        take    = s_valid && m_ready;
        if (s_valid && s_eof) begin
          // a last beat of one byte takes one byte of the older beat with it
          m_keep   = in_bytes == 3'd1 ? 4'b0111 : 4'b1111;
          m_eof    = in_bytes <= 3'd2;
          m_status = in_bytes <= 3'd2 ? s_status : {`TM_STAT_W{1'b0}};
          if (take) state_next = in_bytes <= 3'd2 ? ST_PASS : ST_LAST;
        end
      end

      ST_LAST: begin
        m_valid    = 1'b1;
        m_keep     = last_keep_reg;
        m_eof      = 1'b1;
        m_status   = last_status_reg;
        state_next = m_ready ? ST_PASS : ST_LAST;
      end

      default: begin
        if (start_strip && !s_eof) begin
          s_ready    = 1'b1;
          take       = 1'b1;
          state_next = ST_ONE;
        end else if (start_strip) begin
          // a one-beat frame has nothing left but a truncated byte
          m_valid  = 1'b1;
          m_data   = s_data;
          m_keep   = 4'b0001;
          m_sof    = 1'b1;
          m_eof    = 1'b1;
          m_status = s_status | STAT_TRUNC;
          m_desc   = s_desc;
          m_ts     = s_ts;
          m_raw    = s_raw;
          s_ready  = m_ready;
        end else begin
          m_valid  = s_valid;
          m_data   = s_data;
          m_keep   = s_keep;
          m_sof    = s_sof;
          m_eof    = s_eof;
          m_status = s_status;
          m_desc   = s_desc;
          m_ts     = s_ts;
          m_raw    = s_raw;
          s_ready  = m_ready;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_PASS;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      if (state_reg == ST_PASS) begin
        older_reg     <= s_data;
        older_sof_reg <= 1'b1;
        desc_reg      <= s_desc;
        ts_reg        <= s_ts;
        raw_reg       <= s_raw;
      end else if (state_reg == ST_ONE) begin
        newer_reg <= s_data;
      end else begin
        older_reg     <= newer_reg;
        older_sof_reg <= 1'b0;
        newer_reg     <= s_data;
      end
    end

    // the newer beat's share of a last beat of three or four bytes
    if (state_reg == ST_TWO && take && s_eof) begin
      last_keep_reg   <= rest_keep;
      last_status_reg <= s_status;
    end
  end

endmodule
