// ============================================================================
// grf_defs.vh : Griffin-LSU encodings
// ============================================================================
// Include inside a module body, after grf_params.vh.

// ----------------------------------------------------------------------------
// Memory-model modes
// ----------------------------------------------------------------------------
localparam [1:0] GRF_MODE_RVWMO    = 2'd0;
localparam [1:0] GRF_MODE_TSO      = 2'd1;   // in-order drain, reset value
localparam [1:0] GRF_MODE_TSO_RRB  = 2'd2;

// ----------------------------------------------------------------------------
// MESI state of a way
// ----------------------------------------------------------------------------
localparam [1:0] GRF_MESI_I        = 2'd0;
localparam [1:0] GRF_MESI_S        = 2'd1;
localparam [1:0] GRF_MESI_E        = 2'd2;
localparam [1:0] GRF_MESI_M        = 2'd3;

// ----------------------------------------------------------------------------
// Access size
// ----------------------------------------------------------------------------
localparam [1:0] GRF_SIZE_B        = 2'd0;
localparam [1:0] GRF_SIZE_H        = 2'd1;
localparam [1:0] GRF_SIZE_W        = 2'd2;
localparam [1:0] GRF_SIZE_D        = 2'd3;

// ----------------------------------------------------------------------------
// Store-type micro-ops
// ----------------------------------------------------------------------------
localparam [2:0] GRF_SOP_STORE     = 3'd0;
localparam [2:0] GRF_SOP_AMO       = 3'd1;
localparam [2:0] GRF_SOP_LR        = 3'd2;
localparam [2:0] GRF_SOP_SC        = 3'd3;
localparam [2:0] GRF_SOP_FENCE     = 3'd4;

// ----------------------------------------------------------------------------
// AMO operations
// ----------------------------------------------------------------------------
localparam [3:0] GRF_AMO_SWAP      = 4'd0;
localparam [3:0] GRF_AMO_ADD       = 4'd1;
localparam [3:0] GRF_AMO_AND       = 4'd2;
localparam [3:0] GRF_AMO_OR        = 4'd3;
localparam [3:0] GRF_AMO_XOR       = 4'd4;
localparam [3:0] GRF_AMO_MIN       = 4'd5;
localparam [3:0] GRF_AMO_MAX       = 4'd6;
localparam [3:0] GRF_AMO_MINU      = 4'd7;
localparam [3:0] GRF_AMO_MAXU      = 4'd8;

// ----------------------------------------------------------------------------
// Fence predecessor and successor bits
// ----------------------------------------------------------------------------
localparam integer GRF_FENCE_W     = 0;
localparam integer GRF_FENCE_R     = 1;
localparam integer GRF_FENCE_O     = 2;
localparam integer GRF_FENCE_I     = 3;

// ----------------------------------------------------------------------------
// Exceptions reported on completion
// ----------------------------------------------------------------------------
localparam [1:0] GRF_EXC_NONE      = 2'd0;
localparam [1:0] GRF_EXC_MISALIGN  = 2'd1;
localparam [1:0] GRF_EXC_ACCESS    = 2'd2;

// ----------------------------------------------------------------------------
// Load pipe outcome and replay causes
// ----------------------------------------------------------------------------
localparam [1:0] GRF_LDRES_DONE    = 2'd0;   // data delivered
localparam [1:0] GRF_LDRES_REPLAY  = 2'd1;
localparam [1:0] GRF_LDRES_FAULT   = 2'd2;   // completes with an exception

localparam [2:0] GRF_RPL_BANK      = 3'd0;   // lost its data bank or tag write
localparam [2:0] GRF_RPL_WAY       = 3'd1;   // way mispredicted, way now known
localparam [2:0] GRF_RPL_PARTIAL   = 3'd2;   // partial overlap with an SQ store
localparam [2:0] GRF_RPL_STDATA    = 3'd3;   // covering store has no data yet
localparam [2:0] GRF_RPL_MSHR_FULL = 3'd4;
localparam [2:0] GRF_RPL_FILL      = 3'd5;   // waits for an MSHR fill
localparam [2:0] GRF_RPL_HAZARD    = 3'd6;   // line busy (write-back or set pin)

// ----------------------------------------------------------------------------
// MSHR request kinds
// ----------------------------------------------------------------------------
localparam [1:0] GRF_MREQ_LOAD     = 2'd0;
localparam [1:0] GRF_MREQ_STORE    = 2'd1;   // ownership for an SQ or SB entry
localparam [1:0] GRF_MREQ_ATOMIC   = 2'd2;   // AMO, LR, SC
localparam [1:0] GRF_MREQ_PREFETCH = 2'd3;

// ----------------------------------------------------------------------------
// Coherence messages
// ----------------------------------------------------------------------------
localparam [1:0] GRF_REQ_RD_SHARED = 2'd0;
localparam [1:0] GRF_REQ_RD_UNIQUE = 2'd1;
localparam [1:0] GRF_REQ_WRITEBACK = 2'd2;

localparam       GRF_RSP_SNPRESP   = 1'b0;
localparam       GRF_RSP_COMPACK   = 1'b1;

localparam [2:0] GRF_SNPRESP_I     = 3'd0;
localparam [2:0] GRF_SNPRESP_S     = 3'd1;
localparam [2:0] GRF_SNPRESP_I_D   = 3'd2;   // invalid, data follows
localparam [2:0] GRF_SNPRESP_S_D   = 3'd3;   // shared, data follows
localparam [2:0] GRF_SNPRESP_I_WB  = 3'd4;   // invalid, data in the WriteBack

localparam       GRF_SNP_SHARED    = 1'b0;
localparam       GRF_SNP_UNIQUE    = 1'b1;

localparam       GRF_RSPIN_WBACK   = 1'b0;

localparam       GRF_DAT_WB        = 1'b0;
localparam       GRF_DAT_SNP       = 1'b1;

localparam [1:0] GRF_GRANT_S       = 2'd1;
localparam [1:0] GRF_GRANT_E       = 2'd2;
localparam [1:0] GRF_GRANT_M       = 2'd3;

// ----------------------------------------------------------------------------
// AXI responses
// ----------------------------------------------------------------------------
localparam [1:0] GRF_AXI_OKAY      = 2'd0;
localparam [1:0] GRF_AXI_SLVERR    = 2'd2;
localparam [1:0] GRF_AXI_DECERR    = 2'd3;

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
localparam [11:0] GRF_REG_ID         = 12'h000;
localparam [11:0] GRF_REG_MODE       = 12'h004;
localparam [11:0] GRF_REG_MODE_STAT  = 12'h008;
localparam [11:0] GRF_REG_ENABLE     = 12'h00C;
localparam [11:0] GRF_REG_POWER      = 12'h010;
localparam [11:0] GRF_REG_POWER_STAT = 12'h014;
localparam [11:0] GRF_REG_ERR_STAT   = 12'h018;
localparam [11:0] GRF_REG_ERR_ADDR_L = 12'h01C;
localparam [11:0] GRF_REG_ERR_ADDR_H = 12'h020;
localparam [11:0] GRF_REG_IRQ_EN     = 12'h024;
localparam [11:0] GRF_REG_CNT_CTRL   = 12'h028;
localparam [11:0] GRF_REG_CNT_BASE   = 12'h100;  // counter n: base + 8n (low), + 8n + 4 (high)

localparam [31:0] GRF_ID_VALUE       = 32'h4752_4601;

localparam integer GRF_EN_PREFETCH   = 0;
localparam integer GRF_EN_WAYPRED    = 1;
localparam integer GRF_EN_RRB        = 2;
localparam integer GRF_EN_CLKGATE    = 3;

localparam integer GRF_ERR_ST_DROP   = 0;    // committed store dropped on a fill error
localparam integer GRF_ERR_DEV_ST    = 1;    // device store answered SLVERR or DECERR
localparam integer GRF_ERR_WB_FAIL   = 2;    // reserved for write-back errors

// ----------------------------------------------------------------------------
// Event counters
// ----------------------------------------------------------------------------
localparam integer GRF_EV_LOADS        = 0;
localparam integer GRF_EV_STORES       = 1;
localparam integer GRF_EV_WAY_READS    = 2;
localparam integer GRF_EV_WAY_MISPRED  = 3;
localparam integer GRF_EV_HITS         = 4;
localparam integer GRF_EV_MISSES       = 5;
localparam integer GRF_EV_MISS_CYCLES  = 6;  // sum over cycles of misses in flight
localparam integer GRF_EV_STORES_DRAIN = 7;
localparam integer GRF_EV_SNOOPS       = 8;
localparam integer GRF_EV_PARKED       = 9;
localparam integer GRF_EV_PARK_WORST   = 10; // maximum, not a sum
localparam integer GRF_EV_SNP_SQUASH   = 11;
localparam integer GRF_EV_RRB_FULL     = 12;
localparam integer GRF_EV_MSHR_FULL    = 13;
localparam integer GRF_EV_PF_ISSUED    = 14;
localparam integer GRF_EV_PF_USED      = 15;
localparam integer GRF_EV_CYCLES       = 16;
localparam integer GRF_EV_MISS_MAX     = 17; // maximum misses in flight
localparam integer GRF_EV_COUNT        = 18;
