// Dispatch instruction decoder

module kdy_dsp_dec (
    dec_insn_i,
    dec_fixed_bad_o,
    dec_vtype_dep_o,
    dec_built_o,
    dec_pipe_o,
    dec_cfg_o,
    dec_csr_o,
    dec_sfence_o,
    dec_segment_o,
    dec_op_o,
    dec_vd_src_o,
    dec_vd_acc_o,
    dec_opsrc_o,
    dec_uimm_o,
    dec_v0_v_o,
    dec_vd_kind_o,
    dec_vd_aux_o,
    dec_vd_dst_o,
    dec_vs1_kind_o,
    dec_vs1_aux_o,
    dec_vs2_kind_o,
    dec_vs2_aux_o,
    dec_wide_o,
    dec_fp_o,
    dec_fp_width_o,
    dec_forbid_vs1_o,
    dec_forbid_vs2_o,
    dec_forbid_v0_o,
    dec_mem_eew_o,
    dec_mem_mode_o,
    dec_mem_nf_o,
    dec_mem_st_o,
    dec_whole_evl_o,
    dec_csr_write_o,
    dec_vstart_zero_o,
    dec_fp_red_o,
    dec_scalar_res_o,
    dec_late_o,
    dec_whole_move_o,
    dec_aes_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  `include "kdy_dsp.vh"

  input wire [31:0] dec_insn_i;
  output wire dec_fixed_bad_o;
  output wire dec_vtype_dep_o;
  output wire dec_built_o;
  output reg [2:0] dec_pipe_o;
  output wire dec_cfg_o;
  output wire dec_csr_o;
  output wire dec_sfence_o;
  output wire dec_segment_o;
  output wire [6:0] dec_op_o;
  output wire dec_vd_src_o;
  output wire dec_vd_acc_o;
  output wire [1:0] dec_opsrc_o;
  output wire dec_uimm_o;
  output wire dec_v0_v_o;
  output wire [2:0] dec_vd_kind_o;
  output wire [1:0] dec_vd_aux_o;
  output wire dec_vd_dst_o;
  output wire [2:0] dec_vs1_kind_o;
  output wire [1:0] dec_vs1_aux_o;
  output wire [2:0] dec_vs2_kind_o;
  output wire [1:0] dec_vs2_aux_o;
  output wire dec_wide_o;
  output wire dec_fp_o;
  output wire [1:0] dec_fp_width_o;
  output wire dec_forbid_vs1_o;
  output wire dec_forbid_vs2_o;
  output wire dec_forbid_v0_o;
  output wire [1:0] dec_mem_eew_o;
  output wire [2:0] dec_mem_mode_o;
  output wire [2:0] dec_mem_nf_o;
  output wire dec_mem_st_o;
  output reg [8:0] dec_whole_evl_o;
  output wire dec_csr_write_o;
  output wire dec_vstart_zero_o;
  output wire dec_fp_red_o;
  output wire dec_scalar_res_o;
  output wire dec_late_o;
  output wire dec_whole_move_o;
  output wire dec_aes_o;

  // Set a class bit here once its pipe is built
  localparam [31:0] CLASS_BUILT = 32'b0000_0000_0011_1111_1111_1111_1111_1110;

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
  wire is_opve = (opcode == KDY_OPC_OP_VE);
  wire aes_vs = (funct6 == KDY_F6_VAES_VS);
  wire aes_key = (funct6 == KDY_F6_VAESKF1) || (funct6 == KDY_F6_VAESKF2);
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

  // Decode the arithmetic funct6 tables
  wire                     opv_known;
  wire [KDY_DSP_CLS_W-1:0] opv_cls;
  wire [              6:0] alu_op;
  wire [              2:0] opv_vd_kind;
  wire [              1:0] opv_vd_aux;
  wire [              2:0] opv_vs1_kind;
  wire [              1:0] vs1_aux;
  wire [              2:0] opv_vs2_kind;
  wire [              1:0] opv_vs2_aux;
  wire                     needs_wide;
  wire                     is_fp;
  wire [              1:0] fp_width;
  wire                     need_vm0;
  wire                     opv_need_vm1;
  wire                     need_vs2_zero;
  wire                     forbid_vs1;
  wire                     opv_forbid_vs2;
  wire                     forbid_v0;
  wire                     uimm;
  wire                     opv_whole_nf_bad;
  wire                     sat;
  wire                     scalar_res;
  wire                     whole_move;

  kdy_dsp_dec_opv u_opv (
      .opv_op_v_i         (is_opv),
      .opv_insn_i         (dec_insn_i[31:12]),
      .opv_known_o        (opv_known),
      .opv_cls_o          (opv_cls),
      .opv_alu_op_o       (alu_op),
      .opv_vd_kind_o      (opv_vd_kind),
      .opv_vd_aux_o       (opv_vd_aux),
      .opv_vs1_kind_o     (opv_vs1_kind),
      .opv_vs1_aux_o      (vs1_aux),
      .opv_vs2_kind_o     (opv_vs2_kind),
      .opv_vs2_aux_o      (opv_vs2_aux),
      .opv_needs_wide_o   (needs_wide),
      .opv_is_fp_o        (is_fp),
      .opv_fp_width_o     (fp_width),
      .opv_need_vm0_o     (need_vm0),
      .opv_need_vm1_o     (opv_need_vm1),
      .opv_need_vs2_zero_o(need_vs2_zero),
      .opv_forbid_vs1_o   (forbid_vs1),
      .opv_forbid_vs2_o   (opv_forbid_vs2),
      .opv_forbid_v0_o    (forbid_v0),
      .opv_uimm_o         (uimm),
      .opv_whole_nf_bad_o (opv_whole_nf_bad),
      .opv_sat_o          (sat),
      .opv_scalar_res_o   (scalar_res),
      .opv_whole_move_o   (whole_move)
  );

  // Decode the Zvkned cells of OP-VE
  reg aes_known;
  reg [6:0] aes_op;

  always @* begin
    aes_known = 1'b0;
    aes_op = KDY_ALU_AESZ;
    case (funct6)
      KDY_F6_VAES_VV, KDY_F6_VAES_VS: begin
        aes_known = 1'b1;
        case (vs1)
          KDY_VS1_VAESDM: aes_op = KDY_ALU_AESDM;
          KDY_VS1_VAESDF: aes_op = KDY_ALU_AESDF;
          KDY_VS1_VAESEM: aes_op = KDY_ALU_AESEM;
          KDY_VS1_VAESEF: aes_op = KDY_ALU_AESEF;
          KDY_VS1_VAESZ:  aes_known = (funct6 == KDY_F6_VAES_VS);
          default:        aes_known = 1'b0;
        endcase
      end
      KDY_F6_VAESKF1: begin
        aes_known = 1'b1;
        aes_op = KDY_ALU_AESKF1;
      end
      KDY_F6_VAESKF2: begin
        aes_known = 1'b1;
        aes_op = KDY_ALU_AESKF2;
      end
      default: aes_known = 1'b0;
    endcase
  end

  // Decode configuration, memory and system instructions over the arithmetic result
  reg                     known;
  reg [KDY_DSP_CLS_W-1:0] cls;
  reg [              2:0] vd_kind;
  reg [              1:0] vd_aux;
  reg                     vd_is_dst;
  reg [              2:0] vs1_kind;
  reg [              2:0] vs2_kind;
  reg [              1:0] vs2_aux;
  reg                     need_vm1;
  reg                     forbid_vs2;
  reg                     vtype_dep;
  reg                     whole_nf_bad;
  reg [              2:0] mem_mode;
  reg                     csr_known;
  reg                     csr_ro;
  reg                     cfg_bad;

  always @* begin
    known = opv_known;
    cls = opv_cls;
    vd_kind = opv_vd_kind;
    vd_aux = opv_vd_aux;
    vd_is_dst = 1'b1;
    vs1_kind = opv_vs1_kind;
    vs2_kind = opv_vs2_kind;
    vs2_aux = opv_vs2_aux;
    need_vm1 = opv_need_vm1;
    forbid_vs2 = opv_forbid_vs2;
    vtype_dep = 1'b1;
    whole_nf_bad = opv_whole_nf_bad;
    mem_mode = KDY_MEM_UNIT;
    csr_known = 1'b0;
    csr_ro = 1'b0;
    cfg_bad = 1'b0;

    // Configuration
    if (is_opv && funct3 == KDY_F3_OPCFG) begin
      known = 1'b1;
      cls = KDY_DSP_CLS_CFG;
      vtype_dep = 1'b0;
      vd_kind = KDY_DSP_SHAPE_NONE;
      vs1_kind = KDY_DSP_SHAPE_NONE;
      vs2_kind = KDY_DSP_SHAPE_NONE;
      cfg_bad = (dec_insn_i[31:30] == 2'b10) && (dec_insn_i[29:25] != 5'd0);
    end

    // AES rounds and key schedule. A .vs form reads EG 0 of vs2, which must lie
    // outside the vd group.
    if (is_opve) begin
      known = aes_known && (funct3 == KDY_F3_OPMVV);
      cls = KDY_DSP_CLS_IALU;
      vs1_kind = KDY_DSP_SHAPE_NONE;
      need_vm1 = 1'b1;
      if (aes_vs) begin
        vs2_kind   = KDY_DSP_SHAPE_ELEM;
        forbid_vs2 = 1'b1;
      end
    end

    // Loads and stores
    if ((opcode == KDY_OPC_LOAD_FP || opcode == KDY_OPC_STORE_FP) && mem_width_ok) begin
      vd_is_dst = (opcode == KDY_OPC_LOAD_FP);
      vs1_kind = KDY_DSP_SHAPE_NONE;
      vs2_kind = KDY_DSP_SHAPE_NONE;
      vd_kind = KDY_DSP_SHAPE_MEM;
      vd_aux = mem_eew;
      known = 1'b1;
      case (mop)
        KDY_MOP_UNIT: begin
          cls = vd_is_dst ? KDY_DSP_CLS_LOAD : KDY_DSP_CLS_STORE;
          case (vs2)
            KDY_LUMOP_UNIT: mem_mode = KDY_MEM_UNIT;
            KDY_LUMOP_FF: begin
              mem_mode = KDY_MEM_FF;
              known = vd_is_dst;
            end
            KDY_LUMOP_WHOLE: begin
              mem_mode = KDY_MEM_WHOLE;
              vd_kind = KDY_DSP_SHAPE_WHOLE;
              vd_aux = nf[2] ? 2'd3 : nf[1] ? 2'd2 : {1'b0, nf[0]};
              whole_nf_bad = (nf != 3'd0) && (nf != 3'd1) && (nf != 3'd3) && (nf != 3'd7);
              known = vd_is_dst || (funct3 == KDY_W_E8);
              need_vm1 = 1'b1;
              vtype_dep = 1'b0;
            end
            KDY_LUMOP_MASK: begin
              mem_mode = KDY_MEM_MASK;
              vd_kind = KDY_DSP_SHAPE_WHOLE;
              vd_aux = 2'd0;
              known = (funct3 == KDY_W_E8) && (nf == 3'd0);
              need_vm1 = 1'b1;
            end
            default: known = 1'b0;
          endcase
          if (nf != 3'd0 && mem_mode != KDY_MEM_WHOLE)
            cls = vd_is_dst ? KDY_DSP_CLS_LD_SEG : KDY_DSP_CLS_ST_SEG;
        end
        KDY_MOP_STRIDE: begin
          mem_mode = KDY_MEM_STRIDE;
          cls = (nf != 3'd0) ? (vd_is_dst ? KDY_DSP_CLS_LD_SEG : KDY_DSP_CLS_ST_SEG) :
                               (vd_is_dst ? KDY_DSP_CLS_LD_STRIDE : KDY_DSP_CLS_ST_STRIDE);
        end
        default: begin
          mem_mode = mop[1] ? KDY_MEM_IDX_ORD : KDY_MEM_IDX_UNO;
          cls = (nf != 3'd0) ? (vd_is_dst ? KDY_DSP_CLS_LD_SEG : KDY_DSP_CLS_ST_SEG) :
                               (vd_is_dst ? KDY_DSP_CLS_LD_INDEX : KDY_DSP_CLS_ST_INDEX);
          vd_kind = KDY_DSP_SHAPE_SEW;
          vs2_kind = KDY_DSP_SHAPE_MEM;
          vs2_aux = mem_eew;
          forbid_vs2 = vd_is_dst && (nf != 3'd0);
        end
      endcase
    end

    // Vector CSR accesses and sfence.vma
    if (opcode == KDY_OPC_SYSTEM) begin
      vtype_dep = 1'b0;
      vd_kind   = KDY_DSP_SHAPE_NONE;
      vs1_kind  = KDY_DSP_SHAPE_NONE;
      vs2_kind  = KDY_DSP_SHAPE_NONE;
      if (funct3 == KDY_F3_PRIV) begin
        known = (dec_insn_i[31:25] == KDY_F7_SFENCE_VMA) && (vd == 5'd0);
        cls   = KDY_DSP_CLS_SFENCE;
      end else begin
        cls = KDY_DSP_CLS_CSR;
        case (csr_addr)
          KDY_CSR_VSTART, KDY_CSR_VXSAT, KDY_CSR_VXRM, KDY_CSR_VCSR, KDY_CSR_KDYPF:
          csr_known = 1'b1;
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
      KDY_DSP_CLS_IALU, KDY_DSP_CLS_FIXP, KDY_DSP_CLS_MULDIV, KDY_DSP_CLS_WIDEN:
      dec_pipe_o = KDY_PIPE_ALU;
      KDY_DSP_CLS_FP: dec_pipe_o = KDY_PIPE_FPU;
      KDY_DSP_CLS_RED, KDY_DSP_CLS_FRED, KDY_DSP_CLS_PERM, KDY_DSP_CLS_MASK, KDY_DSP_CLS_SMOVE:
      dec_pipe_o = KDY_PIPE_PRM;
      KDY_DSP_CLS_LOAD, KDY_DSP_CLS_LD_STRIDE, KDY_DSP_CLS_LD_INDEX, KDY_DSP_CLS_LD_SEG:
      dec_pipe_o = KDY_PIPE_LDU;
      KDY_DSP_CLS_STORE, KDY_DSP_CLS_ST_STRIDE, KDY_DSP_CLS_ST_INDEX, KDY_DSP_CLS_ST_SEG:
      dec_pipe_o = KDY_PIPE_STU;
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
  assign dec_cfg_o = (cls == KDY_DSP_CLS_CFG);
  assign dec_csr_o = (cls == KDY_DSP_CLS_CSR);
  assign dec_sfence_o = (cls == KDY_DSP_CLS_SFENCE);
  assign dec_segment_o = (cls == KDY_DSP_CLS_LD_SEG) || (cls == KDY_DSP_CLS_ST_SEG);

  // Drive operand shapes and fields
  assign dec_op_o = is_opve ? aes_op : alu_op;
  wire mul_add = (funct6[5:3] == 3'b101) || (funct6[5:2] == 4'b1111);

  // Every AES instruction but vaeskf1 reads the old destination
  wire aes_state = is_opve && (funct6 != KDY_F6_VAESKF1);
  assign dec_vd_src_o = ((cls == KDY_DSP_CLS_MULDIV) && mul_add) || aes_state;
  assign dec_vd_acc_o = (((cls == KDY_DSP_CLS_MULDIV) || (cls == KDY_DSP_CLS_FP)) && mul_add) ||
                        aes_state;

  // Mark the AES forms as vv, vs (a key repeated like a scalar) and vi
  wire [1:0] aes_opsrc = aes_key ? KDY_OPSRC_VI : aes_vs ? KDY_OPSRC_VX : KDY_OPSRC_VV;
  assign dec_opsrc_o = is_opve ? aes_opsrc : !is_opv ? KDY_OPSRC_VX : form_i ? KDY_OPSRC_VI :
                       form_x ? KDY_OPSRC_VX : KDY_OPSRC_VV;
  assign dec_uimm_o = uimm || is_opve;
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
  assign dec_vstart_zero_o = (cls == KDY_DSP_CLS_RED) || (cls == KDY_DSP_CLS_FRED) ||
                             (opm_v && (funct6 == 6'b010111)) ||
                             (opm_v && (funct6 == 6'b010000) && vs1[4]) ||
                             (opm_v && (funct6 == 6'b010100) && (vs1 != 5'b10001));

  // Flag the classes that the issue stage and the sequencer read
  assign dec_fp_red_o = (cls == KDY_DSP_CLS_FRED) && form_v;
  assign dec_scalar_res_o = scalar_res;
  assign dec_late_o = sat || scalar_res || is_fp;
  assign dec_whole_move_o = whole_move;
  assign dec_aes_o = is_opve;

  // Derive the memory fields
  assign dec_mem_eew_o = (mem_mode == KDY_MEM_MASK) ? 2'd0 : mem_eew;
  assign dec_mem_mode_o = mem_mode;
  assign dec_mem_nf_o = (cls == KDY_DSP_CLS_LOAD || cls == KDY_DSP_CLS_STORE) && mem_mode != KDY_MEM_WHOLE ? 3'd0 : nf;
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
