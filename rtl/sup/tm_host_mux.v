// =============================================================================
// tm_host_mux.v : host and supervision frames into the host ingress
// =============================================================================
`include "tm_defs.vh"

module tm_host_mux (
    input wire clk,
    input wire rst,

    input wire cfg_host_enable,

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
  // The owner of the next frame is chosen into a register while no frame is
  // granted, so the beat path and the ready outputs depend on the inputs
  // through one select level only. The host valid comes from a port with 40 %
  // of the period spent outside, and the ingress adapter's ready logic behind
  // it leaves no room for the choice. A frame therefore starts one cycle after
  // its first beat is offered. The grant holds to the last beat taken, so an
  // offered beat is never withdrawn for the other source.
  reg  grant_reg;
  reg  owner_sup_reg;
  reg  last_sup_reg;
  reg  started_reg;

  // A disabled host port keeps its frame from being chosen and withdraws a
  // grant whose first beat has not been taken. A frame already started ends,
  // and supervision frames still pass.
  wire host_offer = s_host_tvalid & cfg_host_enable;
  wire pick_sup = s_sup_tvalid & (!host_offer | !last_sup_reg);
  wire take = m_tvalid & m_tready;
  wire host_hold = started_reg | cfg_host_enable;
  wire withdraw = grant_reg & !owner_sup_reg & !host_hold;

  always @(posedge clk) begin
    if (rst) begin
      grant_reg     <= 1'b0;
      owner_sup_reg <= 1'b0;
      last_sup_reg  <= 1'b1;
      started_reg   <= 1'b0;
    end else if (!grant_reg) begin
      grant_reg     <= s_sup_tvalid | host_offer;
      owner_sup_reg <= pick_sup;
      started_reg   <= 1'b0;
    end else if (take && m_tlast) begin
      grant_reg    <= 1'b0;
      last_sup_reg <= owner_sup_reg;
      started_reg  <= 1'b0;
    end else if (withdraw) begin
      grant_reg <= 1'b0;
    end else if (take) begin
      started_reg <= 1'b1;
    end
  end

  // ===========================================================================
  // Beat path
  // ===========================================================================
  wire host_on = grant_reg & !owner_sup_reg & host_hold;
  wire sup_on = grant_reg & owner_sup_reg;

  assign m_tdata       = owner_sup_reg ? s_sup_tdata : s_host_tdata;
  assign m_tkeep       = owner_sup_reg ? s_sup_tkeep : s_host_tkeep;
  assign m_tlast       = owner_sup_reg ? s_sup_tlast : s_host_tlast;
  assign m_tuser       = owner_sup_reg ? s_sup_tuser : s_host_tuser;
  assign m_tvalid      = (host_on & s_host_tvalid) | (sup_on & s_sup_tvalid);
  assign s_host_tready = m_tready & host_on;
  assign s_sup_tready  = m_tready & sup_on;

endmodule
