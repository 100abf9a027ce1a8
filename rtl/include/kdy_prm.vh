// Keady-VPU permute pipe encodings
// Included inside module bodies after kdy_cfg.vh; no include guard.

/* verilator lint_off UNUSEDPARAM */

// Instruction kinds
localparam KDY_PRM_KIND_W = 4;
localparam [3:0] KDY_PRM_MOVE     = 4'd0;
localparam [3:0] KDY_PRM_SLDN     = 4'd1;
localparam [3:0] KDY_PRM_SLUP     = 4'd2;
localparam [3:0] KDY_PRM_GATHER   = 4'd3;
localparam [3:0] KDY_PRM_COMPRESS = 4'd4;
localparam [3:0] KDY_PRM_MLOGIC   = 4'd5;
localparam [3:0] KDY_PRM_MSET     = 4'd6;
localparam [3:0] KDY_PRM_IOTA     = 4'd7;
localparam [3:0] KDY_PRM_VID      = 4'd8;
localparam [3:0] KDY_PRM_CPOP     = 4'd9;
localparam [3:0] KDY_PRM_FIRST    = 4'd10;
localparam [3:0] KDY_PRM_MVXS     = 4'd11;
localparam [3:0] KDY_PRM_MVSX     = 4'd12;
localparam [3:0] KDY_PRM_RED      = 4'd13;
localparam [3:0] KDY_PRM_FRED     = 4'd14;

// Integer reduction operations, as funct6[2:0] of OPMVV
localparam [2:0] KDY_PRM_RED_SUM  = 3'd0;
localparam [2:0] KDY_PRM_RED_AND  = 3'd1;
localparam [2:0] KDY_PRM_RED_OR   = 3'd2;
localparam [2:0] KDY_PRM_RED_XOR  = 3'd3;
localparam [2:0] KDY_PRM_RED_MINU = 3'd4;
localparam [2:0] KDY_PRM_RED_MIN  = 3'd5;
localparam [2:0] KDY_PRM_RED_MAXU = 3'd6;
localparam [2:0] KDY_PRM_RED_MAX  = 3'd7;

// FP reduction service operations
localparam [1:0] KDY_PRM_FOP_ADD   = 2'd0;
localparam [1:0] KDY_PRM_FOP_MIN   = 2'd1;
localparam [1:0] KDY_PRM_FOP_MAX   = 2'd2;
localparam [1:0] KDY_PRM_FOP_WIDEN = 2'd3;

/* verilator lint_on UNUSEDPARAM */
