// =============================================================================
// tm_frame_store.v : descriptor and end-information RAMs per frame
// =============================================================================
`include "tm_defs.vh"

module tm_frame_store #(
    parameter DESC_W = `TM_DESC_W + 7,
    parameter END_W  = `TM_CELL_W + 12 + `TM_STAT_W + 7
) (
    input wire clk,
    input wire rst,

    // descriptor write from admission, reads from the egresses
    input  wire                            dw_valid,
    input  wire [          `TM_CELL_W-1:0] dw_head,
    input  wire [              DESC_W-1:0] dw_data,
    input  wire [           `TM_NPORT-1:0] dr_req,
    input  wire [`TM_NPORT*`TM_CELL_W-1:0] dr_head,
    output wire [           `TM_NPORT-1:0] dr_gnt,
    output reg  [           `TM_NPORT-1:0] dr_ack,
    output wire [              DESC_W-1:0] dr_data,

    // end information writes from the writers, reads from the egresses
    input  wire [           `TM_NPORT-1:0] ew_req,
    input  wire [`TM_NPORT*`TM_CELL_W-1:0] ew_head,
    input  wire [     `TM_NPORT*END_W-1:0] ew_info,
    output wire [           `TM_NPORT-1:0] ew_gnt,
    input  wire [           `TM_NPORT-1:0] er_req,
    input  wire [`TM_NPORT*`TM_CELL_W-1:0] er_head,
    output wire [           `TM_NPORT-1:0] er_gnt,
    output reg  [           `TM_NPORT-1:0] er_ack,
    output wire [               END_W-1:0] er_data
);

  localparam CW = `TM_CELL_W;

  // ---------------------------------------------------------------------------
  // Descriptor RAM: the write goes first
  // ---------------------------------------------------------------------------
  reg [1:0] drr_reg;
  reg [3:0] dgnt;
  reg [1:0] didx;
  integer i;
  always @(*) begin
    dgnt = 4'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      didx = drr_reg + i[1:0];
      if (dr_req[didx]) begin
        dgnt       = 4'd0;
        dgnt[didx] = 1'b1;
      end
    end
    if (dw_valid) dgnt = 4'd0;
  end

  reg [CW-1:0] daddr;
  always @(*) begin
    daddr = dw_head;
    for (i = 0; i < 4; i = i + 1) if (dgnt[i]) daddr = dr_head[i*CW+:CW];
  end

  tm_ram_sp #(
      .DEPTH(`TM_NCELL),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk  (clk),
      .en   (dw_valid || (dgnt != 4'd0)),
      .we   (dw_valid),
      .addr (daddr),
      .wdata(dw_data),
      .rdata(dr_data)
  );

  // ---------------------------------------------------------------------------
  // End RAM: writes go first
  // ---------------------------------------------------------------------------
  reg [1:0] wrr_reg;
  reg [1:0] err_reg;
  reg [3:0] wgnt;
  reg [3:0] rgnt;
  reg [1:0] eidx;
  always @(*) begin
    wgnt = 4'd0;
    rgnt = 4'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      eidx = wrr_reg + i[1:0];
      if (ew_req[eidx]) begin
        wgnt       = 4'd0;
        wgnt[eidx] = 1'b1;
      end
    end
    for (i = 3; i >= 0; i = i - 1) begin
      eidx = err_reg + i[1:0];
      if (er_req[eidx]) begin
        rgnt       = 4'd0;
        rgnt[eidx] = 1'b1;
      end
    end
    if (wgnt != 4'd0) rgnt = 4'd0;
  end

  reg [   CW-1:0] eaddr;
  reg [END_W-1:0] ewdata;
  always @(*) begin
    eaddr  = er_head[0+:CW];
    ewdata = ew_info[0+:END_W];
    for (i = 0; i < 4; i = i + 1) begin
      if (rgnt[i]) eaddr = er_head[i*CW+:CW];
    end
    for (i = 0; i < 4; i = i + 1) begin
      if (wgnt[i]) begin
        eaddr  = ew_head[i*CW+:CW];
        ewdata = ew_info[i*END_W+:END_W];
      end
    end
  end

  tm_ram_sp #(
      .DEPTH(`TM_NCELL),
      .WIDTH(END_W)
  ) u_end (
      .clk  (clk),
      .en   ((wgnt != 4'd0) || (rgnt != 4'd0)),
      .we   (wgnt != 4'd0),
      .addr (eaddr),
      .wdata(ewdata),
      .rdata(er_data)
  );

  assign ew_gnt = wgnt;
  assign dr_gnt = dgnt;
  assign er_gnt = rgnt;

  always @(posedge clk) begin
    if (rst) begin
      drr_reg <= 2'd0;
      wrr_reg <= 2'd0;
      err_reg <= 2'd0;
      dr_ack  <= 4'd0;
      er_ack  <= 4'd0;
    end else begin
      dr_ack <= dgnt;
      er_ack <= rgnt;
      for (i = 0; i < 4; i = i + 1) begin
        if (dgnt[i]) drr_reg <= i[1:0] + 2'd1;
        if (wgnt[i]) wrr_reg <= i[1:0] + 2'd1;
        if (rgnt[i]) err_reg <= i[1:0] + 2'd1;
      end
    end
  end

endmodule
