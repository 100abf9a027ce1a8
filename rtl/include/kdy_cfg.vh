// Keady-VPU configuration
// Included inside module bodies; no include guard, because a guard would
// hide these localparams from every module after the first.

// Every module includes the whole set, so most names go unused in any one
// module; the waiver covers this file only.
/* verilator lint_off UNUSEDPARAM */

// Vector geometry
localparam KDY_VLEN          = 256;
localparam KDY_ELEN          = 64;
localparam KDY_DLEN          = 128;
localparam KDY_EG_BYTES      = 16;
localparam KDY_VREGS         = 32;
localparam KDY_EGS_PER_REG   = 2;
localparam KDY_EGS           = 64;
localparam KDY_EG_W          = 6;
localparam KDY_REG_W         = 5;
localparam KDY_EGCNT_W       = 5;
localparam KDY_VL_W          = 9;
localparam KDY_VSTART_W      = 8;
localparam KDY_VLENB         = 32;

// Register file banks
localparam KDY_BANKS         = 4;
localparam KDY_BANK_W        = 2;
localparam KDY_BANK_ROWS     = 16;
localparam KDY_ROW_W         = 4;
localparam KDY_VRF_RD_PORTS  = 11;
localparam KDY_VRF_WR_PORTS  = 4;
localparam KDY_VRF_WR_AGE    = 3;

// Queues and tables
localparam KDY_DQ_DEPTH      = 8;
localparam KDY_RQ_DEPTH      = 16;
localparam KDY_RQ_IDX_W      = 4;
localparam KDY_IFT_DEPTH     = 8;
localparam KDY_IFT_IDX_W     = 3;
localparam KDY_IFT_ID_W      = 4;
localparam KDY_PQ_MEM_DEPTH  = 4;
localparam KDY_PQ_DEPTH      = 2;
localparam KDY_SB_PORTS      = 20;

// Memory path
localparam KDY_PA_W          = 40;
localparam KDY_VA_W          = 64;
localparam KDY_VPN_W         = 27;
localparam KDY_PPN_W         = 28;
localparam KDY_ASID_W        = 16;
localparam KDY_LINE_BYTES    = 64;
localparam KDY_LINE_W        = 34;
localparam KDY_UTLB_ENTRIES  = 16;
localparam KDY_LRQ_DEPTH     = 16;
localparam KDY_LRQ_IDX_W     = 4;
localparam KDY_STT_DEPTH     = 16;
localparam KDY_STT_IDX_W     = 4;
localparam KDY_ROB_SLOTS     = 16;
localparam KDY_ROB_BEATS     = 4;
localparam KDY_ROB_ROWS      = 64;
localparam KDY_ROB_ROW_W     = 6;
localparam KDY_WR_OUTSTANDING = 8;

// Stride prefetcher
localparam KDY_PF_ENTRIES      = 4;
localparam KDY_PF_ENTRY_W      = 2;
localparam KDY_PF_QUEUE        = 8;
localparam KDY_PF_QUEUE_W      = 3;
localparam KDY_PF_OUTSTANDING  = 16;
localparam KDY_PF_OUT_W        = 4;
localparam [3:0] KDY_PF_READ_ID = 4'd15;
localparam KDY_PF_STRIDE_LIMIT = 32768;
localparam KDY_PF_STRIDE_W     = 16;
localparam KDY_PF_VLINE_W      = 58;
localparam KDY_PF_DIST_W       = 2;
localparam KDY_PF_SIZE_W       = 6;
localparam KDY_PF_BASE_W       = 28;
localparam KDY_PF_LEN_W        = 9;

// Line request layout
localparam KDY_DOFF_W        = 11;
localparam KDY_PITCH_W       = 3;
localparam KDY_ROW_BYTES     = 128;

// Arithmetic units
localparam KDY_MUL_LAT       = 4;

// AXI4 master
localparam KDY_AXI_ID_W      = 4;
localparam KDY_AXI_DATA_W    = 128;
localparam KDY_AXI_STRB_W    = 16;

/* verilator lint_on UNUSEDPARAM */
