// =============================================================================
// tm_dup_table.v : duplicate-discard table and lookup pipeline
// =============================================================================
`include "tm_defs.vh"

module tm_dup_table (
    input  wire                              clk,
    input  wire                              rst,

    // status and configuration
    output wire                              init_done,
    input  wire [15:0]                       cfg_aging,
    input  wire [15:0]                       cfg_suppress_age,

    // LOOKUP requests: 0 ring A, 1 ring B, 2 interlink (release 3, tied off)
    input  wire [`TM_NREQ-1:0]               lk_valid,
    output wire [`TM_NREQ-1:0]               lk_ready,
    input  wire [`TM_NREQ*48-1:0]            lk_src,
    input  wire [`TM_NREQ*16-1:0]            lk_seq,

    // verdicts, one per accepted LOOKUP, in request order per requester
    output wire [`TM_NREQ-1:0]               vd_valid,
    output wire [`TM_NREQ*`TM_VD_W-1:0]      vd_code,
    output wire [`TM_NREQ-1:0]               vd_forward,
    output wire [`TM_NREQ*`TM_GEN_W-1:0]     vd_gen,
    output wire [`TM_NREQ*`TM_PORT_W-1:0]    vd_wait_port,
    output wire [`TM_NREQ*`TM_GEN_W-1:0]     vd_wait_gen,

    // fate of each requester's latest looked-up frame
    input  wire [`TM_NREQ-1:0]               fate_valid,
    input  wire [`TM_NREQ-1:0]               fate_ok,

    // settlement broadcast for deferred copies
    output wire                              settle_valid,
    output wire [`TM_PORT_W-1:0]             settle_port,
    output wire [`TM_GEN_W-1:0]              settle_gen,
    output wire                              settle_ok,

    // MARK for frames the node sends into the ring
    input  wire                              mk_valid,
    output wire                              mk_ready,
    input  wire [47:0]                       mk_src,
    input  wire [15:0]                       mk_seq,

    // events
    output wire                              ev_evict
);

endmodule
