// ============================================================================
// grf_l2_defs.vh : Griffin-L2 encodings
// ============================================================================
// Include inside a module body, after grf_defs.vh and grf_l2_params.vh. The
// channel messages are those of grf_defs.vh on both sides of the L2.

// ----------------------------------------------------------------------------
// L1 record of a way
// ----------------------------------------------------------------------------
localparam [1:0] GRF_L2_INC_I        = 2'd0;   // the L1 does not hold the line
localparam [1:0] GRF_L2_INC_S        = 2'd1;   // the L1 may hold it in S
localparam [1:0] GRF_L2_INC_EM       = 2'd2;   // the L1 may hold it in E or M

// ----------------------------------------------------------------------------
// State record fields of one way
// ----------------------------------------------------------------------------
localparam integer GRF_L2_REC_STATE_LSB = 0;   // GRF_MESI_* of the L2 copy
localparam integer GRF_L2_REC_INC_LSB   = 2;   // GRF_L2_INC_*

// ----------------------------------------------------------------------------
// Pipeline operations and classes
// ----------------------------------------------------------------------------
localparam [2:0] GRF_L2_OP_FILL      = 3'd0;   // install a home fill
localparam [2:0] GRF_L2_OP_WB        = 3'd1;   // LSU WriteBack into the L2
localparam [2:0] GRF_L2_OP_READ      = 3'd2;   // LSU ReadShared or ReadUnique
localparam [2:0] GRF_L2_OP_ENTRY     = 3'd3;   // entry request
localparam [2:0] GRF_L2_OP_SNOOP     = 3'd4;   // home snoop, first pass
localparam [2:0] GRF_L2_OP_SNPDONE   = 3'd5;   // home snoop, completion pass
localparam [2:0] GRF_L2_OP_RECALL    = 3'd6;   // recall of a victim from the L1
localparam [2:0] GRF_L2_OP_EVICT     = 3'd7;   // victim leaves the L2

// Fixed priority at t0, 0 highest
localparam [2:0] GRF_L2_CLASS_FILL   = 3'd0;
localparam [2:0] GRF_L2_CLASS_WB     = 3'd1;
localparam [2:0] GRF_L2_CLASS_READ   = 3'd2;
localparam [2:0] GRF_L2_CLASS_ENTRY  = 3'd3;
localparam [2:0] GRF_L2_CLASS_SNOOP  = 3'd4;   // completion passes ahead of first passes
localparam [2:0] GRF_L2_CLASS_VICTIM = 3'd5;   // recalls and evictions
localparam integer GRF_L2_CLASSES    = 6;

// ----------------------------------------------------------------------------
// Data array read destinations and write sources
// ----------------------------------------------------------------------------
localparam [1:0] GRF_L2_DEST_UP      = 2'd0;   // fill for the LSU
localparam [1:0] GRF_L2_DEST_WBB     = 2'd1;   // victim into the write-back buffer
localparam [1:0] GRF_L2_DEST_ANS     = 2'd2;   // snoop answer data for the home
localparam [1:0] GRF_L2_DEST_PARK    = 2'd3;   // park data of a marked snoop

localparam [1:0] GRF_L2_WSRC_FILL    = 2'd0;   // miss fill buffer
localparam [1:0] GRF_L2_WSRC_WB      = 2'd1;   // LSU WriteBack line buffer
localparam [1:0] GRF_L2_WSRC_ANS     = 2'd2;   // LSU snoop answer line buffer
localparam [1:0] GRF_L2_WSRC_WBB     = 2'd3;   // queued L2 WriteBack

// ----------------------------------------------------------------------------
// Snoop pass outcomes and answer data sources
// ----------------------------------------------------------------------------
localparam [1:0] GRF_L2_SNPOUT_ANSWER  = 2'd0;   // answered to the home in this pass
localparam [1:0] GRF_L2_SNPOUT_FORWARD = 2'd1;   // sent to the LSU unmarked
localparam [1:0] GRF_L2_SNPOUT_PARK    = 2'd2;   // sent to the LSU marked, slot freed
localparam [1:0] GRF_L2_SNPOUT_HELD    = 2'd3;   // busy line or no room, offered again

localparam [1:0] GRF_L2_ADSRC_NONE   = 2'd0;   // answer without data
localparam [1:0] GRF_L2_ADSRC_ANS    = 2'd1;   // coh answer line, from the data unit
localparam [1:0] GRF_L2_ADSRC_UPANS  = 2'd2;   // LSU answer line in the up unit
localparam [1:0] GRF_L2_ADSRC_PARK   = 2'd3;   // park line of the entry

// ----------------------------------------------------------------------------
// Victim of a miss
// ----------------------------------------------------------------------------
localparam [1:0] GRF_L2_VIC_NONE     = 2'd0;   // invalid way, or an upgrade in place
localparam [1:0] GRF_L2_VIC_GONE     = 2'd1;   // left in this pass
localparam [1:0] GRF_L2_VIC_RECALL   = 2'd2;   // recall pass still to come
localparam [1:0] GRF_L2_VIC_SENT     = 2'd3;   // recall sent in this pass

// ----------------------------------------------------------------------------
// Snoop ids toward the LSU: {kind, index}
// ----------------------------------------------------------------------------
localparam [1:0] GRF_L2_USNP_HOME    = 2'd0;   // home snoop, index = snoop queue slot
localparam [1:0] GRF_L2_USNP_MARKED  = 2'd1;   // marked snoop, index = RRB entry
localparam [1:0] GRF_L2_USNP_RECALL  = 2'd2;   // recall, index = L2 miss

// ----------------------------------------------------------------------------
// Entry request outcome
// ----------------------------------------------------------------------------
localparam integer GRF_L2_REFUSE_W      = 3;
localparam [2:0] GRF_L2_REFUSE_NONE     = 3'd0;   // granted
localparam [2:0] GRF_L2_REFUSE_RECORD   = 3'd1;   // the L1 does not hold the line as asked
localparam [2:0] GRF_L2_REFUSE_BUSY     = 3'd2;   // snoop, recall or victim of the line
localparam [2:0] GRF_L2_REFUSE_PINS     = 3'd3;   // set has GRF_L2_MAX_PINNED pins
localparam [2:0] GRF_L2_REFUSE_COMPACK  = 3'd4;   // LSU fill of the line not acknowledged
localparam [2:0] GRF_L2_REFUSE_DISABLED = 3'd5;   // ENABLE.GRANT clear

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
localparam [11:0] GRF_L2_REG_ID         = 12'h000;
localparam [11:0] GRF_L2_REG_ENABLE     = 12'h004;
localparam [11:0] GRF_L2_REG_POWER      = 12'h008;
localparam [11:0] GRF_L2_REG_POWER_STAT = 12'h00C;
localparam [11:0] GRF_L2_REG_ERR_STAT   = 12'h010;
localparam [11:0] GRF_L2_REG_ERR_ADDR_L = 12'h014;
localparam [11:0] GRF_L2_REG_ERR_ADDR_H = 12'h018;
localparam [11:0] GRF_L2_REG_IRQ_EN     = 12'h01C;
localparam [11:0] GRF_L2_REG_CNT_CTRL   = 12'h020;
localparam [11:0] GRF_L2_REG_CNT_BASE   = 12'h100;  // counter n: base + 8n (low), + 8n + 4 (high)

localparam [31:0] GRF_L2_ID_VALUE       = 32'h4752_4C31;

localparam integer GRF_L2_EN_GRANT      = 0;
localparam integer GRF_L2_EN_CLKGATE    = 1;

localparam integer GRF_L2_PWR_CHK       = 0;        // POWER_STAT: mirror CAM gated
localparam integer GRF_L2_PWR_BANK_LSB  = 1;        // POWER_STAT: data group n gated

localparam integer GRF_L2_ERR_FILL      = 0;        // fill error from the home
localparam integer GRF_L2_ERR_UP_PROTO  = 1;        // LSU flit that matches no transaction

// ----------------------------------------------------------------------------
// Event counters
// ----------------------------------------------------------------------------
localparam integer GRF_L2_EV_HITS        = 0;
localparam integer GRF_L2_EV_MISSES      = 1;
localparam integer GRF_L2_EV_SNOOPS      = 2;
localparam integer GRF_L2_EV_SNP_FILTER  = 3;
localparam integer GRF_L2_EV_SNP_TO_LSU  = 4;
localparam integer GRF_L2_EV_PARKED      = 5;
localparam integer GRF_L2_EV_RECALLS     = 6;
localparam integer GRF_L2_EV_WB_IN       = 7;
localparam integer GRF_L2_EV_WB_OUT      = 8;
localparam integer GRF_L2_EV_ENT_GRANT   = 9;
localparam integer GRF_L2_EV_ENT_REFUSE  = 10;
localparam integer GRF_L2_EV_CYCLES      = 11;
localparam integer GRF_L2_EV_COUNT       = 12;
