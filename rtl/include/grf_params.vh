// ============================================================================
// grf_params.vh : Griffin-LSU sizes and widths
// ============================================================================
// Every size can be overridden with a define of the same name and the suffix
// _CFG (for example +define+GRF_LQ_ENTRIES_CFG=4) so that proofs run small.

`ifndef GRF_PARAMS_VH
`define GRF_PARAMS_VH

`ifndef GRF_LQ_ENTRIES_CFG
`define GRF_LQ_ENTRIES_CFG 32
`endif
`ifndef GRF_SQ_ENTRIES_CFG
`define GRF_SQ_ENTRIES_CFG 24
`endif
`ifndef GRF_SB_ENTRIES_CFG
`define GRF_SB_ENTRIES_CFG 16
`endif
`ifndef GRF_RRB_ENTRIES_CFG
`define GRF_RRB_ENTRIES_CFG 16
`endif
`ifndef GRF_RRB_GROUP_CFG
`define GRF_RRB_GROUP_CFG 2
`endif
`ifndef GRF_MSHR_ENTRIES_CFG
`define GRF_MSHR_ENTRIES_CFG 8
`endif
`ifndef GRF_WBB_ENTRIES_CFG
`define GRF_WBB_ENTRIES_CFG 4
`endif
`ifndef GRF_WBT_ENTRIES_CFG
`define GRF_WBT_ENTRIES_CFG 8
`endif
`ifndef GRF_SNPQ_ENTRIES_CFG
`define GRF_SNPQ_ENTRIES_CFG 8
`endif
`ifndef GRF_PF_STREAMS_CFG
`define GRF_PF_STREAMS_CFG 8
`endif
`ifndef GRF_SSN_W_CFG
`define GRF_SSN_W_CFG 8
`endif
`ifndef GRF_SETS_CFG
`define GRF_SETS_CFG 64
`endif
`ifndef GRF_SET_W_CFG
`define GRF_SET_W_CFG 6
`endif
`ifndef GRF_WAYS_CFG
`define GRF_WAYS_CFG 8
`endif
`ifndef GRF_WAY_W_CFG
`define GRF_WAY_W_CFG 3
`endif

`endif

// ----------------------------------------------------------------------------
// Address and line
// ----------------------------------------------------------------------------
localparam integer GRF_PA_W          = 44;
localparam integer GRF_LINE_BYTES    = 64;
localparam integer GRF_LINE_OFF_W    = 6;
localparam integer GRF_LINE_ADDR_W   = GRF_PA_W - GRF_LINE_OFF_W;  // PA[43:6]
localparam integer GRF_DW_ADDR_W     = GRF_PA_W - 3;               // PA[43:3]
localparam integer GRF_DATA_W        = 64;
localparam integer GRF_DW_BYTES      = 8;
localparam integer GRF_LINE_W        = GRF_LINE_BYTES * 8;
localparam integer GRF_DW_PER_LINE   = 8;

// ----------------------------------------------------------------------------
// Cache geometry
// ----------------------------------------------------------------------------
localparam integer GRF_WAYS          = `GRF_WAYS_CFG;
localparam integer GRF_WAY_W         = `GRF_WAY_W_CFG;
localparam integer GRF_SETS          = `GRF_SETS_CFG;
localparam integer GRF_SET_W         = `GRF_SET_W_CFG;
localparam integer GRF_TAG_W         = GRF_PA_W - GRF_LINE_OFF_W - GRF_SET_W;
localparam integer GRF_TAG_LSB       = GRF_LINE_OFF_W + GRF_SET_W;
localparam integer GRF_BANKS         = 8;                          // PA[5:3]
localparam integer GRF_BANK_W        = 3;
localparam integer GRF_LANES         = 8;                          // byte lanes a bank
localparam integer GRF_DATA_ROW_W    = GRF_WAY_W + GRF_SET_W;      // {way, set}
localparam integer GRF_TAG_COPIES    = 4;
localparam integer GRF_WPRED_W       = 8;                          // way-prediction hash
localparam integer GRF_PLRU_W        = GRF_WAYS - 1;
localparam integer GRF_MAX_PINNED    = GRF_WAYS - 1;

// ----------------------------------------------------------------------------
// Coherence data channel
// ----------------------------------------------------------------------------
localparam integer GRF_BEAT_W        = 256;
localparam integer GRF_BEATS         = 2;

// ----------------------------------------------------------------------------
// Queues
// ----------------------------------------------------------------------------
localparam integer GRF_LQ_ENTRIES    = `GRF_LQ_ENTRIES_CFG;
localparam integer GRF_LQ_IDX_W      = (GRF_LQ_ENTRIES > 16) ? 5 : (GRF_LQ_ENTRIES > 8) ? 4 :
                                       (GRF_LQ_ENTRIES > 4) ? 3 : 2;
localparam integer GRF_LQ_CNT_W      = GRF_LQ_IDX_W + 1;
localparam integer GRF_SQ_ENTRIES    = `GRF_SQ_ENTRIES_CFG;
localparam integer GRF_SQ_IDX_W      = (GRF_SQ_ENTRIES > 16) ? 5 : (GRF_SQ_ENTRIES > 8) ? 4 :
                                       (GRF_SQ_ENTRIES > 4) ? 3 : 2;
localparam integer GRF_SQ_CNT_W      = GRF_SQ_IDX_W + 1;
localparam integer GRF_SB_ENTRIES    = `GRF_SB_ENTRIES_CFG;
localparam integer GRF_SB_IDX_W      = (GRF_SB_ENTRIES > 16) ? 5 : (GRF_SB_ENTRIES > 8) ? 4 :
                                       (GRF_SB_ENTRIES > 4) ? 3 : 2;
localparam integer GRF_RRB_ENTRIES   = `GRF_RRB_ENTRIES_CFG;
localparam integer GRF_RRB_IDX_W     = (GRF_RRB_ENTRIES > 8) ? 4 : (GRF_RRB_ENTRIES > 4) ? 3 :
                                       (GRF_RRB_ENTRIES > 2) ? 2 : 1;
localparam integer GRF_RRB_GROUP     = `GRF_RRB_GROUP_CFG;
localparam integer GRF_MSHR_ENTRIES  = `GRF_MSHR_ENTRIES_CFG;
localparam integer GRF_MSHR_IDX_W    = (GRF_MSHR_ENTRIES > 4) ? 3 : 2;
localparam integer GRF_WBB_ENTRIES   = `GRF_WBB_ENTRIES_CFG;
localparam integer GRF_WBB_IDX_W     = 2;
localparam integer GRF_WBT_ENTRIES   = `GRF_WBT_ENTRIES_CFG;
localparam integer GRF_WBT_IDX_W     = 3;
localparam integer GRF_SNPQ_ENTRIES  = `GRF_SNPQ_ENTRIES_CFG;
localparam integer GRF_SNPQ_IDX_W    = 3;
localparam integer GRF_PF_STREAMS    = `GRF_PF_STREAMS_CFG;

// ----------------------------------------------------------------------------
// Core port
// ----------------------------------------------------------------------------
localparam integer GRF_ROB_TAG_W     = 8;                          // 7-bit index and wrap bit
localparam integer GRF_SSN_W         = `GRF_SSN_W_CFG;             // store sequence number
localparam integer GRF_SSN_WINDOW    = 1 << (GRF_SSN_W - 1);       // live numbers at most
localparam integer GRF_LD_PORTS      = 2;
localparam integer GRF_SOP_W         = 3;                          // GRF_SOP_*
localparam integer GRF_AMO_OP_W      = 4;                          // GRF_AMO_*
localparam integer GRF_FENCE_SET_W   = 4;                          // {I, O, R, W}
localparam integer GRF_ST_POS_W      = 2;                          // loads of the cycle ahead of it
localparam integer GRF_ACCESS_SIZE_W = 2;                          // GRF_SIZE_*
localparam integer GRF_EXC_W         = 2;                          // GRF_EXC_*

// ----------------------------------------------------------------------------
// Coherence channels
// ----------------------------------------------------------------------------
localparam integer GRF_TXN_W         = 4;                          // {wb, index}
localparam integer GRF_SNP_ID_W      = 6;
localparam integer GRF_REQ_CREDITS   = 4;                          // held by the unit
localparam integer GRF_RSP_CREDITS   = 4;
localparam integer GRF_DAT_CREDITS   = 4;
localparam integer GRF_SNP_CREDITS   = GRF_SNPQ_ENTRIES;           // held by the home
localparam integer GRF_RSPIN_CREDITS = 4;
localparam integer GRF_DATIN_CREDITS = 4;
localparam integer GRF_CREDIT_W      = 4;
localparam integer GRF_REQ_OPCODE_W  = 2;                          // GRF_REQ_*
localparam integer GRF_SNPRESP_W     = 3;                          // GRF_SNPRESP_*
localparam integer GRF_GRANT_W       = 2;                          // GRF_GRANT_*

// ----------------------------------------------------------------------------
// Device master and register port
// ----------------------------------------------------------------------------
localparam integer GRF_AXI_ID_W      = 4;
localparam integer GRF_AXI_DATA_W    = 64;
localparam integer GRF_AXI_ADDR_W    = GRF_PA_W;
localparam integer GRF_AXI_STRB_W    = GRF_AXI_DATA_W / 8;
localparam integer GRF_AXI_LEN_W     = 8;
localparam integer GRF_AXI_SIZE_W    = 3;
localparam integer GRF_AXI_BURST_W   = 2;
localparam integer GRF_AXI_CACHE_W   = 4;
localparam integer GRF_AXI_PROT_W    = 3;
localparam integer GRF_AXI_QOS_W     = 4;
localparam integer GRF_AXI_RESP_W    = 2;
localparam integer GRF_APB_ADDR_W    = 12;
localparam integer GRF_APB_DATA_W    = 32;
localparam integer GRF_DEVQ_ENTRIES  = 4;

// ----------------------------------------------------------------------------
// Timing rules
// ----------------------------------------------------------------------------
localparam integer GRF_IDLE_GATE_CYCLES  = 16;
localparam integer GRF_COMPACK_TIMEOUT   = 16;
localparam integer GRF_LR_SNOOP_HOLD     = 64;
localparam integer GRF_PARK_ANSWER_BOUND = 8;
localparam integer GRF_REPL_PARK_LIMIT   = 32;
localparam integer GRF_COMPACK_BOUND     = 128;
localparam integer GRF_PF_RESERVED_MSHRS = 2;
localparam integer GRF_COUNTER_W         = 48;
