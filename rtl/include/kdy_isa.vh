// RVV 1.0 encoding constants
// Included inside module bodies; see kdy_cfg.vh for why there is no guard.

// Every module includes the whole set, so most names go unused in any one
// module; the waiver covers this file only.
/* verilator lint_off UNUSEDPARAM */

// Major opcodes
localparam [6:0] KDY_OPC_LOAD_FP  = 7'b0000111;
localparam [6:0] KDY_OPC_STORE_FP = 7'b0100111;
localparam [6:0] KDY_OPC_OP_V     = 7'b1010111;
localparam [6:0] KDY_OPC_OP_VE    = 7'b1110111;
localparam [6:0] KDY_OPC_SYSTEM   = 7'b1110011;

// OP-V funct3
localparam [2:0] KDY_F3_OPIVV = 3'd0;
localparam [2:0] KDY_F3_OPFVV = 3'd1;
localparam [2:0] KDY_F3_OPMVV = 3'd2;
localparam [2:0] KDY_F3_OPIVI = 3'd3;
localparam [2:0] KDY_F3_OPIVX = 3'd4;
localparam [2:0] KDY_F3_OPFVF = 3'd5;
localparam [2:0] KDY_F3_OPMVX = 3'd6;
localparam [2:0] KDY_F3_OPCFG = 3'd7;

// SYSTEM funct3
localparam [2:0] KDY_F3_PRIV   = 3'd0;
localparam [2:0] KDY_F3_CSRRW  = 3'd1;
localparam [2:0] KDY_F3_CSRRS  = 3'd2;
localparam [2:0] KDY_F3_CSRRC  = 3'd3;
localparam [2:0] KDY_F3_CSRRWI = 3'd5;
localparam [2:0] KDY_F3_CSRRSI = 3'd6;
localparam [2:0] KDY_F3_CSRRCI = 3'd7;
localparam [6:0] KDY_F7_SFENCE_VMA = 7'b0001001;

// Memory width field (vector forms)
localparam [2:0] KDY_W_E8  = 3'b000;
localparam [2:0] KDY_W_E16 = 3'b101;
localparam [2:0] KDY_W_E32 = 3'b110;
localparam [2:0] KDY_W_E64 = 3'b111;

// Memory mop and lumop / sumop
localparam [1:0] KDY_MOP_UNIT    = 2'b00;
localparam [1:0] KDY_MOP_IDX_UNO = 2'b01;
localparam [1:0] KDY_MOP_STRIDE  = 2'b10;
localparam [1:0] KDY_MOP_IDX_ORD = 2'b11;
localparam [4:0] KDY_LUMOP_UNIT  = 5'b00000;
localparam [4:0] KDY_LUMOP_WHOLE = 5'b01000;
localparam [4:0] KDY_LUMOP_MASK  = 5'b01011;
localparam [4:0] KDY_LUMOP_FF    = 5'b10000;

// OPIVV / OPIVX / OPIVI funct6
localparam [5:0] KDY_F6_VADD      = 6'b000000;
localparam [5:0] KDY_F6_VANDN     = 6'b000001;
localparam [5:0] KDY_F6_VSUB      = 6'b000010;
localparam [5:0] KDY_F6_VRSUB     = 6'b000011;
localparam [5:0] KDY_F6_VMINU     = 6'b000100;
localparam [5:0] KDY_F6_VMIN      = 6'b000101;
localparam [5:0] KDY_F6_VMAXU     = 6'b000110;
localparam [5:0] KDY_F6_VMAX      = 6'b000111;
localparam [5:0] KDY_F6_VAND      = 6'b001001;
localparam [5:0] KDY_F6_VOR       = 6'b001010;
localparam [5:0] KDY_F6_VXOR      = 6'b001011;
localparam [5:0] KDY_F6_VRGATHER  = 6'b001100;
localparam [5:0] KDY_F6_VSLIDEUP  = 6'b001110;
localparam [5:0] KDY_F6_VRGATHEREI16 = 6'b001110;
localparam [5:0] KDY_F6_VSLIDEDOWN = 6'b001111;
localparam [5:0] KDY_F6_VADC      = 6'b010000;
localparam [5:0] KDY_F6_VMADC     = 6'b010001;
localparam [5:0] KDY_F6_VSBC      = 6'b010010;
localparam [5:0] KDY_F6_VMSBC     = 6'b010011;
localparam [5:0] KDY_F6_VROR      = 6'b010100;
localparam [5:0] KDY_F6_VROL      = 6'b010101;
localparam [5:0] KDY_F6_VMERGE    = 6'b010111;
localparam [5:0] KDY_F6_VMSEQ     = 6'b011000;
localparam [5:0] KDY_F6_VMSNE     = 6'b011001;
localparam [5:0] KDY_F6_VMSLTU    = 6'b011010;
localparam [5:0] KDY_F6_VMSLT     = 6'b011011;
localparam [5:0] KDY_F6_VMSLEU    = 6'b011100;
localparam [5:0] KDY_F6_VMSLE     = 6'b011101;
localparam [5:0] KDY_F6_VMSGTU    = 6'b011110;
localparam [5:0] KDY_F6_VMSGT     = 6'b011111;
localparam [5:0] KDY_F6_VSADDU    = 6'b100000;
localparam [5:0] KDY_F6_VSADD     = 6'b100001;
localparam [5:0] KDY_F6_VSSUBU    = 6'b100010;
localparam [5:0] KDY_F6_VSSUB     = 6'b100011;
localparam [5:0] KDY_F6_VSLL      = 6'b100101;
localparam [5:0] KDY_F6_VSMUL     = 6'b100111;
localparam [5:0] KDY_F6_VMVNR     = 6'b100111;
localparam [5:0] KDY_F6_VSRL      = 6'b101000;
localparam [5:0] KDY_F6_VSRA      = 6'b101001;
localparam [5:0] KDY_F6_VSSRL     = 6'b101010;
localparam [5:0] KDY_F6_VSSRA     = 6'b101011;
localparam [5:0] KDY_F6_VNSRL     = 6'b101100;
localparam [5:0] KDY_F6_VNSRA     = 6'b101101;
localparam [5:0] KDY_F6_VNCLIPU   = 6'b101110;
localparam [5:0] KDY_F6_VNCLIP    = 6'b101111;
localparam [5:0] KDY_F6_VWSLL     = 6'b110101;

// OPMVV funct6 used by the integer pipe
localparam [5:0] KDY_F6_VXUNARY0  = 6'b010010;
localparam [4:0] KDY_VS1_VZEXT_VF8 = 5'b00010;
localparam [4:0] KDY_VS1_VSEXT_VF8 = 5'b00011;
localparam [4:0] KDY_VS1_VZEXT_VF4 = 5'b00100;
localparam [4:0] KDY_VS1_VSEXT_VF4 = 5'b00101;
localparam [4:0] KDY_VS1_VZEXT_VF2 = 5'b00110;
localparam [4:0] KDY_VS1_VSEXT_VF2 = 5'b00111;
localparam [4:0] KDY_VS1_VBREV8    = 5'b01000;
localparam [4:0] KDY_VS1_VREV8     = 5'b01001;
localparam [4:0] KDY_VS1_VBREV     = 5'b01010;
localparam [4:0] KDY_VS1_VCLZ      = 5'b01100;
localparam [4:0] KDY_VS1_VCTZ      = 5'b01101;
localparam [4:0] KDY_VS1_VCPOP     = 5'b01110;

// OP-VE funct6 of Zvkned, all under funct3 OPMVV
localparam [5:0] KDY_F6_VAESKF1   = 6'b100010;
localparam [5:0] KDY_F6_VAES_VV   = 6'b101000;
localparam [5:0] KDY_F6_VAES_VS   = 6'b101001;
localparam [5:0] KDY_F6_VAESKF2   = 6'b101010;
localparam [4:0] KDY_VS1_VAESDM   = 5'b00000;
localparam [4:0] KDY_VS1_VAESDF   = 5'b00001;
localparam [4:0] KDY_VS1_VAESEM   = 5'b00010;
localparam [4:0] KDY_VS1_VAESEF   = 5'b00011;
localparam [4:0] KDY_VS1_VAESZ    = 5'b00111;

// Vector CSR numbers
localparam [11:0] KDY_CSR_VSTART = 12'h008;
localparam [11:0] KDY_CSR_VXSAT  = 12'h009;
localparam [11:0] KDY_CSR_VXRM   = 12'h00A;
localparam [11:0] KDY_CSR_VCSR   = 12'h00F;
localparam [11:0] KDY_CSR_VL     = 12'hC20;
localparam [11:0] KDY_CSR_VTYPE  = 12'hC21;
localparam [11:0] KDY_CSR_VLENB  = 12'hC22;

// Prefetch CSR kdypf, custom machine-level read and write
localparam [11:0] KDY_CSR_KDYPF      = 12'h7C0;
localparam        KDY_KDYPF_EN       = 0;
localparam        KDY_KDYPF_DIST_LO  = 1;
localparam        KDY_KDYPF_DIST_HI  = 2;
localparam        KDY_KDYPF_SIZE_LO  = 3;
localparam        KDY_KDYPF_SIZE_HI  = 8;
localparam        KDY_KDYPF_BASE_LO  = 12;
localparam        KDY_KDYPF_BASE_HI  = 39;
localparam [5:0]  KDY_KDYPF_SIZE_MIN = 6'd12;
localparam [5:0]  KDY_KDYPF_SIZE_MAX = 6'd40;

// SEW and LMUL codes of vtype
localparam [2:0] KDY_SEW_8   = 3'd0;
localparam [2:0] KDY_SEW_16  = 3'd1;
localparam [2:0] KDY_SEW_32  = 3'd2;
localparam [2:0] KDY_SEW_64  = 3'd3;
localparam [2:0] KDY_LMUL_1  = 3'b000;
localparam [2:0] KDY_LMUL_2  = 3'b001;
localparam [2:0] KDY_LMUL_4  = 3'b010;
localparam [2:0] KDY_LMUL_8  = 3'b011;
localparam [2:0] KDY_LMUL_F8 = 3'b101;
localparam [2:0] KDY_LMUL_F4 = 3'b110;
localparam [2:0] KDY_LMUL_F2 = 3'b111;

// Privilege levels
localparam [1:0] KDY_PRIV_U = 2'd0;
localparam [1:0] KDY_PRIV_S = 2'd1;
localparam [1:0] KDY_PRIV_M = 2'd3;

// Exception causes
localparam [4:0] KDY_CAUSE_ILLEGAL     = 5'd2;
localparam [4:0] KDY_CAUSE_LD_MISALIGN = 5'd4;
localparam [4:0] KDY_CAUSE_LD_ACCESS   = 5'd5;
localparam [4:0] KDY_CAUSE_ST_MISALIGN = 5'd6;
localparam [4:0] KDY_CAUSE_ST_ACCESS   = 5'd7;
localparam [4:0] KDY_CAUSE_LD_PAGE     = 5'd13;
localparam [4:0] KDY_CAUSE_ST_PAGE     = 5'd15;

/* verilator lint_on UNUSEDPARAM */
