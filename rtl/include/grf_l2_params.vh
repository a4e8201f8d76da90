// ============================================================================
// grf_l2_params.vh : Griffin-L2 sizes and widths
// ============================================================================
// Include after grf_params.vh. Every size can be overridden with a define of
// the same name and the suffix _CFG (for example +define+GRF_L2_SETS_CFG=16
// +define+GRF_L2_SET_W_CFG=4) so that proofs run small. GRF_L2_SETS must be at
// least 16, which leaves two rows in each record bank.

`ifndef GRF_L2_PARAMS_VH
`define GRF_L2_PARAMS_VH

`ifndef GRF_L2_SETS_CFG
`define GRF_L2_SETS_CFG 1024
`endif
`ifndef GRF_L2_SET_W_CFG
`define GRF_L2_SET_W_CFG 10
`endif
`ifndef GRF_L2_WAYS_CFG
`define GRF_L2_WAYS_CFG 8
`endif
`ifndef GRF_L2_WAY_W_CFG
`define GRF_L2_WAY_W_CFG 3
`endif
`ifndef GRF_L2_SNPQ_ENTRIES_CFG
`define GRF_L2_SNPQ_ENTRIES_CFG 8
`endif
`ifndef GRF_L2_WBB_ENTRIES_CFG
`define GRF_L2_WBB_ENTRIES_CFG 4
`endif
`ifndef GRF_L2_WBT_ENTRIES_CFG
`define GRF_L2_WBT_ENTRIES_CFG 8
`endif
`ifndef GRF_L2_UP_WB_LINES_CFG
`define GRF_L2_UP_WB_LINES_CFG 4
`endif
`ifndef GRF_L2_UP_ANS_LINES_CFG
`define GRF_L2_UP_ANS_LINES_CFG 4
`endif
`ifndef GRF_L2_UP_RSP_LINES_CFG
`define GRF_L2_UP_RSP_LINES_CFG 2
`endif
`ifndef GRF_L2_UP_SNPQ_ENTRIES_CFG
`define GRF_L2_UP_SNPQ_ENTRIES_CFG 4
`endif
`ifndef GRF_L2_COH_ANS_LINES_CFG
`define GRF_L2_COH_ANS_LINES_CFG 2
`endif

`endif

// ----------------------------------------------------------------------------
// Geometry
// ----------------------------------------------------------------------------
localparam integer GRF_L2_SETS          = `GRF_L2_SETS_CFG;
localparam integer GRF_L2_SET_W         = `GRF_L2_SET_W_CFG;          // PA[15:6]
localparam integer GRF_L2_WAYS          = `GRF_L2_WAYS_CFG;
localparam integer GRF_L2_WAY_W         = `GRF_L2_WAY_W_CFG;
localparam integer GRF_L2_TAG_LSB       = GRF_LINE_OFF_W + GRF_L2_SET_W;
localparam integer GRF_L2_TAG_W         = GRF_PA_W - GRF_L2_TAG_LSB;  // PA[43:16]
localparam integer GRF_L2_PLRU_W        = GRF_L2_WAYS - 1;
localparam integer GRF_L2_MAX_PINNED    = GRF_L2_WAYS - 1;

// ----------------------------------------------------------------------------
// Tag array
// ----------------------------------------------------------------------------
localparam integer GRF_L2_TAG_BANKS     = 4;                          // PA[15:14]
localparam integer GRF_L2_TAG_BANK_W    = 2;
localparam integer GRF_L2_TAG_ROWS      = GRF_L2_SETS / GRF_L2_TAG_BANKS;
localparam integer GRF_L2_TAG_ROW_W     = GRF_L2_SET_W - GRF_L2_TAG_BANK_W;
localparam integer GRF_L2_TAG_SLOT_W    = 32;                         // tag and spare bits
localparam integer GRF_L2_TAG_LINE_W    = GRF_L2_WAYS * GRF_L2_TAG_SLOT_W;

// ----------------------------------------------------------------------------
// State record (L2 state, L1 record and PLRU of a set)
// ----------------------------------------------------------------------------
localparam integer GRF_L2_REC_BANKS     = 8;                          // PA[15:13]
localparam integer GRF_L2_REC_BANK_W    = 3;
localparam integer GRF_L2_REC_ROWS      = GRF_L2_SETS / GRF_L2_REC_BANKS;
localparam integer GRF_L2_REC_ROW_W     = GRF_L2_SET_W - GRF_L2_REC_BANK_W;
localparam integer GRF_L2_REC_WAY_W     = 4;                          // {L1 record, L2 state}
localparam integer GRF_L2_REC_PLRU_LSB  = GRF_L2_WAYS * GRF_L2_REC_WAY_W;
localparam integer GRF_L2_REC_W         = 64;                         // row of the register file
localparam integer GRF_L2_REC_USED_W    = GRF_L2_REC_PLRU_LSB + GRF_L2_PLRU_W;

// ----------------------------------------------------------------------------
// Data array
// ----------------------------------------------------------------------------
localparam integer GRF_L2_DATA_GROUPS   = 4;                          // PA[15:14]
localparam integer GRF_L2_DATA_GROUP_W  = 2;
localparam integer GRF_L2_DATA_ROWS     = GRF_L2_SETS / GRF_L2_DATA_GROUPS;
localparam integer GRF_L2_DATA_ROW_W    = GRF_L2_SET_W - GRF_L2_DATA_GROUP_W;
localparam integer GRF_L2_DATA_MACROS   = GRF_L2_WAYS * GRF_BEATS * GRF_L2_DATA_GROUPS;

// ----------------------------------------------------------------------------
// Trackers and queues
// ----------------------------------------------------------------------------
localparam integer GRF_L2_UP_RD         = GRF_MSHR_ENTRIES;           // one per LSU read txn
localparam integer GRF_L2_UP_WB         = GRF_WBT_ENTRIES;            // one per LSU WriteBack txn
localparam integer GRF_L2_UP_WB_LINES   = `GRF_L2_UP_WB_LINES_CFG;
localparam integer GRF_L2_UP_WB_LINE_W  = (GRF_L2_UP_WB_LINES > 2) ? 2 : 1;
localparam integer GRF_L2_UP_ANS_LINES  = `GRF_L2_UP_ANS_LINES_CFG;
localparam integer GRF_L2_UP_ANS_LINE_W = (GRF_L2_UP_ANS_LINES > 2) ? 2 : 1;
localparam integer GRF_L2_UP_RSP_LINES  = `GRF_L2_UP_RSP_LINES_CFG;
localparam integer GRF_L2_UP_SNPQ_ENTRIES = `GRF_L2_UP_SNPQ_ENTRIES_CFG;
localparam integer GRF_L2_MSHR_ENTRIES  = GRF_L2_UP_RD;               // miss n serves LSU read n
localparam integer GRF_L2_MSHR_IDX_W    = GRF_MSHR_IDX_W;
localparam integer GRF_L2_WBB_ENTRIES   = `GRF_L2_WBB_ENTRIES_CFG;
localparam integer GRF_L2_WBB_IDX_W     = (GRF_L2_WBB_ENTRIES > 2) ? 2 : 1;
localparam integer GRF_L2_WBT_ENTRIES   = `GRF_L2_WBT_ENTRIES_CFG;
localparam integer GRF_L2_WBT_IDX_W     = (GRF_L2_WBT_ENTRIES > 4) ? 3 :
                                          (GRF_L2_WBT_ENTRIES > 2) ? 2 : 1;
localparam integer GRF_L2_SNPQ_ENTRIES  = `GRF_L2_SNPQ_ENTRIES_CFG;
localparam integer GRF_L2_SNPQ_IDX_W    = (GRF_L2_SNPQ_ENTRIES > 4) ? 3 :
                                          (GRF_L2_SNPQ_ENTRIES > 2) ? 2 : 1;
localparam integer GRF_L2_COH_ANS_LINES = `GRF_L2_COH_ANS_LINES_CFG;
localparam integer GRF_L2_COH_ANS_LINE_W = (GRF_L2_COH_ANS_LINES > 2) ? 2 : 1;
localparam integer GRF_L2_MIRROR        = GRF_RRB_ENTRIES;            // mirror of the RRB
localparam integer GRF_L2_MIRROR_IDX_W  = GRF_RRB_IDX_W;
localparam integer GRF_L2_PARK_LINES    = GRF_L2_MIRROR;              // park data, one per entry

// ----------------------------------------------------------------------------
// Channels
// ----------------------------------------------------------------------------
localparam integer GRF_L2_REQ_CREDITS   = GRF_REQ_CREDITS;            // toward the home
localparam integer GRF_L2_RSP_CREDITS   = GRF_RSP_CREDITS;
localparam integer GRF_L2_DAT_CREDITS   = GRF_DAT_CREDITS;
localparam integer GRF_L2_SNP_CREDITS   = GRF_L2_SNPQ_ENTRIES;        // held by the home
localparam integer GRF_L2_RSPIN_CREDITS = GRF_RSPIN_CREDITS;
localparam integer GRF_L2_DATIN_CREDITS = GRF_DATIN_CREDITS;
localparam integer GRF_L2_UP_SNP_CREDITS   = GRF_SNP_CREDITS;         // toward the LSU
localparam integer GRF_L2_UP_RSPIN_CREDITS = GRF_RSPIN_CREDITS;
localparam integer GRF_L2_UP_DATIN_CREDITS = GRF_DATIN_CREDITS;
localparam integer GRF_L2_UP_SNP_KIND_W = 2;                          // GRF_L2_USNP_*
localparam integer GRF_L2_UP_SNP_IDX_W  = GRF_SNP_ID_W - GRF_L2_UP_SNP_KIND_W;
localparam integer GRF_L2_TAG_IDX_W     = 4;                          // widest buffer index
localparam integer GRF_L2_SNPOUT_W      = 2;                          // GRF_L2_SNPOUT_*
localparam integer GRF_L2_ADSRC_W       = 2;                          // GRF_L2_ADSRC_*
localparam integer GRF_L2_VIC_W         = 2;                          // GRF_L2_VIC_*
localparam integer GRF_L2_OP_W          = 3;                          // GRF_L2_OP_*
localparam integer GRF_L2_CLASS_W       = 3;                          // GRF_L2_CLASS_*
localparam integer GRF_L2_DEST_W        = 2;                          // GRF_L2_DEST_*
localparam integer GRF_L2_WSRC_W        = 2;                          // GRF_L2_WSRC_*

// ----------------------------------------------------------------------------
// Timing rules
// ----------------------------------------------------------------------------
localparam integer GRF_L2_HIT_LATENCY     = 8;    // first beat at an idle L2, at most
localparam integer GRF_L2_FORWARD_CYCLES  = 1;    // released answer through the L2
localparam integer GRF_L2_LSU_PARK_SHARE  = GRF_PARK_ANSWER_BOUND - GRF_L2_FORWARD_CYCLES;
localparam integer GRF_L2_LSU_ANSWER_BOUND = 128; // unmarked snoop or recall at the LSU
localparam integer GRF_L2_COMPACK_BOUND   = 256;
localparam integer GRF_L2_STARVE_CYCLES   = 16;
localparam integer GRF_L2_TAG_WRITE_HOLD  = 2;    // cycles a tag bank is held after a fill grant
localparam integer GRF_L2_IDLE_GATE_CYCLES = GRF_IDLE_GATE_CYCLES;
