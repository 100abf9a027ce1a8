// Dispatch instruction decoder

module kdy_dsp_dec (
    input  wire [31:0] dec_insn_i,
    output wire        dec_fixed_bad_o,
    output wire        dec_vtype_dep_o,
    output wire        dec_built_o,
    output reg  [ 2:0] dec_pipe_o,
    output wire        dec_cfg_o,
    output wire        dec_csr_o,
    output wire        dec_sfence_o,
    output wire        dec_segment_o,
    output wire [ 6:0] dec_op_o,
    output wire        dec_vd_src_o,
    output wire        dec_vd_acc_o,
    output wire [ 1:0] dec_opsrc_o,
    output wire        dec_uimm_o,
    output wire        dec_v0_v_o,
    output wire [ 2:0] dec_vd_kind_o,
    output wire [ 1:0] dec_vd_aux_o,
    output wire        dec_vd_dst_o,
    output wire [ 2:0] dec_vs1_kind_o,
    output wire [ 1:0] dec_vs1_aux_o,
    output wire [ 2:0] dec_vs2_kind_o,
    output wire [ 1:0] dec_vs2_aux_o,
    output wire        dec_wide_o,
    output wire        dec_fp_o,
    output wire [ 1:0] dec_fp_width_o,
    output wire        dec_forbid_vs1_o,
    output wire        dec_forbid_vs2_o,
    output wire        dec_forbid_v0_o,
    output wire [ 1:0] dec_mem_eew_o,
    output wire [ 2:0] dec_mem_mode_o,
    output wire [ 2:0] dec_mem_nf_o,
    output wire        dec_mem_st_o,
    output reg  [ 8:0] dec_whole_evl_o,
    output wire        dec_csr_write_o,
    output wire        dec_vstart_zero_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"

  // Instruction classes
  localparam [4:0] CLS_NONE = 5'd0;
  localparam [4:0] CLS_CFG = 5'd1;
  localparam [4:0] CLS_CSR = 5'd2;
  localparam [4:0] CLS_SFENCE = 5'd3;
  localparam [4:0] CLS_IALU = 5'd4;
  localparam [4:0] CLS_FIXP = 5'd5;
  localparam [4:0] CLS_MULDIV = 5'd6;
  localparam [4:0] CLS_WIDEN = 5'd7;
  localparam [4:0] CLS_FP = 5'd8;
  localparam [4:0] CLS_RED = 5'd9;
  localparam [4:0] CLS_PERM = 5'd10;
  localparam [4:0] CLS_MASK = 5'd11;
  localparam [4:0] CLS_SMOVE = 5'd12;
  localparam [4:0] CLS_LOAD = 5'd13;
  localparam [4:0] CLS_STORE = 5'd14;
  localparam [4:0] CLS_LD_STRIDE = 5'd15;
  localparam [4:0] CLS_ST_STRIDE = 5'd16;
  localparam [4:0] CLS_LD_INDEX = 5'd17;
  localparam [4:0] CLS_ST_INDEX = 5'd18;
  localparam [4:0] CLS_LD_SEG = 5'd19;
  localparam [4:0] CLS_ST_SEG = 5'd20;
  localparam [4:0] CLS_FRED = 5'd21;

  // Set a class bit here once its pipe is built
  localparam [31:0] CLASS_BUILT = 32'b0000_0000_0011_1111_1111_1111_1111_1110;

  // Operand shapes, also decoded in kdy_dsp_chk
  localparam [2:0] K_NONE = 3'd0;
  localparam [2:0] K_SEW = 3'd1;
  localparam [2:0] K_WIDE = 3'd2;
  localparam [2:0] K_MASK = 3'd3;
  localparam [2:0] K_ELEM = 3'd4;
  localparam [2:0] K_EXT = 3'd5;
  localparam [2:0] K_MEM = 3'd6;
  localparam [2:0] K_WHOLE = 3'd7;

  // FP operand widths, also decoded in kdy_dsp_chk
  localparam [1:0] FPW_SEW = 2'd0;
  localparam [1:0] FPW_WIDE = 2'd1;
  localparam [1:0] FPW_BOTH = 2'd2;


  // Split the instruction fields
  wire [6:0] opcode = dec_insn_i[6:0];
  wire [4:0] vd = dec_insn_i[11:7];
  wire [2:0] funct3 = dec_insn_i[14:12];
  wire [4:0] vs1 = dec_insn_i[19:15];
  wire [4:0] vs2 = dec_insn_i[24:20];
  wire vm = dec_insn_i[25];
  wire [5:0] funct6 = dec_insn_i[31:26];
  wire [2:0] nf = dec_insn_i[31:29];
  wire mew = dec_insn_i[28];
  wire [1:0] mop = dec_insn_i[27:26];
  wire [11:0] csr_addr = dec_insn_i[31:20];

  // Select the operand form
  wire is_opv = (opcode == KDY_OPC_OP_V);
  wire form_v = (funct3 == KDY_F3_OPIVV) || (funct3 == KDY_F3_OPMVV) || (funct3 == KDY_F3_OPFVV);
  wire form_x = (funct3 == KDY_F3_OPIVX) || (funct3 == KDY_F3_OPMVX) || (funct3 == KDY_F3_OPFVF);
  wire form_i = (funct3 == KDY_F3_OPIVI);

  // Decode the memory element width
  reg mem_width_ok;
  reg [1:0] mem_eew;
  always @* begin
    mem_width_ok = 1'b1;
    mem_eew = 2'd0;
    case (funct3)
      KDY_W_E8:  mem_eew = 2'd0;
      KDY_W_E16: mem_eew = 2'd1;
      KDY_W_E32: mem_eew = 2'd2;
      KDY_W_E64: mem_eew = 2'd3;
      default:   mem_width_ok = 1'b0;
    endcase
  end

  // Decode the encoding into class and operand shapes
  reg       known;
  reg [4:0] cls;
  reg [6:0] alu_op;
  reg [2:0] vd_kind;
  reg [1:0] vd_aux;
  reg       vd_is_dst;
  reg [2:0] vs1_kind;
  reg [1:0] vs1_aux;
  reg [2:0] vs2_kind;
  reg [1:0] vs2_aux;
  reg       needs_wide;
  reg       is_fp;
  reg [1:0] fp_width;
  reg       need_vm0;
  reg       need_vm1;
  reg       need_vs2_zero;
  reg       forbid_vs1;
  reg       forbid_vs2;
  reg       forbid_v0;
  reg       uimm;
  reg       vtype_dep;
  reg       whole_nf_bad;
  reg [2:0] mem_mode;
  reg       csr_known;
  reg       csr_ro;
  reg       cfg_bad;

  always @* begin
    known = 1'b0;
    cls = CLS_NONE;
    alu_op = KDY_ALU_ADD;
    vd_kind = K_SEW;
    vd_aux = 2'd0;
    vd_is_dst = 1'b1;
    vs1_kind = form_v ? K_SEW : K_NONE;
    vs1_aux = 2'd0;
    vs2_kind = K_SEW;
    vs2_aux = 2'd0;
    needs_wide = 1'b0;
    is_fp = 1'b0;
    fp_width = FPW_SEW;
    need_vm0 = 1'b0;
    need_vm1 = 1'b0;
    need_vs2_zero = 1'b0;
    forbid_vs1 = 1'b0;
    forbid_vs2 = 1'b0;
    forbid_v0 = 1'b0;
    uimm = 1'b0;
    vtype_dep = 1'b1;
    whole_nf_bad = 1'b0;
    mem_mode = KDY_MEM_UNIT;
    csr_known = 1'b0;
    csr_ro = 1'b0;
    cfg_bad = 1'b0;

    // Integer OPIVV, OPIVX, OPIVI
    if (is_opv && (funct3 == KDY_F3_OPIVV || funct3 == KDY_F3_OPIVX || funct3 == KDY_F3_OPIVI)) begin
      cls = CLS_IALU;
      case (funct6)
        KDY_F6_VADD: begin
          known  = 1'b1;
          alu_op = KDY_ALU_ADD;
        end
        KDY_F6_VSUB: begin
          known  = form_v | form_x;
          alu_op = KDY_ALU_SUB;
        end
        KDY_F6_VRSUB: begin
          known  = form_x | form_i;
          alu_op = KDY_ALU_RSUB;
        end
        KDY_F6_VMINU: begin
          known  = form_v | form_x;
          alu_op = KDY_ALU_MINU;
        end
        KDY_F6_VMIN: begin
          known  = form_v | form_x;
          alu_op = KDY_ALU_MIN;
        end
        KDY_F6_VMAXU: begin
          known  = form_v | form_x;
          alu_op = KDY_ALU_MAXU;
        end
        KDY_F6_VMAX: begin
          known  = form_v | form_x;
          alu_op = KDY_ALU_MAX;
        end
        KDY_F6_VAND: begin
          known  = 1'b1;
          alu_op = KDY_ALU_AND;
        end
        KDY_F6_VOR: begin
          known  = 1'b1;
          alu_op = KDY_ALU_OR;
        end
        KDY_F6_VXOR: begin
          known  = 1'b1;
          alu_op = KDY_ALU_XOR;
        end
        KDY_F6_VRGATHER: begin
          known = 1'b1;
          cls = CLS_PERM;
          forbid_vs1 = 1'b1;
          forbid_vs2 = 1'b1;
          uimm = 1'b1;
        end
        KDY_F6_VSLIDEUP: begin
          // vrgatherei16 shares this funct6 in the vv form
          known = 1'b1;
          cls = CLS_PERM;
          forbid_vs1 = 1'b1;
          forbid_vs2 = 1'b1;
          uimm = 1'b1;
          if (form_v) begin
            vs1_kind = K_MEM;
            vs1_aux  = 2'd1;
          end
        end
        KDY_F6_VSLIDEDOWN: begin
          known = form_x | form_i;
          cls   = CLS_PERM;
          uimm  = 1'b1;
        end
        KDY_F6_VADC: begin
          known = 1'b1;
          alu_op = KDY_ALU_ADC;
          need_vm0 = 1'b1;
        end
        KDY_F6_VMADC: begin
          known   = 1'b1;
          alu_op  = KDY_ALU_MADC;
          vd_kind = K_MASK;
        end
        KDY_F6_VSBC: begin
          known = form_v | form_x;
          alu_op = KDY_ALU_SBC;
          need_vm0 = 1'b1;
        end
        KDY_F6_VMSBC: begin
          known   = form_v | form_x;
          alu_op  = KDY_ALU_MSBC;
          vd_kind = K_MASK;
        end
        KDY_F6_VMERGE: begin
          known  = 1'b1;
          alu_op = vm ? KDY_ALU_MV : KDY_ALU_MERGE;
          if (vm) begin
            need_vs2_zero = 1'b1;
            vs2_kind = K_NONE;
          end
        end
        KDY_F6_VMSEQ, KDY_F6_VMSNE, KDY_F6_VMSLEU, KDY_F6_VMSLE: begin
          known = 1'b1;
          vd_kind = K_MASK;
          alu_op = (funct6 == KDY_F6_VMSEQ) ? KDY_ALU_MSEQ :
                   (funct6 == KDY_F6_VMSNE) ? KDY_ALU_MSNE :
                   (funct6 == KDY_F6_VMSLEU) ? KDY_ALU_MSLEU : KDY_ALU_MSLE;
        end
        KDY_F6_VMSLTU, KDY_F6_VMSLT: begin
          known   = form_v | form_x;
          vd_kind = K_MASK;
          alu_op  = (funct6 == KDY_F6_VMSLTU) ? KDY_ALU_MSLTU : KDY_ALU_MSLT;
        end
        KDY_F6_VMSGTU, KDY_F6_VMSGT: begin
          known   = form_x | form_i;
          vd_kind = K_MASK;
          alu_op  = (funct6 == KDY_F6_VMSGTU) ? KDY_ALU_MSGTU : KDY_ALU_MSGT;
        end
        KDY_F6_VSADDU, KDY_F6_VSADD: begin
          known  = 1'b1;
          cls    = CLS_FIXP;
          alu_op = funct6[0] ? KDY_ALU_SADD : KDY_ALU_SADDU;
        end
        KDY_F6_VSSUBU, KDY_F6_VSSUB: begin
          known  = form_v | form_x;
          cls    = CLS_FIXP;
          alu_op = funct6[0] ? KDY_ALU_SSUB : KDY_ALU_SSUBU;
        end
        KDY_F6_VSLL: begin
          known  = 1'b1;
          alu_op = KDY_ALU_SLL;
          uimm   = 1'b1;
        end
        KDY_F6_VSRL: begin
          known  = 1'b1;
          alu_op = KDY_ALU_SRL;
          uimm   = 1'b1;
        end
        KDY_F6_VSRA: begin
          known  = 1'b1;
          alu_op = KDY_ALU_SRA;
          uimm   = 1'b1;
        end
        KDY_F6_VSMUL: begin
          // The vi form is vmv<nr>r.v, with nr-1 in the immediate
          known  = 1'b1;
          cls    = form_i ? CLS_PERM : CLS_MULDIV;
          alu_op = KDY_ALU_SMUL;
          if (form_i) begin
            vd_kind = K_WHOLE;
            vs2_kind = K_WHOLE;
            vd_aux = vs1[2] ? 2'd3 : vs1[1] ? 2'd2 : {1'b0, vs1[0]};
            vs2_aux = vd_aux;
            whole_nf_bad = (vs1 != 5'd0) && (vs1 != 5'd1) && (vs1 != 5'd3) && (vs1 != 5'd7);
            need_vm1 = 1'b1;
          end
        end
        KDY_F6_VSSRL, KDY_F6_VSSRA: begin
          known  = 1'b1;
          cls    = CLS_FIXP;
          uimm   = 1'b1;
          alu_op = funct6[0] ? KDY_ALU_SSRA : KDY_ALU_SSRL;
        end
        KDY_F6_VNSRL, KDY_F6_VNSRA, KDY_F6_VNCLIPU, KDY_F6_VNCLIP: begin
          known = 1'b1;
          cls = funct6[1] ? CLS_FIXP : CLS_WIDEN;
          vs2_kind = K_WIDE;
          needs_wide = 1'b1;
          uimm = 1'b1;
          case (funct6[1:0])
            2'b00:   alu_op = KDY_ALU_NSRL;
            2'b01:   alu_op = KDY_ALU_NSRA;
            2'b10:   alu_op = KDY_ALU_NCLIPU;
            default: alu_op = KDY_ALU_NCLIP;
          endcase
        end
        6'b110000, 6'b110001: begin
          known = form_v;
          cls = CLS_RED;
          vd_kind = K_ELEM;
          vs1_kind = K_ELEM;
          needs_wide = 1'b1;
        end
        default: known = 1'b0;
      endcase
    end

    // Integer OPMVV, OPMVX
    if (is_opv && (funct3 == KDY_F3_OPMVV || funct3 == KDY_F3_OPMVX)) begin
      casez (funct6)
        6'b000???: begin
          known = form_v;
          cls = CLS_RED;
          vd_kind = K_ELEM;
          vs1_kind = K_ELEM;
        end
        6'b0010??: begin
          known = 1'b1;
          cls   = CLS_FIXP;
          case (funct6[1:0])
            2'b00:   alu_op = KDY_ALU_AADDU;
            2'b01:   alu_op = KDY_ALU_AADD;
            2'b10:   alu_op = KDY_ALU_ASUBU;
            default: alu_op = KDY_ALU_ASUB;
          endcase
        end
        6'b00111?: begin
          known = form_x;
          cls = CLS_PERM;
          forbid_vs2 = ~funct6[0];
        end
        6'b010000: begin
          cls = form_v && vs1[4] ? CLS_MASK : CLS_SMOVE;
          if (form_v) begin
            known = (vs1 == 5'b00000) || (vs1 == 5'b10000) || (vs1 == 5'b10001);
            vd_kind = K_NONE;
            vs2_kind = vs1[4] ? K_MASK : K_ELEM;
            vs1_kind = K_NONE;
            need_vm1 = ~vs1[4];
          end else begin
            known = (vs2 == 5'b00000);
            vd_kind = K_ELEM;
            vs2_kind = K_NONE;
            need_vm1 = 1'b1;
          end
        end
        KDY_F6_VXUNARY0: begin
          known = form_v && (vs1[4:3] == 2'b00) && (vs1[2:1] != 2'b00);
          cls = CLS_IALU;
          vs1_kind = K_NONE;
          vs2_kind = K_EXT;
          vs2_aux = vs1[2] ? (vs1[1] ? 2'd1 : 2'd2) : 2'd3;
          case (vs1)
            KDY_VS1_VZEXT_VF2: alu_op = KDY_ALU_ZEXT2;
            KDY_VS1_VZEXT_VF4: alu_op = KDY_ALU_ZEXT4;
            KDY_VS1_VZEXT_VF8: alu_op = KDY_ALU_ZEXT8;
            KDY_VS1_VSEXT_VF2: alu_op = KDY_ALU_SEXT2;
            KDY_VS1_VSEXT_VF4: alu_op = KDY_ALU_SEXT4;
            default:           alu_op = KDY_ALU_SEXT8;
          endcase
        end
        6'b010100: begin
          known = form_v && ((vs1 == 5'b00001) || (vs1 == 5'b00010) || (vs1 == 5'b00011) ||
                             (vs1 == 5'b10000) || (vs1 == 5'b10001));
          cls = CLS_MASK;
          vs1_kind = K_NONE;
          vd_kind = vs1[4] ? K_SEW : K_MASK;
          vs2_kind = (vs1 == 5'b10001) ? K_NONE : K_MASK;
          need_vs2_zero = (vs1 == 5'b10001);
          forbid_vs2 = 1'b1;
          forbid_v0 = ~vs1[4];
        end
        6'b010111: begin
          known = form_v;
          cls = CLS_PERM;
          vs1_kind = K_MASK;
          forbid_vs1 = 1'b1;
          forbid_vs2 = 1'b1;
          need_vm1 = 1'b1;
        end
        6'b011???: begin
          known = form_v;
          cls = CLS_MASK;
          vd_kind = K_MASK;
          vs1_kind = K_MASK;
          vs2_kind = K_MASK;
          need_vm1 = 1'b1;
        end
        6'b100???, 6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
          known = 1'b1;
          cls   = CLS_MULDIV;
          case (funct6)
            6'b100000: alu_op = KDY_ALU_DIVU;
            6'b100001: alu_op = KDY_ALU_DIV;
            6'b100010: alu_op = KDY_ALU_REMU;
            6'b100011: alu_op = KDY_ALU_REM;
            6'b100100: alu_op = KDY_ALU_MULHU;
            6'b100101: alu_op = KDY_ALU_MUL;
            6'b100110: alu_op = KDY_ALU_MULHSU;
            6'b100111: alu_op = KDY_ALU_MULH;
            6'b101001: alu_op = KDY_ALU_MADD;
            6'b101011: alu_op = KDY_ALU_NMSUB;
            6'b101101: alu_op = KDY_ALU_MACC;
            default:   alu_op = KDY_ALU_NMSAC;
          endcase
        end
        6'b1100??: begin
          known = 1'b1;
          cls = CLS_WIDEN;
          vd_kind = K_WIDE;
          needs_wide = 1'b1;
          case (funct6[1:0])
            2'b00:   alu_op = KDY_ALU_WADDU;
            2'b01:   alu_op = KDY_ALU_WADD;
            2'b10:   alu_op = KDY_ALU_WSUBU;
            default: alu_op = KDY_ALU_WSUB;
          endcase
        end
        6'b1101??: begin
          known = 1'b1;
          cls = CLS_WIDEN;
          vd_kind = K_WIDE;
          vs2_kind = K_WIDE;
          needs_wide = 1'b1;
          case (funct6[1:0])
            2'b00:   alu_op = KDY_ALU_WADDUW;
            2'b01:   alu_op = KDY_ALU_WADDW;
            2'b10:   alu_op = KDY_ALU_WSUBUW;
            default: alu_op = KDY_ALU_WSUBW;
          endcase
        end
        6'b111000, 6'b111010, 6'b111011, 6'b111100, 6'b111101, 6'b111111: begin
          known = 1'b1;
          cls = CLS_MULDIV;
          vd_kind = K_WIDE;
          needs_wide = 1'b1;
          case (funct6[2:0])
            3'b000:  alu_op = KDY_ALU_WMULU;
            3'b010:  alu_op = KDY_ALU_WMULSU;
            3'b011:  alu_op = KDY_ALU_WMUL;
            3'b100:  alu_op = KDY_ALU_WMACCU;
            3'b101:  alu_op = KDY_ALU_WMACC;
            default: alu_op = KDY_ALU_WMACCSU;
          endcase
        end
        6'b111110: begin
          known = form_x;
          cls = CLS_MULDIV;
          vd_kind = K_WIDE;
          needs_wide = 1'b1;
          alu_op = KDY_ALU_WMACCUS;
        end
        default: known = 1'b0;
      endcase
    end

    // Floating point OPFVV, OPFVF
    if (is_opv && (funct3 == KDY_F3_OPFVV || funct3 == KDY_F3_OPFVF)) begin
      is_fp = 1'b1;
      cls   = CLS_FP;
      casez (funct6)
        6'b000??0, 6'b00100?, 6'b001010, 6'b100000, 6'b100100, 6'b1010??, 6'b1011??,
        6'b011000, 6'b011001, 6'b011011, 6'b011100: begin
          known   = 1'b1;
          vd_kind = (funct6[5:3] == 3'b011) ? K_MASK : K_SEW;
        end
        6'b000??1: begin
          known = form_v;
          cls = CLS_FRED;
          vd_kind = K_ELEM;
          vs1_kind = K_ELEM;
        end
        6'b00111?: begin
          known = form_x;
          cls = CLS_PERM;
          forbid_vs2 = ~funct6[0];
        end
        6'b010000: begin
          cls = CLS_SMOVE;
          need_vm1 = 1'b1;
          vs1_kind = K_NONE;
          if (form_v) begin
            known = (vs1 == 5'b00000);
            vd_kind = K_NONE;
            vs2_kind = K_ELEM;
          end else begin
            known = (vs2 == 5'b00000);
            vd_kind = K_ELEM;
            vs2_kind = K_NONE;
          end
        end
        6'b010010: begin
          // The vs1 field selects a single-width, widening or narrowing conversion
          case (vs1[4:3])
            2'b00:   known = form_v && (vs1[2:1] != 2'b10);
            2'b01:   known = form_v && (vs1[2:0] != 3'b101);
            2'b10:   known = form_v;
            default: known = 1'b0;
          endcase
          vs1_kind = K_NONE;
          if (vs1[4:3] == 2'b01) begin
            vd_kind = K_WIDE;
            needs_wide = 1'b1;
            fp_width = (vs1[2:1] == 2'b01) ? FPW_WIDE : (vs1[2:0] == 3'b100) ? FPW_BOTH : FPW_SEW;
          end else if (vs1[4:3] == 2'b10) begin
            vs2_kind   = K_WIDE;
            needs_wide = 1'b1;
            fp_width   = (vs1[2:1] == 2'b01) ? FPW_SEW : (vs1[2:1] == 2'b10) ? FPW_BOTH : FPW_WIDE;
          end
        end
        6'b010011: begin
          known = form_v && ((vs1 == 5'b00000) || (vs1 == 5'b00100) || (vs1 == 5'b00101) ||
                             (vs1 == 5'b10000));
          vs1_kind = K_NONE;
        end
        6'b010111: begin
          known = form_x;
          if (vm) begin
            need_vs2_zero = 1'b1;
            vs2_kind = K_NONE;
          end
        end
        6'b011101, 6'b011111, 6'b100001, 6'b100111: begin
          known   = form_x;
          vd_kind = funct6[3] ? K_MASK : K_SEW;
        end
        6'b110000, 6'b110010, 6'b111000, 6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
          known = 1'b1;
          vd_kind = K_WIDE;
          needs_wide = 1'b1;
          fp_width = FPW_BOTH;
        end
        6'b110100, 6'b110110: begin
          known = 1'b1;
          vd_kind = K_WIDE;
          vs2_kind = K_WIDE;
          needs_wide = 1'b1;
          fp_width = FPW_BOTH;
        end
        6'b110001, 6'b110011: begin
          known = form_v;
          cls = CLS_FRED;
          vd_kind = K_ELEM;
          vs1_kind = K_ELEM;
          needs_wide = 1'b1;
          fp_width = FPW_BOTH;
        end
        default: known = 1'b0;
      endcase
    end

    // Configuration
    if (is_opv && funct3 == KDY_F3_OPCFG) begin
      known = 1'b1;
      cls = CLS_CFG;
      vtype_dep = 1'b0;
      vd_kind = K_NONE;
      vs1_kind = K_NONE;
      vs2_kind = K_NONE;
      cfg_bad = (dec_insn_i[31:30] == 2'b10) && (dec_insn_i[29:25] != 5'd0);
    end

    // Loads and stores
    if ((opcode == KDY_OPC_LOAD_FP || opcode == KDY_OPC_STORE_FP) && mem_width_ok) begin
      vd_is_dst = (opcode == KDY_OPC_LOAD_FP);
      vs1_kind = K_NONE;
      vs2_kind = K_NONE;
      vd_kind = K_MEM;
      vd_aux = mem_eew;
      known = 1'b1;
      case (mop)
        KDY_MOP_UNIT: begin
          cls = vd_is_dst ? CLS_LOAD : CLS_STORE;
          case (vs2)
            KDY_LUMOP_UNIT: mem_mode = KDY_MEM_UNIT;
            KDY_LUMOP_FF: begin
              mem_mode = KDY_MEM_FF;
              known = vd_is_dst;
            end
            KDY_LUMOP_WHOLE: begin
              mem_mode = KDY_MEM_WHOLE;
              vd_kind = K_WHOLE;
              vd_aux = nf[2] ? 2'd3 : nf[1] ? 2'd2 : {1'b0, nf[0]};
              whole_nf_bad = (nf != 3'd0) && (nf != 3'd1) && (nf != 3'd3) && (nf != 3'd7);
              known = vd_is_dst || (funct3 == KDY_W_E8);
              need_vm1 = 1'b1;
              vtype_dep = 1'b0;
            end
            KDY_LUMOP_MASK: begin
              mem_mode = KDY_MEM_MASK;
              vd_kind = K_WHOLE;
              vd_aux = 2'd0;
              known = (funct3 == KDY_W_E8) && (nf == 3'd0);
              need_vm1 = 1'b1;
            end
            default: known = 1'b0;
          endcase
          if (nf != 3'd0 && mem_mode != KDY_MEM_WHOLE) cls = vd_is_dst ? CLS_LD_SEG : CLS_ST_SEG;
        end
        KDY_MOP_STRIDE: begin
          mem_mode = KDY_MEM_STRIDE;
          cls = (nf != 3'd0) ? (vd_is_dst ? CLS_LD_SEG : CLS_ST_SEG) :
                               (vd_is_dst ? CLS_LD_STRIDE : CLS_ST_STRIDE);
        end
        default: begin
          mem_mode = mop[1] ? KDY_MEM_IDX_ORD : KDY_MEM_IDX_UNO;
          cls = (nf != 3'd0) ? (vd_is_dst ? CLS_LD_SEG : CLS_ST_SEG) :
                               (vd_is_dst ? CLS_LD_INDEX : CLS_ST_INDEX);
          vd_kind = K_SEW;
          vs2_kind = K_MEM;
          vs2_aux = mem_eew;
          forbid_vs2 = vd_is_dst && (nf != 3'd0);
        end
      endcase
    end

    // Vector CSR accesses and sfence.vma
    if (opcode == KDY_OPC_SYSTEM) begin
      vtype_dep = 1'b0;
      vd_kind   = K_NONE;
      vs1_kind  = K_NONE;
      vs2_kind  = K_NONE;
      if (funct3 == KDY_F3_PRIV) begin
        known = (dec_insn_i[31:25] == KDY_F7_SFENCE_VMA) && (vd == 5'd0);
        cls   = CLS_SFENCE;
      end else begin
        cls = CLS_CSR;
        case (csr_addr)
          KDY_CSR_VSTART, KDY_CSR_VXSAT, KDY_CSR_VXRM, KDY_CSR_VCSR: csr_known = 1'b1;
          KDY_CSR_VL, KDY_CSR_VTYPE, KDY_CSR_VLENB: begin
            csr_known = 1'b1;
            csr_ro = 1'b1;
          end
          default: csr_known = 1'b0;
        endcase
        known = csr_known && (funct3 != 3'd4);
      end
    end
  end

  // Map class to pipe
  always @* begin
    case (cls)
      CLS_IALU, CLS_FIXP, CLS_MULDIV, CLS_WIDEN: dec_pipe_o = KDY_PIPE_ALU;
      CLS_FP: dec_pipe_o = KDY_PIPE_FPU;
      CLS_RED, CLS_FRED, CLS_PERM, CLS_MASK, CLS_SMOVE: dec_pipe_o = KDY_PIPE_PRM;
      CLS_LOAD, CLS_LD_STRIDE, CLS_LD_INDEX, CLS_LD_SEG: dec_pipe_o = KDY_PIPE_LDU;
      CLS_STORE, CLS_ST_STRIDE, CLS_ST_INDEX, CLS_ST_SEG: dec_pipe_o = KDY_PIPE_STU;
      default: dec_pipe_o = KDY_PIPE_NONE;
    endcase
  end

  // Collect the rules that do not depend on vtype
  wire is_mem = (opcode == KDY_OPC_LOAD_FP) || (opcode == KDY_OPC_STORE_FP);
  wire csr_writes = !funct3[1] || (vs1 != 5'd0);
  assign dec_fixed_bad_o = !known || (need_vm0 && vm) || (need_vm1 && !vm) ||
                           (need_vs2_zero && vs2 != 5'd0) || whole_nf_bad || cfg_bad ||
                           (csr_ro && csr_writes) || (is_mem && mew);
  assign dec_vtype_dep_o = vtype_dep;
  assign dec_built_o = CLASS_BUILT[cls];
  assign dec_cfg_o = (cls == CLS_CFG);
  assign dec_csr_o = (cls == CLS_CSR);
  assign dec_sfence_o = (cls == CLS_SFENCE);
  assign dec_segment_o = (cls == CLS_LD_SEG) || (cls == CLS_ST_SEG);

  // Drive operand shapes and fields
  assign dec_op_o = alu_op;
  wire mul_add = (funct6[5:3] == 3'b101) || (funct6[5:2] == 4'b1111);
  assign dec_vd_src_o = (cls == CLS_MULDIV) && mul_add;
  assign dec_vd_acc_o = ((cls == CLS_MULDIV) || (cls == CLS_FP)) && mul_add;
  assign dec_opsrc_o = !is_opv ? KDY_OPSRC_VX : form_i ? KDY_OPSRC_VI :
                       form_x ? KDY_OPSRC_VX : KDY_OPSRC_VV;
  assign dec_uimm_o = uimm;
  assign dec_v0_v_o = !vm && ((is_opv && funct3 != KDY_F3_OPCFG) || is_mem);
  assign dec_vd_kind_o = vd_kind;
  assign dec_vd_aux_o = vd_aux;
  assign dec_vd_dst_o = vd_is_dst;
  assign dec_vs1_kind_o = vs1_kind;
  assign dec_vs1_aux_o = vs1_aux;
  assign dec_vs2_kind_o = vs2_kind;
  assign dec_vs2_aux_o = vs2_aux;
  assign dec_wide_o = needs_wide;
  assign dec_fp_o = is_fp;
  assign dec_fp_width_o = fp_width;
  assign dec_forbid_vs1_o = forbid_vs1;
  assign dec_forbid_vs2_o = forbid_vs2;
  assign dec_forbid_v0_o = forbid_v0;
  assign dec_csr_write_o = csr_writes;

  // Flag the instructions that vstart must find at zero
  wire opm_v = is_opv && (funct3 == KDY_F3_OPMVV);
  assign dec_vstart_zero_o = (cls == CLS_RED) || (cls == CLS_FRED) ||
                             (opm_v && (funct6 == 6'b010111)) ||
                             (opm_v && (funct6 == 6'b010000) && vs1[4]) ||
                             (opm_v && (funct6 == 6'b010100) && (vs1 != 5'b10001));

  // Derive the memory fields
  assign dec_mem_eew_o = (mem_mode == KDY_MEM_MASK) ? 2'd0 : mem_eew;
  assign dec_mem_mode_o = mem_mode;
  assign dec_mem_nf_o = (cls == CLS_LOAD || cls == CLS_STORE) && mem_mode != KDY_MEM_WHOLE ? 3'd0 : nf;
  assign dec_mem_st_o = !vd_is_dst;
  always @* begin
    case (mem_eew)
      2'd1: dec_whole_evl_o = {1'b0, nf, 4'd0} + 9'd16;
      2'd2: dec_whole_evl_o = {2'b00, nf, 3'd0} + 9'd8;
      2'd3: dec_whole_evl_o = {3'b000, nf, 2'd0} + 9'd4;
      default: dec_whole_evl_o = {nf, 5'd0} + 9'd32;
    endcase
  end

endmodule
