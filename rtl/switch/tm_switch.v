// =============================================================================
// tm_switch.v : shared buffer, queues and the four egress schedulers
// =============================================================================
`include "tm_defs.vh"

module tm_switch (
    input  wire                              clk,
    input  wire                              rst,

    // status and configuration
    output wire                              init_done,
    output wire [`TM_CELL_W:0]               free_cells,
    input  wire [`TM_NPORT-1:0]              cfg_port_enable,
    input  wire [`TM_LEN_W-1:0]              cfg_max_len,
    input  wire [`TM_NPORT*4-1:0]            cfg_strict,
    input  wire [`TM_NPORT*`TM_NCLASS*16-1:0] cfg_quantum,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_reserve,
    input  wire [`TM_NPORT*`TM_NCLASS*12-1:0] cfg_limit,

    // ingress streams: A and B never stall, interlink and host by ready
    input  wire [`TM_NPORT-1:0]              s_in_valid,
    output wire [`TM_NPORT-1:0]              s_in_ready,
    input  wire [`TM_NPORT*`TM_DATA_W-1:0]   s_in_data,
    input  wire [`TM_NPORT*`TM_KEEP_W-1:0]   s_in_keep,
    input  wire [`TM_NPORT-1:0]              s_in_sof,
    input  wire [`TM_NPORT-1:0]              s_in_eof,
    input  wire [`TM_NPORT*`TM_STAT_W-1:0]   s_in_status,
    input  wire [2*`TM_TIME_W-1:0]           s_in_ts,
    input  wire [2*`TM_RAW_W-1:0]            s_in_raw,

    // decisions and admission
    input  wire [`TM_NPORT-1:0]              dec_valid,
    input  wire [`TM_NPORT*`TM_DESC_W-1:0]   dec_desc,
    output wire [`TM_NPORT-1:0]              adm_valid,
    output wire [`TM_NPORT*`TM_NPORT-1:0]    adm_drop,
    input  wire                              settle_valid,
    input  wire [`TM_PORT_W-1:0]             settle_port,
    input  wire [`TM_GEN_W-1:0]              settle_gen,
    input  wire                              settle_ok,

    // sequence numbers for new-tag frames
    output wire                              seq_take,
    output wire [47:0]                       seq_take_src,
    input  wire [15:0]                       seq_next,

    // local frames for the ring egresses (peer delay, supervision)
    input  wire [1:0]                        s_loc_valid,
    output wire [1:0]                        s_loc_ready,
    input  wire [2*`TM_DATA_W-1:0]           s_loc_data,
    input  wire [2*`TM_KEEP_W-1:0]           s_loc_keep,
    input  wire [1:0]                        s_loc_sof,
    input  wire [1:0]                        s_loc_eof,

    // egress streams: A, B, interlink, host
    output wire [`TM_NPORT-1:0]              m_eg_valid,
    input  wire [`TM_NPORT-1:0]              m_eg_ready,
    output wire [`TM_NPORT*`TM_DATA_W-1:0]   m_eg_data,
    output wire [`TM_NPORT*`TM_KEEP_W-1:0]   m_eg_keep,
    output wire [`TM_NPORT-1:0]              m_eg_sof,
    output wire [`TM_NPORT-1:0]              m_eg_eof,
    output wire [`TM_NPORT*`TM_STAT_W-1:0]   m_eg_status,
    output wire [`TM_NPORT*`TM_DESC_W-1:0]   m_eg_desc,
    output wire [`TM_NPORT*`TM_TIME_W-1:0]   m_eg_ts,
    output wire [`TM_NPORT*`TM_RAW_W-1:0]    m_eg_raw,

    // events
    output wire [`TM_NPORT*`TM_NCLASS-1:0]   ev_tail_drop
);

endmodule
