// =============================================================================
// tm_host_mux.v : host and supervision frames into the host ingress
// =============================================================================
`include "tm_defs.vh"

module tm_host_mux (
    input wire clk,
    input wire rst,

    // host frames
    input  wire [`TM_DATA_W-1:0] s_host_tdata,
    input  wire [`TM_KEEP_W-1:0] s_host_tkeep,
    input  wire                  s_host_tlast,
    input  wire [ `TM_HTX_W-1:0] s_host_tuser,
    input  wire                  s_host_tvalid,
    output wire                  s_host_tready,

    // supervision frames
    input  wire [`TM_DATA_W-1:0] s_sup_tdata,
    input  wire [`TM_KEEP_W-1:0] s_sup_tkeep,
    input  wire                  s_sup_tlast,
    input  wire [ `TM_HTX_W-1:0] s_sup_tuser,
    input  wire                  s_sup_tvalid,
    output wire                  s_sup_tready,

    // to the host ingress adapter
    output wire [`TM_DATA_W-1:0] m_tdata,
    output wire [`TM_KEEP_W-1:0] m_tkeep,
    output wire                  m_tlast,
    output wire [ `TM_HTX_W-1:0] m_tuser,
    output wire                  m_tvalid,
    input  wire                  m_tready
);

  // ===========================================================================
  // Frame-boundary choice
  // ===========================================================================
  // The choice is held from the first beat offered, taken or not, to the last
  // beat taken, so an offered beat is never withdrawn for the other source.
  reg  open_reg;
  reg  owner_sup_reg;
  reg  last_sup_reg;

  wire pick_sup = s_sup_tvalid & (!s_host_tvalid | !last_sup_reg);
  wire select_sup = open_reg ? owner_sup_reg : pick_sup;
  wire take = m_tvalid & m_tready;

  always @(posedge clk) begin
    if (rst) begin
      open_reg      <= 1'b0;
      owner_sup_reg <= 1'b0;
      last_sup_reg  <= 1'b1;
    end else begin
      if (take && m_tlast) begin
        open_reg     <= 1'b0;
        last_sup_reg <= select_sup;
      end else if (m_tvalid) begin
        open_reg <= 1'b1;
      end
      if (!open_reg) owner_sup_reg <= pick_sup;
    end
  end

  // ===========================================================================
  // Beat path
  // ===========================================================================
  assign m_tdata       = select_sup ? s_sup_tdata : s_host_tdata;
  assign m_tkeep       = select_sup ? s_sup_tkeep : s_host_tkeep;
  assign m_tlast       = select_sup ? s_sup_tlast : s_host_tlast;
  assign m_tuser       = select_sup ? s_sup_tuser : s_host_tuser;
  assign m_tvalid      = select_sup ? s_sup_tvalid : s_host_tvalid;
  assign s_host_tready = m_tready & !select_sup;
  assign s_sup_tready  = m_tready & select_sup;

endmodule
