// Vector arithmetic decoder

module kdy_dsp_dec_opv (
    opv_op_v_i,
    opv_insn_i,
    opv_known_o,
    opv_cls_o,
    opv_alu_op_o,
    opv_vd_kind_o,
    opv_vd_aux_o,
    opv_vs1_kind_o,
    opv_vs1_aux_o,
    opv_vs2_kind_o,
    opv_vs2_aux_o,
    opv_needs_wide_o,
    opv_is_fp_o,
    opv_fp_width_o,
    opv_need_vm0_o,
    opv_need_vm1_o,
    opv_need_vs2_zero_o,
    opv_forbid_vs1_o,
    opv_forbid_vs2_o,
    opv_forbid_v0_o,
    opv_uimm_o,
    opv_whole_nf_bad_o,
    opv_sat_o,
    opv_scalar_res_o,
    opv_whole_move_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  `include "kdy_dsp.vh"

  input wire opv_op_v_i;
  input wire [31:12] opv_insn_i;
  output wire opv_known_o;
  output wire [KDY_DSP_CLS_W-1:0] opv_cls_o;
  output wire [6:0] opv_alu_op_o;
  output wire [2:0] opv_vd_kind_o;
  output wire [1:0] opv_vd_aux_o;
  output wire [2:0] opv_vs1_kind_o;
  output wire [1:0] opv_vs1_aux_o;
  output wire [2:0] opv_vs2_kind_o;
  output wire [1:0] opv_vs2_aux_o;
  output wire opv_needs_wide_o;
  output wire opv_is_fp_o;
  output wire [1:0] opv_fp_width_o;
  output wire opv_need_vm0_o;
  output wire opv_need_vm1_o;
  output wire opv_need_vs2_zero_o;
  output wire opv_forbid_vs1_o;
  output wire opv_forbid_vs2_o;
  output wire opv_forbid_v0_o;
  output wire opv_uimm_o;
  output wire opv_whole_nf_bad_o;
  output wire opv_sat_o;
  output wire opv_scalar_res_o;
  output wire opv_whole_move_o;

  // Split the instruction fields
  wire [2:0] funct3 = opv_insn_i[14:12];
  wire [4:0] vs1 = opv_insn_i[19:15];
  wire [4:0] vs2 = opv_insn_i[24:20];
  wire vm = opv_insn_i[25];
  wire [5:0] funct6 = opv_insn_i[31:26];

  // Select the operand form
  wire is_opv = opv_op_v_i;
  wire form_v = (funct3 == KDY_F3_OPIVV) || (funct3 == KDY_F3_OPMVV) || (funct3 == KDY_F3_OPFVV);
  wire form_x = (funct3 == KDY_F3_OPIVX) || (funct3 == KDY_F3_OPMVX) || (funct3 == KDY_F3_OPFVF);
  wire form_i = (funct3 == KDY_F3_OPIVI);

  // Decode the funct6 tables into class and operand shapes
  reg known;
  reg [KDY_DSP_CLS_W-1:0] cls;
  reg [6:0] alu_op;
  reg [2:0] vd_kind;
  reg [1:0] vd_aux;
  reg [2:0] vs1_kind;
  reg [1:0] vs1_aux;
  reg [2:0] vs2_kind;
  reg [1:0] vs2_aux;
  reg needs_wide;
  reg is_fp;
  reg [1:0] fp_width;
  reg need_vm0;
  reg need_vm1;
  reg need_vs2_zero;
  reg forbid_vs1;
  reg forbid_vs2;
  reg forbid_v0;
  reg uimm;
  reg whole_nf_bad;
  reg sat;
  reg scalar_res;
  reg whole_move;

  always @* begin
    known = 1'b0;
    cls = KDY_DSP_CLS_NONE;
    alu_op = KDY_ALU_ADD;
    vd_kind = KDY_DSP_SHAPE_SEW;
    vd_aux = 2'd0;
    vs1_kind = form_v ? KDY_DSP_SHAPE_SEW : KDY_DSP_SHAPE_NONE;
    vs1_aux = 2'd0;
    vs2_kind = KDY_DSP_SHAPE_SEW;
    vs2_aux = 2'd0;
    needs_wide = 1'b0;
    is_fp = 1'b0;
    fp_width = KDY_DSP_FP_SEW;
    need_vm0 = 1'b0;
    need_vm1 = 1'b0;
    need_vs2_zero = 1'b0;
    forbid_vs1 = 1'b0;
    forbid_vs2 = 1'b0;
    forbid_v0 = 1'b0;
    uimm = 1'b0;
    whole_nf_bad = 1'b0;
    sat = 1'b0;
    scalar_res = 1'b0;
    whole_move = 1'b0;

    // Integer OPIVV, OPIVX, OPIVI
    if (is_opv && (funct3 == KDY_F3_OPIVV || funct3 == KDY_F3_OPIVX || funct3 == KDY_F3_OPIVI)) begin
      cls = KDY_DSP_CLS_IALU;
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
        KDY_F6_VANDN: begin
          known  = form_v | form_x;
          alu_op = KDY_ALU_ANDN;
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
          cls = KDY_DSP_CLS_PERM;
          forbid_vs1 = 1'b1;
          forbid_vs2 = 1'b1;
          uimm = 1'b1;
        end
        KDY_F6_VSLIDEUP: begin
          // vrgatherei16 shares this funct6 in the vv form
          known = 1'b1;
          cls = KDY_DSP_CLS_PERM;
          forbid_vs1 = 1'b1;
          forbid_vs2 = 1'b1;
          uimm = 1'b1;
          if (form_v) begin
            vs1_kind = KDY_DSP_SHAPE_MEM;
            vs1_aux  = 2'd1;
          end
        end
        KDY_F6_VSLIDEDOWN: begin
          known = form_x | form_i;
          cls   = KDY_DSP_CLS_PERM;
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
          vd_kind = KDY_DSP_SHAPE_MASK;
        end
        KDY_F6_VSBC: begin
          known = form_v | form_x;
          alu_op = KDY_ALU_SBC;
          need_vm0 = 1'b1;
        end
        KDY_F6_VMSBC: begin
          known   = form_v | form_x;
          alu_op  = KDY_ALU_MSBC;
          vd_kind = KDY_DSP_SHAPE_MASK;
        end
        KDY_F6_VROR, KDY_F6_VROL: begin
          // Both vi cells are vror.vi, with bit 26 the top bit of the amount
          known  = 1'b1;
          alu_op = (funct6 == KDY_F6_VROL && !form_i) ? KDY_ALU_ROL : KDY_ALU_ROR;
          uimm   = 1'b1;
        end
        KDY_F6_VMERGE: begin
          known  = 1'b1;
          alu_op = vm ? KDY_ALU_MV : KDY_ALU_MERGE;
          if (vm) begin
            need_vs2_zero = 1'b1;
            vs2_kind = KDY_DSP_SHAPE_NONE;
          end
        end
        KDY_F6_VMSEQ, KDY_F6_VMSNE, KDY_F6_VMSLEU, KDY_F6_VMSLE: begin
          known = 1'b1;
          vd_kind = KDY_DSP_SHAPE_MASK;
          alu_op = (funct6 == KDY_F6_VMSEQ) ? KDY_ALU_MSEQ :
                   (funct6 == KDY_F6_VMSNE) ? KDY_ALU_MSNE :
                   (funct6 == KDY_F6_VMSLEU) ? KDY_ALU_MSLEU : KDY_ALU_MSLE;
        end
        KDY_F6_VMSLTU, KDY_F6_VMSLT: begin
          known   = form_v | form_x;
          vd_kind = KDY_DSP_SHAPE_MASK;
          alu_op  = (funct6 == KDY_F6_VMSLTU) ? KDY_ALU_MSLTU : KDY_ALU_MSLT;
        end
        KDY_F6_VMSGTU, KDY_F6_VMSGT: begin
          known   = form_x | form_i;
          vd_kind = KDY_DSP_SHAPE_MASK;
          alu_op  = (funct6 == KDY_F6_VMSGTU) ? KDY_ALU_MSGTU : KDY_ALU_MSGT;
        end
        KDY_F6_VSADDU, KDY_F6_VSADD: begin
          known  = 1'b1;
          cls    = KDY_DSP_CLS_FIXP;
          alu_op = funct6[0] ? KDY_ALU_SADD : KDY_ALU_SADDU;
          sat    = 1'b1;
        end
        KDY_F6_VSSUBU, KDY_F6_VSSUB: begin
          known  = form_v | form_x;
          cls    = KDY_DSP_CLS_FIXP;
          alu_op = funct6[0] ? KDY_ALU_SSUB : KDY_ALU_SSUBU;
          sat    = 1'b1;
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
          cls    = form_i ? KDY_DSP_CLS_PERM : KDY_DSP_CLS_MULDIV;
          alu_op = KDY_ALU_SMUL;
          sat    = ~form_i;
          if (form_i) begin
            whole_move = 1'b1;
            vd_kind = KDY_DSP_SHAPE_WHOLE;
            vs2_kind = KDY_DSP_SHAPE_WHOLE;
            vd_aux = vs1[2] ? 2'd3 : vs1[1] ? 2'd2 : {1'b0, vs1[0]};
            vs2_aux = vd_aux;
            whole_nf_bad = (vs1 != 5'd0) && (vs1 != 5'd1) && (vs1 != 5'd3) && (vs1 != 5'd7);
            need_vm1 = 1'b1;
          end
        end
        KDY_F6_VSSRL, KDY_F6_VSSRA: begin
          known  = 1'b1;
          cls    = KDY_DSP_CLS_FIXP;
          uimm   = 1'b1;
          alu_op = funct6[0] ? KDY_ALU_SSRA : KDY_ALU_SSRL;
        end
        KDY_F6_VNSRL, KDY_F6_VNSRA, KDY_F6_VNCLIPU, KDY_F6_VNCLIP: begin
          known = 1'b1;
          cls = funct6[1] ? KDY_DSP_CLS_FIXP : KDY_DSP_CLS_WIDEN;
          vs2_kind = KDY_DSP_SHAPE_WIDE;
          needs_wide = 1'b1;
          uimm = 1'b1;
          sat = funct6[1];
          case (funct6[1:0])
            2'b00:   alu_op = KDY_ALU_NSRL;
            2'b01:   alu_op = KDY_ALU_NSRA;
            2'b10:   alu_op = KDY_ALU_NCLIPU;
            default: alu_op = KDY_ALU_NCLIP;
          endcase
        end
        KDY_F6_VWSLL: begin
          known = 1'b1;
          cls = KDY_DSP_CLS_WIDEN;
          alu_op = KDY_ALU_WSLL;
          vd_kind = KDY_DSP_SHAPE_WIDE;
          needs_wide = 1'b1;
          uimm = 1'b1;
        end
        6'b110000, 6'b110001: begin
          known = form_v;
          cls = KDY_DSP_CLS_RED;
          vd_kind = KDY_DSP_SHAPE_ELEM;
          vs1_kind = KDY_DSP_SHAPE_ELEM;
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
          cls = KDY_DSP_CLS_RED;
          vd_kind = KDY_DSP_SHAPE_ELEM;
          vs1_kind = KDY_DSP_SHAPE_ELEM;
        end
        6'b0010??: begin
          known = 1'b1;
          cls   = KDY_DSP_CLS_FIXP;
          case (funct6[1:0])
            2'b00:   alu_op = KDY_ALU_AADDU;
            2'b01:   alu_op = KDY_ALU_AADD;
            2'b10:   alu_op = KDY_ALU_ASUBU;
            default: alu_op = KDY_ALU_ASUB;
          endcase
        end
        6'b00111?: begin
          known = form_x;
          cls = KDY_DSP_CLS_PERM;
          forbid_vs2 = ~funct6[0];
        end
        6'b010000: begin
          cls = form_v && vs1[4] ? KDY_DSP_CLS_MASK : KDY_DSP_CLS_SMOVE;
          if (form_v) begin
            scalar_res = 1'b1;
            known = (vs1 == 5'b00000) || (vs1 == 5'b10000) || (vs1 == 5'b10001);
            vd_kind = KDY_DSP_SHAPE_NONE;
            vs2_kind = vs1[4] ? KDY_DSP_SHAPE_MASK : KDY_DSP_SHAPE_ELEM;
            vs1_kind = KDY_DSP_SHAPE_NONE;
            need_vm1 = ~vs1[4];
          end else begin
            known = (vs2 == 5'b00000);
            vd_kind = KDY_DSP_SHAPE_ELEM;
            vs2_kind = KDY_DSP_SHAPE_NONE;
            need_vm1 = 1'b1;
          end
        end
        KDY_F6_VXUNARY0: begin
          // Split the extensions (vs1 below 01000) from the bit operations
          cls = KDY_DSP_CLS_IALU;
          vs1_kind = KDY_DSP_SHAPE_NONE;
          if (vs1[4:3] == 2'b00) begin
            known = form_v && (vs1[2:1] != 2'b00);
            vs2_kind = KDY_DSP_SHAPE_EXT;
            vs2_aux = vs1[2] ? (vs1[1] ? 2'd1 : 2'd2) : 2'd3;
          end else begin
            known = form_v && (vs1[4:3] == 2'b01) && (vs1[2:0] != 3'b011) && (vs1[2:0] != 3'b111);
          end
          case (vs1)
            KDY_VS1_VZEXT_VF2: alu_op = KDY_ALU_ZEXT2;
            KDY_VS1_VZEXT_VF4: alu_op = KDY_ALU_ZEXT4;
            KDY_VS1_VZEXT_VF8: alu_op = KDY_ALU_ZEXT8;
            KDY_VS1_VSEXT_VF2: alu_op = KDY_ALU_SEXT2;
            KDY_VS1_VSEXT_VF4: alu_op = KDY_ALU_SEXT4;
            KDY_VS1_VBREV8:    alu_op = KDY_ALU_BREV8;
            KDY_VS1_VREV8:     alu_op = KDY_ALU_REV8;
            KDY_VS1_VBREV:     alu_op = KDY_ALU_BREV;
            KDY_VS1_VCLZ:      alu_op = KDY_ALU_CLZ;
            KDY_VS1_VCTZ:      alu_op = KDY_ALU_CTZ;
            KDY_VS1_VCPOP:     alu_op = KDY_ALU_CPOP;
            default:           alu_op = KDY_ALU_SEXT8;
          endcase
        end
        6'b010100: begin
          known = form_v && ((vs1 == 5'b00001) || (vs1 == 5'b00010) || (vs1 == 5'b00011) ||
                             (vs1 == 5'b10000) || (vs1 == 5'b10001));
          cls = KDY_DSP_CLS_MASK;
          vs1_kind = KDY_DSP_SHAPE_NONE;
          vd_kind = vs1[4] ? KDY_DSP_SHAPE_SEW : KDY_DSP_SHAPE_MASK;
          vs2_kind = (vs1 == 5'b10001) ? KDY_DSP_SHAPE_NONE : KDY_DSP_SHAPE_MASK;
          need_vs2_zero = (vs1 == 5'b10001);
          forbid_vs2 = 1'b1;
          forbid_v0 = ~vs1[4];
        end
        6'b010111: begin
          known = form_v;
          cls = KDY_DSP_CLS_PERM;
          vs1_kind = KDY_DSP_SHAPE_MASK;
          forbid_vs1 = 1'b1;
          forbid_vs2 = 1'b1;
          need_vm1 = 1'b1;
        end
        6'b011???: begin
          known = form_v;
          cls = KDY_DSP_CLS_MASK;
          vd_kind = KDY_DSP_SHAPE_MASK;
          vs1_kind = KDY_DSP_SHAPE_MASK;
          vs2_kind = KDY_DSP_SHAPE_MASK;
          need_vm1 = 1'b1;
        end
        6'b100???, 6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
          known = 1'b1;
          cls   = KDY_DSP_CLS_MULDIV;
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
          cls = KDY_DSP_CLS_WIDEN;
          vd_kind = KDY_DSP_SHAPE_WIDE;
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
          cls = KDY_DSP_CLS_WIDEN;
          vd_kind = KDY_DSP_SHAPE_WIDE;
          vs2_kind = KDY_DSP_SHAPE_WIDE;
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
          cls = KDY_DSP_CLS_MULDIV;
          vd_kind = KDY_DSP_SHAPE_WIDE;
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
          cls = KDY_DSP_CLS_MULDIV;
          vd_kind = KDY_DSP_SHAPE_WIDE;
          needs_wide = 1'b1;
          alu_op = KDY_ALU_WMACCUS;
        end
        default: known = 1'b0;
      endcase
    end

    // Floating point OPFVV, OPFVF
    if (is_opv && (funct3 == KDY_F3_OPFVV || funct3 == KDY_F3_OPFVF)) begin
      is_fp = 1'b1;
      cls   = KDY_DSP_CLS_FP;
      casez (funct6)
        6'b000??0, 6'b00100?, 6'b001010, 6'b100000, 6'b100100, 6'b1010??, 6'b1011??,
        6'b011000, 6'b011001, 6'b011011, 6'b011100: begin
          known   = 1'b1;
          vd_kind = (funct6[5:3] == 3'b011) ? KDY_DSP_SHAPE_MASK : KDY_DSP_SHAPE_SEW;
        end
        6'b000??1: begin
          known = form_v;
          cls = KDY_DSP_CLS_FRED;
          vd_kind = KDY_DSP_SHAPE_ELEM;
          vs1_kind = KDY_DSP_SHAPE_ELEM;
        end
        6'b00111?: begin
          known = form_x;
          cls = KDY_DSP_CLS_PERM;
          forbid_vs2 = ~funct6[0];
        end
        6'b010000: begin
          cls = KDY_DSP_CLS_SMOVE;
          need_vm1 = 1'b1;
          vs1_kind = KDY_DSP_SHAPE_NONE;
          if (form_v) begin
            scalar_res = 1'b1;
            known = (vs1 == 5'b00000);
            vd_kind = KDY_DSP_SHAPE_NONE;
            vs2_kind = KDY_DSP_SHAPE_ELEM;
          end else begin
            known = (vs2 == 5'b00000);
            vd_kind = KDY_DSP_SHAPE_ELEM;
            vs2_kind = KDY_DSP_SHAPE_NONE;
          end
        end
        6'b010010: begin
          // The vs1 field selects a single-width, widening or narrowing
          // conversion. 01101 and 11101 are the bfloat16 conversions.
          case (vs1[4:3])
            2'b00:   known = form_v && (vs1[2:1] != 2'b10);
            2'b01:   known = form_v;
            2'b10:   known = form_v;
            default: known = form_v && (vs1[2:0] == 3'b101);
          endcase
          vs1_kind = KDY_DSP_SHAPE_NONE;
          if (vs1[4:3] == 2'b01) begin
            vd_kind = KDY_DSP_SHAPE_WIDE;
            needs_wide = 1'b1;
            fp_width = (vs1[2:1] == 2'b01) ? KDY_DSP_FP_WIDE : (vs1[2:0] == 3'b100) ? KDY_DSP_FP_BOTH :
                       (vs1[2:0] == 3'b101) ? KDY_DSP_FP_BF16 : KDY_DSP_FP_SEW;
          end else if (vs1[4:3] == 2'b10) begin
            vs2_kind = KDY_DSP_SHAPE_WIDE;
            needs_wide = 1'b1;
            fp_width   = (vs1[2:1] == 2'b01) ? KDY_DSP_FP_SEW : (vs1[2:1] == 2'b10) ? KDY_DSP_FP_BOTH : KDY_DSP_FP_WIDE;
          end else if (vs1[4:3] == 2'b11) begin
            vs2_kind   = KDY_DSP_SHAPE_WIDE;
            needs_wide = 1'b1;
            fp_width   = KDY_DSP_FP_BF16;
          end
        end
        6'b010011: begin
          known = form_v && ((vs1 == 5'b00000) || (vs1 == 5'b00100) || (vs1 == 5'b00101) ||
                             (vs1 == 5'b10000));
          vs1_kind = KDY_DSP_SHAPE_NONE;
        end
        6'b010111: begin
          known = form_x;
          if (vm) begin
            need_vs2_zero = 1'b1;
            vs2_kind = KDY_DSP_SHAPE_NONE;
          end
        end
        6'b011101, 6'b011111, 6'b100001, 6'b100111: begin
          known   = form_x;
          vd_kind = funct6[3] ? KDY_DSP_SHAPE_MASK : KDY_DSP_SHAPE_SEW;
        end
        6'b110000, 6'b110010, 6'b111000, 6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
          known = 1'b1;
          vd_kind = KDY_DSP_SHAPE_WIDE;
          needs_wide = 1'b1;
          fp_width = KDY_DSP_FP_BOTH;
        end
        6'b110100, 6'b110110: begin
          known = 1'b1;
          vd_kind = KDY_DSP_SHAPE_WIDE;
          vs2_kind = KDY_DSP_SHAPE_WIDE;
          needs_wide = 1'b1;
          fp_width = KDY_DSP_FP_BOTH;
        end
        6'b110001, 6'b110011: begin
          known = form_v;
          cls = KDY_DSP_CLS_FRED;
          vd_kind = KDY_DSP_SHAPE_ELEM;
          vs1_kind = KDY_DSP_SHAPE_ELEM;
          needs_wide = 1'b1;
          fp_width = KDY_DSP_FP_BOTH;
        end
        default: known = 1'b0;
      endcase
    end
  end

  // Drive the outputs
  assign opv_known_o = known;
  assign opv_cls_o = cls;
  assign opv_alu_op_o = alu_op;
  assign opv_vd_kind_o = vd_kind;
  assign opv_vd_aux_o = vd_aux;
  assign opv_vs1_kind_o = vs1_kind;
  assign opv_vs1_aux_o = vs1_aux;
  assign opv_vs2_kind_o = vs2_kind;
  assign opv_vs2_aux_o = vs2_aux;
  assign opv_needs_wide_o = needs_wide;
  assign opv_is_fp_o = is_fp;
  assign opv_fp_width_o = fp_width;
  assign opv_need_vm0_o = need_vm0;
  assign opv_need_vm1_o = need_vm1;
  assign opv_need_vs2_zero_o = need_vs2_zero;
  assign opv_forbid_vs1_o = forbid_vs1;
  assign opv_forbid_vs2_o = forbid_vs2;
  assign opv_forbid_v0_o = forbid_v0;
  assign opv_uimm_o = uimm;
  assign opv_whole_nf_bad_o = whole_nf_bad;
  assign opv_sat_o = sat;
  assign opv_scalar_res_o = scalar_res;
  assign opv_whole_move_o = whole_move;

endmodule
