// Instruction decoder testbench

module tb_dec;

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"

  // Operand shapes
  localparam [2:0] SHAPE_NONE = 3'd0;
  localparam [2:0] SHAPE_SEW = 3'd1;
  localparam [2:0] SHAPE_WIDE = 3'd2;
  localparam [2:0] SHAPE_MASK = 3'd3;
  localparam [2:0] SHAPE_ELEM = 3'd4;
  localparam [2:0] SHAPE_EXT = 3'd5;
  localparam [2:0] SHAPE_MEM = 3'd6;
  localparam [2:0] SHAPE_WHOLE = 3'd7;

  // FP operand width groups
  localparam [1:0] FPOP_SEW = 2'd0;
  localparam [1:0] FPOP_WIDE = 2'd1;
  localparam [1:0] FPOP_BOTH = 2'd2;
  localparam [1:0] FPOP_BF16 = 2'd3;

  // Reference groups
  localparam [3:0] GRP_CFG = 4'd1;
  localparam [3:0] GRP_CSR = 4'd2;
  localparam [3:0] GRP_SFENCE = 4'd3;
  localparam [3:0] GRP_INT = 4'd4;
  localparam [3:0] GRP_FP = 4'd5;
  localparam [3:0] GRP_PERM = 4'd6;
  localparam [3:0] GRP_LOAD = 4'd7;
  localparam [3:0] GRP_STORE = 4'd8;

  localparam MAX_ERRORS = 20;

  // vlmul codes
  localparam [2:0] LMUL_1 = 3'b000;
  localparam [2:0] LMUL_2 = 3'b001;
  localparam [2:0] LMUL_4 = 3'b010;
  localparam [2:0] LMUL_8 = 3'b011;
  localparam [2:0] LMUL_F8 = 3'b101;
  localparam [2:0] LMUL_F4 = 3'b110;
  localparam [2:0] LMUL_F2 = 3'b111;

  typedef struct packed {
    logic       known;
    logic       bad;
    logic       bad_free;
    logic       built;
    logic [3:0] group;
    logic       segment;
    logic       vtype_dep;
    logic       opv;
    logic [1:0] opsrc;
    logic       uimm;
    logic       uimm_free;
    logic       v0_v;
    logic [2:0] vd_kind;
    logic [1:0] vd_aux;
    logic       vd_dst;
    logic [2:0] vs1_kind;
    logic       vs1_free;
    logic [2:0] vs2_kind;
    logic [1:0] vs2_aux;
    logic       wide;
    logic       fp;
    logic [1:0] fp_width;
    logic       forbid_vs1;
    logic       forbid_vs2;
    logic       forbid_v0;
    logic       mem;
    logic [1:0] mem_eew;
    logic [2:0] mem_mode;
    logic [2:0] mem_nf;
    logic       mem_st;
    logic       whole;
    logic [8:0] whole_evl;
    logic       csr_write;
    logic       op_care;
    logic [6:0] op;
  } ref_t;

  // One source group: first register, register count and EEW in bits (1 for a mask)
  typedef struct packed {
    bit used;
    int base;
    int regs;
    int eew;
  } source_t;

  // Decoder ports
  logic [31:0] insn;
  logic        fixed_bad;
  logic        vtype_dep;
  logic        built;
  logic [2:0]  pipe;
  logic        cfg;
  logic        csr;
  logic        sfence;
  logic        segment;
  logic [6:0]  op;
  logic [1:0]  opsrc;
  logic        uimm;
  logic        v0_v;
  logic [2:0]  vd_kind;
  logic [1:0]  vd_aux;
  logic        vd_dst;
  logic [2:0]  vs1_kind;
  logic [1:0]  vs1_aux;
  logic [2:0]  vs2_kind;
  logic [1:0]  vs2_aux;
  logic        wide;
  logic        fp;
  logic [1:0]  fp_width;
  logic        forbid_vs1;
  logic        forbid_vs2;
  logic        forbid_v0;
  logic [1:0]  mem_eew;
  logic [2:0]  mem_mode;
  logic [2:0]  mem_nf;
  logic        mem_st;
  logic [8:0]  whole_evl;
  logic        csr_write;
  logic        vd_src;
  logic        vd_acc;
  logic        vstart_zero;
  logic        fp_red;
  logic        scalar_res;
  logic        late;
  logic        whole_move;
  logic        aes;

  // Legality check ports
  logic [1:0]  vt_sew;
  logic [2:0]  vt_lmul;
  logic [2:0]  frm;
  logic        illegal;

  kdy_dsp_dec dut (
      .dec_insn_i      (insn),
      .dec_fixed_bad_o (fixed_bad),
      .dec_vtype_dep_o (vtype_dep),
      .dec_built_o     (built),
      .dec_pipe_o      (pipe),
      .dec_cfg_o       (cfg),
      .dec_csr_o       (csr),
      .dec_sfence_o    (sfence),
      .dec_segment_o   (segment),
      .dec_op_o        (op),
      .dec_opsrc_o     (opsrc),
      .dec_uimm_o      (uimm),
      .dec_v0_v_o      (v0_v),
      .dec_vd_kind_o   (vd_kind),
      .dec_vd_aux_o    (vd_aux),
      .dec_vd_dst_o    (vd_dst),
      .dec_vs1_kind_o  (vs1_kind),
      .dec_vs1_aux_o   (vs1_aux),
      .dec_vs2_kind_o  (vs2_kind),
      .dec_vs2_aux_o   (vs2_aux),
      .dec_wide_o      (wide),
      .dec_fp_o        (fp),
      .dec_fp_width_o  (fp_width),
      .dec_forbid_vs1_o(forbid_vs1),
      .dec_forbid_vs2_o(forbid_vs2),
      .dec_forbid_v0_o (forbid_v0),
      .dec_mem_eew_o   (mem_eew),
      .dec_mem_mode_o  (mem_mode),
      .dec_mem_nf_o    (mem_nf),
      .dec_mem_st_o    (mem_st),
      .dec_whole_evl_o (whole_evl),
      .dec_csr_write_o (csr_write),
      .dec_vd_src_o    (vd_src),
      .dec_vd_acc_o    (vd_acc),
      .dec_vstart_zero_o(vstart_zero),
      .dec_fp_red_o    (fp_red),
      .dec_scalar_res_o(scalar_res),
      .dec_late_o      (late),
      .dec_whole_move_o(whole_move),
      .dec_aes_o       (aes)
  );

  kdy_dsp_chk chk (
      .chk_insn_i       (insn[31:14]),
      .chk_vd_i         (insn[11:7]),
      .chk_rs1_i        (64'd0),
      .chk_rs2_i        (64'd0),
      .chk_frm_i        (frm),
      .chk_vill_i       (1'b0),
      .chk_sew_i        (vt_sew),
      .chk_vlmul_i      (vt_lmul),
      .chk_fixed_bad_i  (fixed_bad),
      .chk_vtype_dep_i  (vtype_dep),
      .chk_built_i      (built),
      .chk_segment_i    (segment),
      .chk_opsrc_i      (opsrc),
      .chk_uimm_i       (uimm),
      .chk_vd_kind_i    (vd_kind),
      .chk_vd_aux_i     (vd_aux),
      .chk_vd_dst_i     (vd_dst),
      .chk_vd_src_i     (vd_src),
      .chk_vd_acc_i     (vd_acc),
      .chk_vs1_kind_i   (vs1_kind),
      .chk_vs1_aux_i    (vs1_aux),
      .chk_vs2_kind_i   (vs2_kind),
      .chk_vs2_aux_i    (vs2_aux),
      .chk_wide_i       (wide),
      .chk_fp_i         (fp),
      .chk_fp_width_i   (fp_width),
      .chk_forbid_vs1_i (forbid_vs1),
      .chk_forbid_vs2_i (forbid_vs2),
      .chk_forbid_v0_i  (forbid_v0),
      .chk_aes_i        (aes),
      .chk_illegal_o    (illegal),
      .chk_scalar_o     (),
      .chk_dst_v_o      (),
      .chk_dst_cnt_o    (),
      .chk_dst_mask_o   (),
      .chk_s1_v_o       (),
      .chk_s1_cnt_o     (),
      .chk_s2_v_o       (),
      .chk_s2_cnt_o     (),
      .chk_s3_v_o       (),
      .chk_s3_cnt_o     (),
      .chk_cfg_vill_o   (),
      .chk_cfg_vtype_o  (),
      .chk_cfg_avl_vl_o (),
      .chk_cfg_keep_vl_o(),
      .chk_cfg_vlmax_o  (),
      .chk_csr_operand_o()
  );

  ref_t exp;
  int   checks;
  int   errors;
  int   eew_cases;
  bit   hold_vtype;
  int   group_checks;
  bit   reported[string];

  // Reference state of one operand form
  bit   form_vv;
  bit   form_vi;

  // Start a recognized instruction
  task automatic accept(input [3:0] group, input bit is_built);
    exp.known = 1'b1;
    exp.bad = 1'b0;
    exp.group = group;
    exp.built = is_built;
    exp.vtype_dep = (group != GRP_CFG) && (group != GRP_CSR) && (group != GRP_SFENCE);
    exp.vd_dst = (group != GRP_STORE);
  endtask

  // Set the three operand shapes
  task automatic shape(input [2:0] vd, input [2:0] vs1, input [2:0] vs2);
    exp.vd_kind = vd;
    exp.vs1_kind = form_vv ? vs1 : SHAPE_NONE;
    exp.vs2_kind = vs2;
    exp.wide = (vd == SHAPE_WIDE) || (vs2 == SHAPE_WIDE) || (form_vv && vs1 == SHAPE_WIDE);
  endtask

  // Mark an FP instruction with its operand widths
  task automatic fp_op(input [1:0] width);
    exp.fp = 1'b1;
    exp.fp_width = width;
  endtask

  // Require a vm value, else the encoding is reserved
  task automatic need_vm(input bit value, input bit vm);
    if (vm != value) exp.bad = 1'b1;
  endtask

  // Mark the encoding reserved
  task automatic reserve();
    exp.known = 1'b0;
    exp.bad = 1'b1;
  endtask

  // Integer pipe operation of a built OPI instruction
  function automatic [6:0] opi_operation(input [5:0] f6, input bit vm);
    case (f6)
      6'b000000: opi_operation = KDY_ALU_ADD;
      6'b000001: opi_operation = KDY_ALU_ANDN;
      6'b000010: opi_operation = KDY_ALU_SUB;
      6'b000011: opi_operation = KDY_ALU_RSUB;
      6'b000100: opi_operation = KDY_ALU_MINU;
      6'b000101: opi_operation = KDY_ALU_MIN;
      6'b000110: opi_operation = KDY_ALU_MAXU;
      6'b000111: opi_operation = KDY_ALU_MAX;
      6'b001001: opi_operation = KDY_ALU_AND;
      6'b001010: opi_operation = KDY_ALU_OR;
      6'b001011: opi_operation = KDY_ALU_XOR;
      6'b010000: opi_operation = KDY_ALU_ADC;
      6'b010001: opi_operation = KDY_ALU_MADC;
      6'b010010: opi_operation = KDY_ALU_SBC;
      6'b010011: opi_operation = KDY_ALU_MSBC;
      6'b010100: opi_operation = KDY_ALU_ROR;
      6'b010101: opi_operation = form_vi ? KDY_ALU_ROR : KDY_ALU_ROL;
      6'b010111: opi_operation = vm ? KDY_ALU_MV : KDY_ALU_MERGE;
      6'b011000: opi_operation = KDY_ALU_MSEQ;
      6'b011001: opi_operation = KDY_ALU_MSNE;
      6'b011010: opi_operation = KDY_ALU_MSLTU;
      6'b011011: opi_operation = KDY_ALU_MSLT;
      6'b011100: opi_operation = KDY_ALU_MSLEU;
      6'b011101: opi_operation = KDY_ALU_MSLE;
      6'b011110: opi_operation = KDY_ALU_MSGTU;
      6'b011111: opi_operation = KDY_ALU_MSGT;
      6'b100101: opi_operation = KDY_ALU_SLL;
      6'b101000: opi_operation = KDY_ALU_SRL;
      6'b100000: opi_operation = KDY_ALU_SADDU;
      6'b100001: opi_operation = KDY_ALU_SADD;
      6'b100010: opi_operation = KDY_ALU_SSUBU;
      6'b100011: opi_operation = KDY_ALU_SSUB;
      6'b100111: opi_operation = KDY_ALU_SMUL;
      6'b101010: opi_operation = KDY_ALU_SSRL;
      6'b101011: opi_operation = KDY_ALU_SSRA;
      6'b101100: opi_operation = KDY_ALU_NSRL;
      6'b101101: opi_operation = KDY_ALU_NSRA;
      6'b101110: opi_operation = KDY_ALU_NCLIPU;
      6'b101111: opi_operation = KDY_ALU_NCLIP;
      6'b110101: opi_operation = KDY_ALU_WSLL;
      default: opi_operation = KDY_ALU_SRA;
    endcase
  endfunction

  // Integer OPIVV, OPIVX and OPIVI
  task automatic model_opi(input [5:0] f6, input [4:0] vd, input [4:0] vs1, input [4:0] vs2, input bit vm);
    case (f6)
      6'b000000: begin accept(GRP_INT, 1); shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW); end
      6'b000001, 6'b000010, 6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
        if (form_vi) reserve();
        else begin accept(GRP_INT, 1); shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW); end
      end
      6'b000011: begin
        if (form_vv) reserve();
        else begin accept(GRP_INT, 1); shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW); end
      end
      6'b001001, 6'b001010, 6'b001011: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
      end
      6'b001100: begin
        accept(GRP_PERM, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
        exp.forbid_vs1 = form_vv;
        exp.forbid_vs2 = 1'b1;
        exp.uimm = form_vi;
      end
      6'b001110: begin
        accept(GRP_PERM, 1);
        if (form_vv) begin
          // vrgatherei16 takes a 16-bit index group whose shape has no code
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          exp.vs1_free = 1'b1;
          exp.forbid_vs1 = 1'b1;
        end else begin
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          exp.uimm = form_vi;
        end
        exp.forbid_vs2 = 1'b1;
      end
      6'b001111: begin
        if (form_vv) reserve();
        else begin
          accept(GRP_PERM, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          exp.uimm = form_vi;
        end
      end
      6'b010000, 6'b010010: begin
        if (f6 == 6'b010010 && form_vi) reserve();
        else begin
          accept(GRP_INT, 1);
          shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
          need_vm(0, vm);
        end
      end
      6'b010001, 6'b010011: begin
        if (f6 == 6'b010011 && form_vi) reserve();
        else begin
          accept(GRP_INT, 1);
          shape(SHAPE_MASK, SHAPE_SEW, SHAPE_SEW);
        end
      end
      // vror and vrol, where both vi cells are vror.vi with a 6-bit amount
      6'b010100, 6'b010101: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
        exp.uimm = form_vi;
      end
      6'b010111: begin
        if (vm && vs2 != 5'd0) reserve();
        else begin
          accept(GRP_INT, 1);
          shape(SHAPE_SEW, SHAPE_SEW, vm ? SHAPE_NONE : SHAPE_SEW);
        end
      end
      6'b011000, 6'b011001, 6'b011100, 6'b011101: begin
        accept(GRP_INT, 1);
        shape(SHAPE_MASK, SHAPE_SEW, SHAPE_SEW);
      end
      6'b011010, 6'b011011: begin
        if (form_vi) reserve();
        else begin accept(GRP_INT, 1); shape(SHAPE_MASK, SHAPE_SEW, SHAPE_SEW); end
      end
      6'b011110, 6'b011111: begin
        if (form_vv) reserve();
        else begin accept(GRP_INT, 1); shape(SHAPE_MASK, SHAPE_SEW, SHAPE_SEW); end
      end
      6'b100000, 6'b100001: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
      end
      6'b100010, 6'b100011: begin
        if (form_vi) reserve();
        else begin accept(GRP_INT, 1); shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW); end
      end
      6'b100101, 6'b101000, 6'b101001: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
        exp.uimm = form_vi;
      end
      6'b101010, 6'b101011: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
        exp.uimm = form_vi;
      end
      6'b100111: begin
        if (form_vi) begin
          if (vs1 != 5'd0 && vs1 != 5'd1 && vs1 != 5'd3 && vs1 != 5'd7) reserve();
          else begin
            accept(GRP_PERM, 1);
            shape(SHAPE_WHOLE, SHAPE_NONE, SHAPE_WHOLE);
            exp.vd_aux = (vs1 == 5'd0) ? 2'd0 : (vs1 == 5'd1) ? 2'd1 : (vs1 == 5'd3) ? 2'd2 : 2'd3;
            exp.vs2_aux = exp.vd_aux;
            exp.uimm_free = 1'b1;
            need_vm(1, vm);
            // Leave misaligned register numbers to the group check
            if ((vd & vs1) != 5'd0 || (vs2 & vs1) != 5'd0) exp.bad_free = 1'b1;
          end
        end else begin
          accept(GRP_INT, 1);
          shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
        end
      end
      6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_WIDE);
        exp.uimm = form_vi;
      end
      6'b110000, 6'b110001: begin
        if (!form_vv) reserve();
        else begin
          accept(GRP_PERM, 1);
          shape(SHAPE_ELEM, SHAPE_ELEM, SHAPE_SEW);
          exp.wide = 1'b1;
        end
      end
      6'b110101: begin
        accept(GRP_INT, 1);
        shape(SHAPE_WIDE, SHAPE_SEW, SHAPE_SEW);
        exp.uimm = form_vi;
      end
      default: reserve();
    endcase
  endtask

  // Integer OPMVV and OPMVX
  task automatic model_opm(input [5:0] f6, input [4:0] vs1, input [4:0] vs2, input bit vm);
    case (f6)
      6'b000000, 6'b000001, 6'b000010, 6'b000011,
      6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
        if (!form_vv) reserve();
        else begin accept(GRP_PERM, 1); shape(SHAPE_ELEM, SHAPE_ELEM, SHAPE_SEW); end
      end
      6'b001000, 6'b001001, 6'b001010, 6'b001011: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
      end
      6'b001110: begin
        if (form_vv) reserve();
        else begin
          accept(GRP_PERM, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          exp.forbid_vs2 = 1'b1;
        end
      end
      6'b001111: begin
        if (form_vv) reserve();
        else begin accept(GRP_PERM, 1); shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW); end
      end
      6'b010000: begin
        if (form_vv) begin
          if (vs1 == 5'b00000) begin
            accept(GRP_PERM, 1);
            shape(SHAPE_NONE, SHAPE_NONE, SHAPE_ELEM);
            need_vm(1, vm);
          end else if (vs1 == 5'b10000 || vs1 == 5'b10001) begin
            accept(GRP_PERM, 1);
            shape(SHAPE_NONE, SHAPE_NONE, SHAPE_MASK);
          end else reserve();
        end else begin
          if (vs2 != 5'd0) reserve();
          else begin
            accept(GRP_PERM, 1);
            shape(SHAPE_ELEM, SHAPE_NONE, SHAPE_NONE);
            need_vm(1, vm);
          end
        end
      end
      6'b010010: begin
        // vbrev8, vrev8, vbrev, vclz, vctz and vcpop of Zvbb
        if (form_vv && (vs1 == 5'b01000 || vs1 == 5'b01001 || vs1 == 5'b01010 ||
                        vs1 == 5'b01100 || vs1 == 5'b01101 || vs1 == 5'b01110)) begin
          accept(GRP_INT, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          exp.op_care = 1'b1;
          case (vs1)
            5'b01000: exp.op = KDY_ALU_BREV8;
            5'b01001: exp.op = KDY_ALU_REV8;
            5'b01010: exp.op = KDY_ALU_BREV;
            5'b01100: exp.op = KDY_ALU_CLZ;
            5'b01101: exp.op = KDY_ALU_CTZ;
            default: exp.op = KDY_ALU_CPOP;
          endcase
        end else if (!form_vv || vs1[4:3] != 2'b00 || vs1[2:1] == 2'b00) reserve();
        else begin
          accept(GRP_INT, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_EXT);
          exp.vs2_aux = (vs1[2:1] == 2'b11) ? 2'd1 : (vs1[2:1] == 2'b10) ? 2'd2 : 2'd3;
          exp.op_care = 1'b1;
          case (vs1[2:0])
            3'b010: exp.op = KDY_ALU_ZEXT8;
            3'b011: exp.op = KDY_ALU_SEXT8;
            3'b100: exp.op = KDY_ALU_ZEXT4;
            3'b101: exp.op = KDY_ALU_SEXT4;
            3'b110: exp.op = KDY_ALU_ZEXT2;
            default: exp.op = KDY_ALU_SEXT2;
          endcase
        end
      end
      6'b010100: begin
        if (!form_vv) reserve();
        else if (vs1 == 5'b00001 || vs1 == 5'b00010 || vs1 == 5'b00011) begin
          accept(GRP_PERM, 1);
          shape(SHAPE_MASK, SHAPE_NONE, SHAPE_MASK);
          exp.forbid_vs2 = 1'b1;
          exp.forbid_v0 = !vm;
        end else if (vs1 == 5'b10000) begin
          accept(GRP_PERM, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_MASK);
          exp.forbid_vs2 = 1'b1;
        end else if (vs1 == 5'b10001 && vs2 == 5'd0) begin
          accept(GRP_PERM, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_NONE);
        end else reserve();
      end
      6'b010111: begin
        if (!form_vv) reserve();
        else begin
          accept(GRP_PERM, 1);
          shape(SHAPE_SEW, SHAPE_MASK, SHAPE_SEW);
          exp.forbid_vs1 = 1'b1;
          exp.forbid_vs2 = 1'b1;
          need_vm(1, vm);
        end
      end
      6'b011000, 6'b011001, 6'b011010, 6'b011011,
      6'b011100, 6'b011101, 6'b011110, 6'b011111: begin
        if (!form_vv) reserve();
        else begin
          accept(GRP_PERM, 1);
          shape(SHAPE_MASK, SHAPE_MASK, SHAPE_MASK);
          need_vm(1, vm);
        end
      end
      6'b100000, 6'b100001, 6'b100010, 6'b100011,
      6'b100100, 6'b100101, 6'b100110, 6'b100111,
      6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
        accept(GRP_INT, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
      end
      6'b110000, 6'b110001, 6'b110010, 6'b110011,
      6'b111000, 6'b111010, 6'b111011, 6'b111100, 6'b111101, 6'b111111: begin
        accept(GRP_INT, 1);
        shape(SHAPE_WIDE, SHAPE_SEW, SHAPE_SEW);
      end
      6'b110100, 6'b110101, 6'b110110, 6'b110111: begin
        accept(GRP_INT, 1);
        shape(SHAPE_WIDE, SHAPE_SEW, SHAPE_WIDE);
      end
      6'b111110: begin
        if (form_vv) reserve();
        else begin accept(GRP_INT, 1); shape(SHAPE_WIDE, SHAPE_SEW, SHAPE_SEW); end
      end
      default: reserve();
    endcase
  endtask

  // Floating-point OPFVV and OPFVF
  task automatic model_opf(input [5:0] f6, input [4:0] vs1, input [4:0] vs2, input bit vm);
    case (f6)
      6'b000000, 6'b000010, 6'b000100, 6'b000110,
      6'b001000, 6'b001001, 6'b001010, 6'b100000, 6'b100100,
      6'b101000, 6'b101001, 6'b101010, 6'b101011,
      6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        accept(GRP_FP, 1);
        shape(SHAPE_SEW, SHAPE_SEW, SHAPE_SEW);
        fp_op(FPOP_SEW);
      end
      6'b100001, 6'b100111: begin
        if (form_vv) reserve();
        else begin accept(GRP_FP, 1); shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW); fp_op(FPOP_SEW); end
      end
      6'b000001, 6'b000011, 6'b000101, 6'b000111: begin
        if (!form_vv) reserve();
        else begin accept(GRP_PERM, 1); shape(SHAPE_ELEM, SHAPE_ELEM, SHAPE_SEW); fp_op(FPOP_SEW); end
      end
      6'b001110, 6'b001111: begin
        if (form_vv) reserve();
        else begin
          accept(GRP_PERM, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          fp_op(FPOP_SEW);
          exp.forbid_vs2 = (f6 == 6'b001110);
        end
      end
      6'b010000: begin
        if (form_vv) begin
          if (vs1 != 5'd0) reserve();
          else begin
            accept(GRP_PERM, 1);
            shape(SHAPE_NONE, SHAPE_NONE, SHAPE_ELEM);
            fp_op(FPOP_SEW);
            need_vm(1, vm);
          end
        end else begin
          if (vs2 != 5'd0) reserve();
          else begin
            accept(GRP_PERM, 1);
            shape(SHAPE_ELEM, SHAPE_NONE, SHAPE_NONE);
            fp_op(FPOP_SEW);
            need_vm(1, vm);
          end
        end
      end
      6'b010010: begin
        if (!form_vv) reserve();
        else begin
          case (vs1)
            5'b00000, 5'b00001, 5'b00010, 5'b00011, 5'b00110, 5'b00111: begin
              accept(GRP_FP, 1);
              shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
              fp_op(FPOP_SEW);
            end
            5'b01000, 5'b01001, 5'b01110, 5'b01111: begin
              accept(GRP_FP, 1);
              shape(SHAPE_WIDE, SHAPE_NONE, SHAPE_SEW);
              fp_op(FPOP_SEW);
            end
            5'b01010, 5'b01011: begin
              accept(GRP_FP, 1);
              shape(SHAPE_WIDE, SHAPE_NONE, SHAPE_SEW);
              fp_op(FPOP_WIDE);
            end
            5'b01100: begin
              accept(GRP_FP, 1);
              shape(SHAPE_WIDE, SHAPE_NONE, SHAPE_SEW);
              fp_op(FPOP_BOTH);
            end
            5'b01101: begin
              accept(GRP_FP, 1);
              shape(SHAPE_WIDE, SHAPE_NONE, SHAPE_SEW);
              fp_op(FPOP_BF16);
            end
            5'b10000, 5'b10001, 5'b10110, 5'b10111: begin
              accept(GRP_FP, 1);
              shape(SHAPE_SEW, SHAPE_NONE, SHAPE_WIDE);
              fp_op(FPOP_WIDE);
            end
            5'b10010, 5'b10011: begin
              accept(GRP_FP, 1);
              shape(SHAPE_SEW, SHAPE_NONE, SHAPE_WIDE);
              fp_op(FPOP_SEW);
            end
            5'b10100, 5'b10101: begin
              accept(GRP_FP, 1);
              shape(SHAPE_SEW, SHAPE_NONE, SHAPE_WIDE);
              fp_op(FPOP_BOTH);
            end
            5'b11101: begin
              accept(GRP_FP, 1);
              shape(SHAPE_SEW, SHAPE_NONE, SHAPE_WIDE);
              fp_op(FPOP_BF16);
            end
            default: reserve();
          endcase
        end
      end
      6'b010011: begin
        if (!form_vv) reserve();
        else if (vs1 == 5'b00000 || vs1 == 5'b00100 || vs1 == 5'b00101 || vs1 == 5'b10000) begin
          accept(GRP_FP, 1);
          shape(SHAPE_SEW, SHAPE_NONE, SHAPE_SEW);
          fp_op(FPOP_SEW);
        end else reserve();
      end
      6'b010111: begin
        if (form_vv || (vm && vs2 != 5'd0)) reserve();
        else begin
          accept(GRP_FP, 1);
          shape(SHAPE_SEW, SHAPE_NONE, vm ? SHAPE_NONE : SHAPE_SEW);
          fp_op(FPOP_SEW);
        end
      end
      6'b011000, 6'b011001, 6'b011011, 6'b011100: begin
        accept(GRP_FP, 1);
        shape(SHAPE_MASK, SHAPE_SEW, SHAPE_SEW);
        fp_op(FPOP_SEW);
      end
      6'b011101, 6'b011111: begin
        if (form_vv) reserve();
        else begin accept(GRP_FP, 1); shape(SHAPE_MASK, SHAPE_NONE, SHAPE_SEW); fp_op(FPOP_SEW); end
      end
      6'b110000, 6'b110010, 6'b111000, 6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
        accept(GRP_FP, 1);
        shape(SHAPE_WIDE, SHAPE_SEW, SHAPE_SEW);
        fp_op(FPOP_BOTH);
      end
      6'b110100, 6'b110110: begin
        accept(GRP_FP, 1);
        shape(SHAPE_WIDE, SHAPE_SEW, SHAPE_WIDE);
        fp_op(FPOP_BOTH);
      end
      6'b110001, 6'b110011: begin
        if (!form_vv) reserve();
        else begin accept(GRP_PERM, 1); shape(SHAPE_ELEM, SHAPE_ELEM, SHAPE_SEW); exp.wide = 1'b1; fp_op(FPOP_BOTH); end
      end
      default: reserve();
    endcase
  endtask

  // Configuration instructions
  task automatic model_cfg(input [31:0] word);
    if (!word[31] || word[31:30] == 2'b11 || word[31:25] == 7'b1000000) begin
      accept(GRP_CFG, 1);
    end else reserve();
  endtask

  // Vector loads and stores
  task automatic model_mem(input [31:0] word);
    bit       store;
    bit       vm;
    bit [2:0] nf;
    bit [1:0] mop;
    bit [4:0] umop;
    bit [1:0] eew;
    bit       width_ok;

    store = (word[6:0] == KDY_OPC_STORE_FP);
    vm = word[25];
    nf = word[31:29];
    mop = word[27:26];
    umop = word[24:20];
    width_ok = 1'b1;
    case (word[14:12])
      3'b000: eew = 2'd0;
      3'b101: eew = 2'd1;
      3'b110: eew = 2'd2;
      3'b111: eew = 2'd3;
      default: begin eew = 2'd0; width_ok = 1'b0; end
    endcase

    // Reject scalar FP widths and mew
    if (!width_ok || word[28]) begin
      reserve();
      return;
    end

    exp.mem = 1'b1;
    exp.mem_st = store;
    exp.mem_eew = eew;
    exp.mem_nf = nf;
    exp.vs1_kind = SHAPE_NONE;
    exp.vs2_kind = SHAPE_NONE;

    // Decode the mode
    case (mop)
      KDY_MOP_UNIT: begin
        if (umop == KDY_LUMOP_UNIT || (!store && umop == KDY_LUMOP_FF)) begin
          accept(store ? GRP_STORE : GRP_LOAD, 1);
          exp.mem_mode = (umop == KDY_LUMOP_FF) ? KDY_MEM_FF : KDY_MEM_UNIT;
          exp.vd_kind = SHAPE_MEM;
          exp.segment = (nf != 3'd0);
        end else if (umop == KDY_LUMOP_WHOLE) begin
          if ((nf != 3'd0 && nf != 3'd1 && nf != 3'd3 && nf != 3'd7) || (store && eew != 2'd0)) begin
            reserve();
            return;
          end
          accept(store ? GRP_STORE : GRP_LOAD, 1);
          need_vm(1, vm);
          exp.mem_mode = KDY_MEM_WHOLE;
          exp.vd_kind = SHAPE_WHOLE;
          exp.vd_aux = (nf == 3'd0) ? 2'd0 : (nf == 3'd1) ? 2'd1 : (nf == 3'd3) ? 2'd2 : 2'd3;
          exp.vtype_dep = 1'b0;
          exp.whole = 1'b1;
          exp.whole_evl = ((nf + 9'd1) * 9'd32) >> eew;
          // Leave a misaligned register number to the group check
          if (word[11:7] % (nf + 1) != 0) exp.bad_free = 1'b1;
        end else if (umop == KDY_LUMOP_MASK) begin
          if (nf != 3'd0 || eew != 2'd0) begin
            reserve();
            return;
          end
          accept(store ? GRP_STORE : GRP_LOAD, 1);
          need_vm(1, vm);
          exp.mem_mode = KDY_MEM_MASK;
          // The mask operand is carried as one whole register, as the
          // microarchitecture document gives for vlm.v and vsm.v
          exp.vd_kind = SHAPE_WHOLE;
          exp.vd_aux = 2'd0;
        end else begin
          reserve();
          return;
        end
      end
      KDY_MOP_STRIDE: begin
        accept(store ? GRP_STORE : GRP_LOAD, 1);
        exp.mem_mode = KDY_MEM_STRIDE;
        exp.vd_kind = SHAPE_MEM;
        exp.segment = (nf != 3'd0);
      end
      default: begin
        accept(store ? GRP_STORE : GRP_LOAD, 1);
        exp.mem_mode = (mop == KDY_MOP_IDX_ORD) ? KDY_MEM_IDX_ORD : KDY_MEM_IDX_UNO;
        exp.vd_kind = SHAPE_SEW;
        exp.vs2_kind = SHAPE_MEM;
        exp.segment = (nf != 3'd0);
        exp.forbid_vs2 = !store && (nf != 3'd0);
      end
    endcase
    exp.v0_v = !vm;
  endtask

  // CSR accesses and sfence.vma
  task automatic model_system(input [31:0] word);
    bit [11:0] addr;
    bit [2:0]  f3;
    bit        read_only;

    addr = word[31:20];
    f3 = word[14:12];
    if (f3 == KDY_F3_PRIV) begin
      if (word[31:25] == KDY_F7_SFENCE_VMA && word[11:7] == 5'd0) accept(GRP_SFENCE, 1);
      else reserve();
      return;
    end
    if (f3 == 3'd4) begin
      reserve();
      return;
    end
    case (addr)
      KDY_CSR_VSTART, KDY_CSR_VXSAT, KDY_CSR_VXRM, KDY_CSR_VCSR, KDY_CSR_KDYPF: read_only = 1'b0;
      KDY_CSR_VL, KDY_CSR_VTYPE, KDY_CSR_VLENB: read_only = 1'b1;
      default: begin
        reserve();
        return;
      end
    endcase
    accept(GRP_CSR, 1);
    exp.csr_write = (f3[1:0] == 2'b01) || (word[19:15] != 5'd0);
    if (read_only && exp.csr_write) exp.bad = 1'b1;
  endtask

  // AES operation of a Zvkned word
  function automatic [6:0] aes_operation(input [31:0] word);
    case (word[31:26])
      6'b100010: aes_operation = KDY_ALU_AESKF1;
      6'b101010: aes_operation = KDY_ALU_AESKF2;
      default:
        case (word[19:15])
          5'b00000: aes_operation = KDY_ALU_AESDM;
          5'b00001: aes_operation = KDY_ALU_AESDF;
          5'b00010: aes_operation = KDY_ALU_AESEM;
          5'b00011: aes_operation = KDY_ALU_AESEF;
          default:  aes_operation = KDY_ALU_AESZ;
        endcase
    endcase
  endfunction

  // Zvkned words that read the old destination as AES state (all but vaeskf1)
  function automatic bit aes_state_of(input [31:0] word);
    return (word[6:0] == KDY_OPC_OP_VE) && (word[31:26] != 6'b100010);
  endfunction

  // Zvkned on OP-VE: funct3 OPMVV, vm set, and the cells of the AES table
  task automatic model_ope(input [31:0] word);
    bit [5:0] f6;
    bit [4:0] sel;
    bit       vs_form;
    bit       listed;

    f6 = word[31:26];
    sel = word[19:15];
    vs_form = (f6 == 6'b101001);
    listed = (f6 == 6'b100010) || (f6 == 6'b101010) || (f6 == 6'b101000 && sel <= 5'd3) ||
           (vs_form && (sel <= 5'd3 || sel == 5'd7));
    if (word[14:12] != KDY_F3_OPMVV || !listed) begin
      reserve();
      return;
    end
    form_vv = 1'b0;
    form_vi = (f6 == 6'b100010) || (f6 == 6'b101010);
    accept(GRP_INT, 1);
    shape(SHAPE_SEW, SHAPE_NONE, vs_form ? SHAPE_ELEM : SHAPE_SEW);
    exp.forbid_vs2 = vs_form;
    need_vm(1, word[25]);
    exp.opv = 1'b1;
    exp.opsrc = form_vi ? KDY_OPSRC_VI : vs_form ? KDY_OPSRC_VX : KDY_OPSRC_VV;
    exp.uimm = form_vi;
    exp.op_care = 1'b1;
    exp.op = aes_operation(word);
  endtask

  // Expected legality of a Zvkned word under a legal vtype: SEW 32, vm set, vd
  // aligned, and vs2 aligned (.vv and key schedule) or outside the vd group (.vs)
  function automatic bit aes_illegal_of(input [31:0] word, input [1:0] sew, input [2:0] lmul);
    int regs;
    int vd;
    int vs2;

    regs = lmul[2] ? 1 : (1 << lmul);
    vd = word[11:7];
    vs2 = word[24:20];
    if (sew != 2'd2 || !word[25]) return 1'b1;
    if (vd % regs != 0) return 1'b1;
    if (word[31:26] == 6'b101001) return (vs2 >= vd) && (vs2 < vd + regs);
    return (vs2 % regs) != 0;
  endfunction

  // Build the reference for one word
  task automatic model(input [31:0] word);
    bit [5:0] f6;
    bit [2:0] f3;
    bit       vm;

    exp = '0;
    exp.bad = 1'b1;
    f6 = word[31:26];
    f3 = word[14:12];
    vm = word[25];
    form_vv = 1'b0;
    form_vi = 1'b0;
    case (word[6:0])
      KDY_OPC_OP_V: begin
        if (f3 == KDY_F3_OPCFG) begin
          model_cfg(word);
          return;
        end
        form_vv = (f3 == KDY_F3_OPIVV) || (f3 == KDY_F3_OPMVV) || (f3 == KDY_F3_OPFVV);
        form_vi = (f3 == KDY_F3_OPIVI);
        exp.opv = 1'b1;
        exp.opsrc = form_vv ? KDY_OPSRC_VV : form_vi ? KDY_OPSRC_VI : KDY_OPSRC_VX;
        case (f3)
          KDY_F3_OPIVV, KDY_F3_OPIVX, KDY_F3_OPIVI: begin
            model_opi(f6, word[11:7], word[19:15], word[24:20], vm);
            // The operation field serves the integer pipe only
            exp.op_care = exp.built && (exp.group != GRP_PERM);
            exp.op = opi_operation(f6, vm);
          end
          KDY_F3_OPMVV, KDY_F3_OPMVX: model_opm(f6, word[19:15], word[24:20], vm);
          default: model_opf(f6, word[19:15], word[24:20], vm);
        endcase
        exp.v0_v = !vm;

      end
      KDY_OPC_OP_VE: model_ope(word);
      KDY_OPC_LOAD_FP, KDY_OPC_STORE_FP: model_mem(word);
      KDY_OPC_SYSTEM: model_system(word);
      default: reserve();
    endcase
  endtask

  // Expected pipe of a reference group
  function automatic [2:0] pipe_of(input [3:0] group);
    case (group)
      GRP_INT: pipe_of = KDY_PIPE_ALU;
      GRP_FP: pipe_of = KDY_PIPE_FPU;
      GRP_PERM: pipe_of = KDY_PIPE_PRM;
      GRP_LOAD: pipe_of = KDY_PIPE_LDU;
      GRP_STORE: pipe_of = KDY_PIPE_STU;
      default: pipe_of = KDY_PIPE_NONE;
    endcase
  endfunction

  // Destination shapes that a mask source must not overlap
  function automatic bit vd_ordinary(input [2:0] kind);
    vd_ordinary = (kind != SHAPE_NONE) && (kind != SHAPE_MASK) && (kind != SHAPE_ELEM);
  endfunction

  // Multiply-add forms, whose destination is also read
  function automatic bit mul_add_of(input [31:0] word);
    bit [5:0] f6;
    bit [2:0] f3;

    f6 = word[31:26];
    f3 = word[14:12];
    mul_add_of = 1'b0;
    if (word[6:0] != KDY_OPC_OP_V) return 0;
    if (f3 == KDY_F3_OPMVV || f3 == KDY_F3_OPMVX)
      mul_add_of = (f6 == 6'b101001) || (f6 == 6'b101011) || (f6 == 6'b101101) ||
                   (f6 == 6'b101111) || (f6[5:2] == 4'b1111);
    if (f3 == KDY_F3_OPFVV || f3 == KDY_F3_OPFVF)
      mul_add_of = (f6[5:3] == 3'b101) || (f6[5:2] == 4'b1111);
  endfunction

  // Registers in a group of EMUL 2^emul_log
  function automatic int regs_of(input int emul_log);
    regs_of = (emul_log <= 0) ? 1 : (1 << emul_log);
  endfunction

  // Group that one operand occupies under the current vtype
  function automatic source_t group_of(input [2:0] kind, input [1:0] aux, input [4:0] base,
                                       input int mem_bits);
    int sew_bits;
    int lmul_log;

    sew_bits = 8 << vt_sew;
    lmul_log = vt_lmul[2] ? int'(vt_lmul) - 8 : int'(vt_lmul);
    group_of = '0;
    group_of.used = 1'b1;
    group_of.base = base;
    case (kind)
      SHAPE_SEW: begin
        group_of.eew = sew_bits;
        group_of.regs = regs_of(lmul_log);
      end
      SHAPE_WIDE: begin
        group_of.eew = 2 * sew_bits;
        group_of.regs = regs_of(lmul_log + 1);
      end
      SHAPE_MASK: begin
        group_of.eew = 1;
        group_of.regs = 1;
      end
      SHAPE_ELEM: begin
        // The scalar operand of a widening reduction is 2*SEW wide
        group_of.eew = exp.wide ? 2 * sew_bits : sew_bits;
        group_of.regs = 1;
      end
      SHAPE_EXT: begin
        group_of.eew = sew_bits >> aux;
        group_of.regs = regs_of(lmul_log - aux);
      end
      SHAPE_MEM: begin
        group_of.eew = mem_bits;
        group_of.regs = regs_of(lmul_log + $clog2(mem_bits) - 3 - vt_sew);
      end
      SHAPE_WHOLE: begin
        group_of.eew = 8;
        group_of.regs = 1 << aux;
      end
      default: group_of.used = 1'b0;
    endcase
  endfunction

  // Whether the instruction reads one register at two EEWs. Sources are vs1,
  // vs2, the store data or multiply-add addend in vd, and v0 as a mask of EEW 1.
  function automatic bit eew_clash_of(input [31:0] word);
    source_t source[4];
    bit store;

    store = (word[6:0] == KDY_OPC_STORE_FP);
    if (exp.vs1_free) source[0] = group_of(SHAPE_MEM, 2'd0, word[19:15], 16);
    else source[0] = group_of(exp.vs1_kind, 2'd0, word[19:15], 0);
    source[1] = group_of(exp.vs2_kind, exp.vs2_aux, word[24:20], 8 << exp.mem_eew);
    source[2] = '0;
    if (store || mul_add_of(word) || aes_state_of(word)) begin
      source[2] = group_of(exp.vd_kind, exp.vd_aux, word[11:7], 8 << exp.mem_eew);
      if (exp.segment) source[2].regs = source[2].regs * (int'(word[31:29]) + 1);
    end
    source[3] = '{used: exp.v0_v, base: 0, regs: 1, eew: 1};

    eew_clash_of = 1'b0;
    for (int first = 0; first < 4; first++)
      for (int second = first + 1; second < 4; second++)
        if (source[first].used && source[second].used &&
            source[first].base < source[second].base + source[second].regs &&
            source[second].base < source[first].base + source[first].regs &&
            source[first].eew != source[second].eew)
          eew_clash_of = 1'b1;
  endfunction

  // Record one field comparison
  task automatic check_field(input string name, input [8:0] seen, input [8:0] want);
    checks++;
    group_checks++;
    if (seen !== want) begin
      string key;
      errors++;

      // Print the first word of each field and encoding group only
      key = $sformatf("%s %h %h %h", name, insn[6:0], insn[14:12], insn[31:26]);
      if (!reported.exists(key)) begin
        reported[key] = 1'b1;
        $display("MISMATCH insn %08h field %s expected %0d seen %0d", insn, name, want, seen);
        if (reported.num() >= MAX_ERRORS) $fatal(1, "FAIL after %0d distinct mismatches", reported.num());
      end
    end
  endtask

  // Name the scalar-result instructions: vmv.x.s, vcpop.m, vfirst.m and vfmv.f.s
  function automatic bit scalar_res_of(input [31:0] word);
    return (word[6:0] == KDY_OPC_OP_V) && (word[31:26] == 6'b010000) &&
           ((word[14:12] == 3'b010) || (word[14:12] == 3'b001));
  endfunction

  // Name the FP reductions: vfred(u,o)sum, vfredmin, vfredmax and vfwred(u,o)sum
  function automatic bit fp_red_of(input [31:0] word);
    if (word[6:0] != KDY_OPC_OP_V || word[14:12] != 3'b001) return 1'b0;
    case (word[31:26])
      6'b000001, 6'b000011, 6'b000101, 6'b000111, 6'b110001, 6'b110011: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Name the whole-register moves, vmv<nr>r.v
  function automatic bit whole_move_of(input [31:0] word);
    return (word[6:0] == KDY_OPC_OP_V) && (word[14:12] == 3'b011) && (word[31:26] == 6'b100111);
  endfunction

  // Name the late responses: every OPF instruction, the scalar results, and the
  // fixed-point instructions that can set vxsat
  function automatic bit late_of(input [31:0] word);
    bit opi = (word[14:12] == 3'b000) || (word[14:12] == 3'b011) || (word[14:12] == 3'b100);
    bit opf = (word[14:12] == 3'b001) || (word[14:12] == 3'b101);
    bit sat;
    if (word[6:0] != KDY_OPC_OP_V) return 1'b0;
    case (word[31:26])
      6'b100000, 6'b100001, 6'b100010, 6'b100011, 6'b101110, 6'b101111: sat = opi;
      6'b100111: sat = opi && (word[14:12] != 3'b011);
      default: sat = 1'b0;
    endcase
    return opf || sat || scalar_res_of(word);
  endfunction

  // Apply one word and compare every output that applies
  task automatic apply(input [31:0] word);
    insn = word;
    model(word);

    // Draw a legal vtype unless a directed case holds one
    if (!hold_vtype) begin
      do vt_lmul = $urandom; while (vt_lmul == 3'b100);
      vt_sew = $urandom;
      if (vt_lmul == 3'b101) vt_sew = 2'd0;
      if (vt_lmul == 3'b110 && vt_sew > 2'd1) vt_sew = 2'd1;
      if (vt_lmul == 3'b111 && vt_sew == 2'd3) vt_sew = 2'd2;
    end
    #1;

    if (!exp.bad_free) check_field("fixed_bad", fixed_bad, exp.bad);
    if (!exp.known || exp.bad) return;

    // Class and pipe
    check_field("built", built, exp.built);
    check_field("pipe", pipe, pipe_of(exp.group));
    check_field("cfg", cfg, exp.group == GRP_CFG);
    check_field("csr", csr, exp.group == GRP_CSR);
    check_field("sfence", sfence, exp.group == GRP_SFENCE);
    check_field("segment", segment, exp.segment);
    check_field("vtype_dep", vtype_dep, exp.vtype_dep);
    check_field("fp_red", fp_red, fp_red_of(word));
    check_field("scalar_res", scalar_res, scalar_res_of(word));
    check_field("late", late, late_of(word));
    check_field("whole_move", whole_move, whole_move_of(word));
    check_field("aes", aes, word[6:0] == KDY_OPC_OP_VE);

    // Operand shapes
    check_field("vd_kind", vd_kind, exp.vd_kind);
    check_field("vd_dst", vd_dst, exp.vd_dst);
    if (!exp.vs1_free) check_field("vs1_kind", vs1_kind, exp.vs1_kind);
    check_field("vs2_kind", vs2_kind, exp.vs2_kind);
    if (exp.vd_kind == SHAPE_EXT || exp.vd_kind == SHAPE_WHOLE) check_field("vd_aux", vd_aux, exp.vd_aux);
    if (exp.vs2_kind == SHAPE_EXT || exp.vs2_kind == SHAPE_WHOLE) check_field("vs2_aux", vs2_aux, exp.vs2_aux);
    check_field("wide", wide, exp.wide);
    check_field("fp", fp, exp.fp);
    if (exp.fp) check_field("fp_width", fp_width, exp.fp_width);

    // Overlap rules and mask use
    if (exp.vs1_kind != SHAPE_NONE || exp.vs1_free) check_field("forbid_vs1", forbid_vs1, exp.forbid_vs1);
    if (exp.vs2_kind != SHAPE_NONE) check_field("forbid_vs2", forbid_vs2, exp.forbid_vs2);
    check_field("v0_v", v0_v, exp.v0_v);
    if (exp.v0_v) begin
      check_field("forbid_v0", forbid_v0, exp.forbid_v0);
      check_field("v0_overlap", forbid_v0 || vd_ordinary(vd_kind), exp.forbid_v0 || vd_ordinary(exp.vd_kind));
    end

    // Operand form
    if (exp.opv) begin
      check_field("opsrc", opsrc, exp.opsrc);
      if (form_vi && !exp.uimm_free) check_field("uimm", uimm, exp.uimm);
      if (exp.op_care) check_field("op", op, exp.op);
    end

    // Memory fields
    if (exp.mem) begin
      check_field("mem_eew", mem_eew, exp.mem_eew);
      check_field("mem_mode", mem_mode, exp.mem_mode);
      check_field("mem_nf", mem_nf, exp.mem_nf);
      check_field("mem_st", mem_st, exp.mem_st);
      if (exp.whole) check_field("whole_evl", whole_evl, exp.whole_evl);
    end

    if (exp.group == GRP_CSR) check_field("csr_write", csr_write, exp.csr_write);

    // Two-EEW source rule, which no other rule can excuse
    if (exp.opv) check_field("vd_acc", vd_acc, mul_add_of(word) || aes_state_of(word));
    if (word[6:0] == KDY_OPC_OP_VE) check_field("vd_src", vd_src, aes_state_of(word));
    if (exp.built && eew_clash_of(word)) begin
      eew_cases++;
      check_field("eew_rule", illegal, 1'b1);
    end
  endtask

  // How a queued case is judged after the field checks, and the two group markers
  localparam [2:0] JUDGE_FIELDS = 3'd0;
  localparam [2:0] JUDGE_EEW = 3'd1;
  localparam [2:0] JUDGE_LEGAL = 3'd2;
  localparam [2:0] JUDGE_FP_RULE = 3'd3;
  localparam [2:0] GROUP_START = 3'd4;
  localparam [2:0] GROUP_END = 3'd5;

  // One queued case, which keeps its own vtype and frm when held
  typedef struct packed {
    bit [31:0] word;
    bit [2:0]  judge;
    bit        hold;
    bit [1:0]  sew;
    bit [2:0]  lmul;
    bit [2:0]  rounding;
    bit        want_illegal;
  } case_t;

  // Every case is queued first and then applied from one place. The Verilator
  // build expands each call of apply in full, and one call per case made it
  // larger than the harness. A group marker carries its title.
  case_t pending[$];
  string pending_name[$];
  int    group_cases;

  // Queue one case
  function automatic void push_case(input string name, input [31:0] word, input [2:0] judge,
                                    input bit hold, input [1:0] sew, input [2:0] lmul,
                                    input [2:0] rounding, input bit want_illegal);
    case_t one;
    one.word = word;
    one.judge = judge;
    one.hold = hold;
    one.sew = sew;
    one.lmul = lmul;
    one.rounding = rounding;
    one.want_illegal = want_illegal;
    pending.push_back(one);
    pending_name.push_back(name);
  endfunction

  // Queue one word of a sweep, at a random legal vtype
  function automatic void add_word(input [31:0] word);
    push_case("", word, JUDGE_FIELDS, 1'b0, 2'd0, LMUL_1, 3'd0, 1'b0);
  endfunction

  // Queue a hand-written case whose only possible fault is the two-EEW rule
  function automatic void add_case(input string name, input [31:0] word, input [1:0] sew,
                                   input [2:0] lmul, input bit want_illegal);
    push_case(name, word, JUDGE_EEW, 1'b1, sew, lmul, 3'd0, want_illegal);
  endfunction

  // Queue one word's legality check at a held vtype and frm
  function automatic void legality(input string name, input [31:0] word, input [1:0] sew,
                                   input [2:0] lmul, input [2:0] rounding, input bit want_illegal);
    push_case(name, word, JUDGE_LEGAL, 1'b1, sew, lmul, rounding, want_illegal);
  endfunction

  // Queue one word of the FP sweep, whose expected legality follows from the reference
  function automatic void fp_sweep_case(input [31:0] word, input [1:0] sew, input [2:0] lmul,
                                        input [2:0] rounding);
    push_case("FP sweep", word, JUDGE_FP_RULE, 1'b1, sew, lmul, rounding, 1'b0);
  endfunction

  // SEWs at which an FP encoding is legal, from Zvfh and Zvfbfmin: the
  // bfloat16 conversions at 16 only, the six integer conversions of 8-bit
  // elements at 8 to 32, widening and narrowing at 16 and 32, others at 16 to 64
  function automatic bit fp_sew_legal(input [31:0] word, input [1:0] sew);
    bit unary0;
    bit [4:0] sel;
    unary0 = (word[14:12] == KDY_F3_OPFVV) && (word[31:26] == 6'b010010);
    sel = word[19:15];
    if (unary0 && (sel == 5'b01101 || sel == 5'b11101)) return sew == 2'd1;
    if (unary0 && (sel == 5'b01010 || sel == 5'b01011 || sel == 5'b10000 || sel == 5'b10001 ||
                   sel == 5'b10110 || sel == 5'b10111))
      return sew != 2'd3;
    if ((unary0 && sel[4:3] != 2'b00) || word[31:30] == 2'b11) return sew == 2'd1 || sew == 2'd2;
    return sew != 2'd0;
  endfunction

  // Apply one queued case and judge it
  task automatic run_case(input case_t one, input string name);
    bit want;

    hold_vtype = one.hold;
    vt_sew = one.sew;
    vt_lmul = one.lmul;
    frm = one.rounding;
    apply(one.word);
    hold_vtype = 1'b0;
    frm = 3'd0;

    // Two-EEW case, checked against the testbench rule as well
    if (one.judge == JUDGE_EEW) begin
      checks += 2;
      group_checks += 2;
      if (exp.known && !exp.bad && eew_clash_of(one.word) != one.want_illegal) begin
        errors++;
        $display("MISMATCH %s: testbench rule gives %0d, case states %0d", name, !one.want_illegal,
                 one.want_illegal);
      end
      if (illegal !== one.want_illegal) begin
        errors++;
        $display("MISMATCH %s insn %08h e%0d vlmul %b expected illegal %0d seen %0d", name,
                 one.word, 8 << one.sew, one.lmul, one.want_illegal, illegal);
      end
    end

    // Check legality at the held vtype. The FP sweep judges recognized encodings only,
    // by the FP SEWs, frm and the EMUL of 16 that a wide operand takes at LMUL 8.
    if (one.judge == JUDGE_LEGAL || (one.judge == JUDGE_FP_RULE && exp.known && !exp.bad)) begin
      want = one.want_illegal;
      if (one.judge == JUDGE_FP_RULE)
        want = !fp_sew_legal(one.word, one.sew) || (one.rounding > 3'd4) ||
               ((exp.vd_kind == SHAPE_WIDE || exp.vs2_kind == SHAPE_WIDE) && one.lmul == LMUL_8);
      checks++;
      group_checks++;
      if (illegal !== want) begin
        errors++;
        $display("MISMATCH %s insn %08h e%0d vlmul %b frm %0d expected illegal %0d seen %0d", name,
                 one.word, 8 << one.sew, one.lmul, one.rounding, want, illegal);
      end
    end
  endtask

  // Open a group with its title
  function automatic void open_group(input string title);
    push_case(title, 32'd0, GROUP_START, 1'b0, 2'd0, LMUL_1, 3'd0, 1'b0);
  endfunction

  // Close a group, whose report gives its name
  function automatic void close_group(input string name);
    push_case(name, 32'd0, GROUP_END, 1'b0, 2'd0, LMUL_1, 3'd0, 1'b0);
  endfunction

  // Apply every queued case and report each group as it ends
  task automatic run_cases();
    foreach (pending[index]) begin
      if (pending[index].judge == GROUP_START) begin
        $display("%s", pending_name[index]);
        group_cases = 0;
        group_checks = 0;
      end else if (pending[index].judge == GROUP_END) begin
        $display("  %s: %0d cases, %0d checks", pending_name[index], group_cases, group_checks);
      end else begin
        run_case(pending[index], pending_name[index]);
        group_cases++;
      end
    end
    pending.delete();
    pending_name.delete();
  endtask

  // Build an OP-V word
  function automatic [31:0] opv_word(input [5:0] f6, input bit vm, input [4:0] vs2, input [4:0] vs1,
                                     input [2:0] f3, input [4:0] vd);
    opv_word = {f6, vm, vs2, vs1, f3, vd, KDY_OPC_OP_V};
  endfunction

  // Build a load or store word with rs1 = a0
  function automatic [31:0] mem_word(input bit store, input [2:0] nf, input [1:0] mop, input bit vm,
                                     input [4:0] vs2, input [2:0] width, input [4:0] vd);
    mem_word = {nf, 1'b0, mop, vm, vs2, 5'd10, width, vd, store ? KDY_OPC_STORE_FP : KDY_OPC_LOAD_FP};
  endfunction

  initial begin
    bit [31:0] word;
    bit [4:0]  vd;
    bit [5:0]  f6;
    bit [2:0]  f3;
    bit        vm;
    bit        form;
    bit        high;
    bit [4:0]  sel;
    bit [4:0]  vs1;
    bit [4:0]  vs2;
    bit [4:0]  reg_num;
    bit [4:0]  umop;
    bit [4:0]  rs1;
    bit [1:0]  sew;
    bit [2:0]  lmul;
    bit [2:0]  nf;
    bit [2:0]  width;
    bit [1:0]  mop;
    bit        mew;
    bit        store;
    bit [3:0]  csr_sel;
    checks = 0;
    errors = 0;
    group_checks = 0;
    eew_cases = 0;
    hold_vtype = 1'b0;
    frm = 3'd0;
    insn = '0;

    // Follow most illegal cases with a legal twin that moves the shared register away
    open_group("Applying the two-EEW cases");
    add_case("vwadd.wv vs1 in vs2", opv_word(6'b110101, 1, 5'd2, 5'd3, KDY_F3_OPMVV, 5'd4), 2'd1,
             LMUL_1, 1);
    add_case("vwadd.wv apart", opv_word(6'b110101, 1, 5'd2, 5'd6, KDY_F3_OPMVV, 5'd4), 2'd1, LMUL_1,
             0);
    add_case("vwadd.wv vs1 = vs2", opv_word(6'b110101, 1, 5'd2, 5'd2, KDY_F3_OPMVV, 5'd4), 2'd0,
             LMUL_1, 1);
    add_case("vfwadd.wv vs1 in vs2", opv_word(6'b110100, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd4), 2'd2,
             LMUL_1, 1);
    add_case("vnsrl.wv vs1 in vs2", opv_word(6'b101100, 1, 5'd2, 5'd3, KDY_F3_OPIVV, 5'd8), 2'd1,
             LMUL_1, 1);
    add_case("vnsrl.wv apart", opv_word(6'b101100, 1, 5'd2, 5'd6, KDY_F3_OPIVV, 5'd8), 2'd1, LMUL_1,
             0);
    add_case("vadd.vv vs2 = v0 masked", opv_word(6'b000000, 0, 5'd0, 5'd2, KDY_F3_OPIVV, 5'd1), 2'd0,
             LMUL_1, 1);
    add_case("vadd.vv vs1 = v0 masked", opv_word(6'b000000, 0, 5'd3, 5'd0, KDY_F3_OPIVV, 5'd1), 2'd2,
             LMUL_1, 1);
    add_case("vadd.vv masked apart", opv_word(6'b000000, 0, 5'd3, 5'd2, KDY_F3_OPIVV, 5'd1), 2'd0,
             LMUL_1, 0);
    add_case("vadd.vv vs2 = v0 unmasked", opv_word(6'b000000, 1, 5'd0, 5'd2, KDY_F3_OPIVV, 5'd1),
             2'd0, LMUL_1, 0);
    add_case("vadd.vv vs1 = vs2", opv_word(6'b000000, 1, 5'd2, 5'd2, KDY_F3_OPIVV, 5'd1), 2'd0,
             LMUL_1, 0);
    add_case("vzext.vf2 vs2 = v0 masked", opv_word(6'b010010, 0, 5'd0, 5'b00110, KDY_F3_OPMVV, 5'd2),
             2'd1, LMUL_1, 1);
    add_case("vzext.vf2 masked apart", opv_word(6'b010010, 0, 5'd3, 5'b00110, KDY_F3_OPMVV, 5'd2),
             2'd1, LMUL_1, 0);
    add_case("vwmacc.vv vs1 in vd", opv_word(6'b111101, 1, 5'd8, 5'd5, KDY_F3_OPMVV, 5'd4), 2'd1,
             LMUL_1, 1);
    add_case("vwmacc.vv vs2 in vd", opv_word(6'b111101, 1, 5'd5, 5'd9, KDY_F3_OPMVV, 5'd4), 2'd1,
             LMUL_1, 1);
    add_case("vwmacc.vv apart", opv_word(6'b111101, 1, 5'd8, 5'd6, KDY_F3_OPMVV, 5'd4), 2'd1, LMUL_1,
             0);
    add_case("vwmacc.vx vs2 in vd", opv_word(6'b111101, 1, 5'd5, 5'd1, KDY_F3_OPMVX, 5'd4), 2'd1,
             LMUL_1, 1);
    add_case("vwmaccus.vx vs2 in vd", opv_word(6'b111110, 1, 5'd6, 5'd1, KDY_F3_OPMVX, 5'd4), 2'd0,
             LMUL_2, 1);
    add_case("vwmaccus.vx apart", opv_word(6'b111110, 1, 5'd8, 5'd1, KDY_F3_OPMVX, 5'd4), 2'd0,
             LMUL_2, 0);
    add_case("vmacc.vv all one register", opv_word(6'b101101, 1, 5'd1, 5'd1, KDY_F3_OPMVV, 5'd1),
             2'd2, LMUL_1, 0);
    add_case("vfwmacc.vv vs1 in vd", opv_word(6'b111100, 1, 5'd8, 5'd5, KDY_F3_OPFVV, 5'd4), 2'd2,
             LMUL_1, 1);
    add_case("vfwmacc.vf vs2 in vd", opv_word(6'b111100, 1, 5'd5, 5'd1, KDY_F3_OPFVF, 5'd4), 2'd2,
             LMUL_1, 1);
    add_case("vfwmacc.vv apart", opv_word(6'b111100, 1, 5'd8, 5'd6, KDY_F3_OPFVV, 5'd4), 2'd2,
             LMUL_1, 0);
    add_case("vfmacc.vv all one register", opv_word(6'b101100, 1, 5'd2, 5'd2, KDY_F3_OPFVV, 5'd2),
             2'd3, LMUL_1, 0);
    add_case("vcompress.vm vs1 in vs2", opv_word(6'b010111, 1, 5'd2, 5'd3, KDY_F3_OPMVV, 5'd8), 2'd0,
             LMUL_2, 1);
    add_case("vcompress.vm apart", opv_word(6'b010111, 1, 5'd2, 5'd4, KDY_F3_OPMVV, 5'd8), 2'd0,
             LMUL_2, 0);
    add_case("vrgatherei16 e8 shared", opv_word(6'b001110, 1, 5'd4, 5'd4, KDY_F3_OPIVV, 5'd8), 2'd0,
             LMUL_2, 1);
    add_case("vrgatherei16 e16 shared", opv_word(6'b001110, 1, 5'd4, 5'd4, KDY_F3_OPIVV, 5'd8), 2'd1,
             LMUL_2, 0);
    add_case("vrgatherei16 e32 vs1 in vs2", opv_word(6'b001110, 1, 5'd4, 5'd5, KDY_F3_OPIVV, 5'd8),
             2'd2, LMUL_2, 1);
    add_case("vrgatherei16 e32 apart", opv_word(6'b001110, 1, 5'd4, 5'd6, KDY_F3_OPIVV, 5'd8), 2'd2,
             LMUL_2, 0);
    add_case("vwredsum.vs vs1 = vs2", opv_word(6'b110001, 1, 5'd2, 5'd2, KDY_F3_OPIVV, 5'd1), 2'd1,
             LMUL_1, 1);
    add_case("vwredsum.vs apart", opv_word(6'b110001, 1, 5'd2, 5'd3, KDY_F3_OPIVV, 5'd1), 2'd1,
             LMUL_1, 0);
    add_case("vfwredusum.vs vs1 in vs2", opv_word(6'b110001, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd1),
             2'd2, LMUL_2, 1);
    add_case("vredsum.vs vs1 in vs2", opv_word(6'b000000, 1, 5'd2, 5'd3, KDY_F3_OPMVV, 5'd1), 2'd2,
             LMUL_2, 0);
    add_case("vmadc.vvm vs2 = v0", opv_word(6'b010001, 0, 5'd0, 5'd2, KDY_F3_OPIVV, 5'd1), 2'd0,
             LMUL_1, 1);
    add_case("vmadc.vvm apart", opv_word(6'b010001, 0, 5'd3, 5'd2, KDY_F3_OPIVV, 5'd1), 2'd0, LMUL_1,
             0);
    add_case("vadc.vim vs2 = v0", opv_word(6'b010000, 0, 5'd0, 5'd5, KDY_F3_OPIVI, 5'd2), 2'd3,
             LMUL_1, 1);
    add_case("vmerge.vvm vs1 = v0", opv_word(6'b010111, 0, 5'd2, 5'd0, KDY_F3_OPIVV, 5'd1), 2'd1,
             LMUL_1, 1);
    add_case("vfmerge.vfm vs2 = v0", opv_word(6'b010111, 0, 5'd0, 5'd1, KDY_F3_OPFVF, 5'd2), 2'd2,
             LMUL_1, 1);
    add_case("vmseq.vv vs2 = v0 masked", opv_word(6'b011000, 0, 5'd0, 5'd2, KDY_F3_OPIVV, 5'd1),
             2'd0, LMUL_1, 1);
    add_case("vmsbf.m vs2 = v0 masked", opv_word(6'b010100, 0, 5'd0, 5'b00001, KDY_F3_OPMVV, 5'd2),
             2'd0, LMUL_1, 0);
    add_case("viota.m vs2 = v0 masked", opv_word(6'b010100, 0, 5'd0, 5'b10000, KDY_F3_OPMVV, 5'd2),
             2'd0, LMUL_1, 0);
    add_case("vcpop.m vs2 = v0 masked", opv_word(6'b010000, 0, 5'd0, 5'b10000, KDY_F3_OPMVV, 5'd1),
             2'd0, LMUL_1, 0);
    add_case("vmand.mm v0 twice", opv_word(6'b011001, 1, 5'd0, 5'd0, KDY_F3_OPMVV, 5'd1), 2'd0,
             LMUL_1, 0);
    add_case("vse32.v v0 masked", mem_word(1, 3'd0, KDY_MOP_UNIT, 0, KDY_LUMOP_UNIT, KDY_W_E32, 5'd0),
             2'd2, LMUL_1, 1);
    add_case("vse32.v masked apart", mem_word(1, 3'd0, KDY_MOP_UNIT, 0, KDY_LUMOP_UNIT, KDY_W_E32,
                                               5'd8), 2'd2, LMUL_1, 0);
    add_case("vsse8.v v0 masked", mem_word(1, 3'd0, KDY_MOP_STRIDE, 0, 5'd11, KDY_W_E8, 5'd0), 2'd0,
             LMUL_1, 1);
    add_case("vsseg2e8.v v0 masked", mem_word(1, 3'd1, KDY_MOP_UNIT, 0, KDY_LUMOP_UNIT, KDY_W_E8,
                                              5'd0), 2'd0, LMUL_1, 1);
    add_case("vsseg2e8.v masked apart", mem_word(1, 3'd1, KDY_MOP_UNIT, 0, KDY_LUMOP_UNIT, KDY_W_E8,
                                                 5'd2), 2'd0, LMUL_1, 0);
    add_case("vsuxei8.v data = index", mem_word(1, 3'd0, KDY_MOP_IDX_UNO, 1, 5'd4, KDY_W_E8, 5'd4),
             2'd1, LMUL_1, 1);
    add_case("vsoxei8.v index in data", mem_word(1, 3'd0, KDY_MOP_IDX_ORD, 1, 5'd5, KDY_W_E8, 5'd4),
             2'd1, LMUL_2, 1);
    add_case("vsuxei8.v apart", mem_word(1, 3'd0, KDY_MOP_IDX_UNO, 1, 5'd6, KDY_W_E8, 5'd4), 2'd1,
             LMUL_1, 0);
    add_case("vsuxei16.v data = index", mem_word(1, 3'd0, KDY_MOP_IDX_UNO, 1, 5'd4, KDY_W_E16, 5'd4),
             2'd1, LMUL_1, 0);
    add_case("vsuxseg2ei8.v index in data", mem_word(1, 3'd1, KDY_MOP_IDX_UNO, 1, 5'd3, KDY_W_E8,
                                                     5'd2), 2'd1, LMUL_1, 1);
    add_case("vsuxei8.v index = v0 masked", mem_word(1, 3'd0, KDY_MOP_IDX_UNO, 0, 5'd0, KDY_W_E8,
                                                     5'd4), 2'd0, LMUL_1, 1);
    add_case("vluxei32.v index = v0 masked", mem_word(0, 3'd0, KDY_MOP_IDX_UNO, 0, 5'd0, KDY_W_E32,
                                                      5'd8), 2'd2, LMUL_1, 1);
    add_case("vluxei32.v masked apart", mem_word(0, 3'd0, KDY_MOP_IDX_UNO, 0, 5'd4, KDY_W_E32, 5'd8),
             2'd2, LMUL_1, 0);
    add_case("vle8.v masked", mem_word(0, 3'd0, KDY_MOP_UNIT, 0, KDY_LUMOP_UNIT, KDY_W_E8, 5'd8),
             2'd0, LMUL_F2, 0);
    close_group("two-EEW cases");

    open_group("Applying directed cases of the FP SEWs");
    legality("vfadd.vv e16", opv_word(6'b000000, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd1), 2'd1, LMUL_1,
             3'd0, 0);
    legality("vfadd.vf e8", opv_word(6'b000000, 1, 5'd2, 5'd3, KDY_F3_OPFVF, 5'd1), 2'd0, LMUL_1,
             3'd0, 1);
    legality("vfadd.vv e16 frm 5", opv_word(6'b000000, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd1), 2'd1,
             LMUL_1, 3'd5, 1);
    legality("vfadd.vv e16 frm 4", opv_word(6'b000000, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd1), 2'd1,
             LMUL_1, 3'd4, 0);
    legality("vfwadd.vv e16", opv_word(6'b110000, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd4), 2'd1, LMUL_1,
             3'd0, 0);
    legality("vfwadd.vv e16 vs2 in low half of vd", opv_word(6'b110000, 1, 5'd4, 5'd3, KDY_F3_OPFVV,
                                                         5'd4), 2'd1, LMUL_1, 3'd0, 1);
    legality("vfwadd.vv e16 vs2 in high half of vd", opv_word(6'b110000, 1, 5'd5, 5'd3,
                                                          KDY_F3_OPFVV, 5'd4), 2'd1, LMUL_1, 3'd0, 0);
    legality("vfwadd.vv e16 mf2 vs2 in vd", opv_word(6'b110000, 1, 5'd4, 5'd3, KDY_F3_OPFVV, 5'd4),
             2'd1, LMUL_F2, 3'd0, 1);
    legality("vfwadd.vv e16 odd vd", opv_word(6'b110000, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd5), 2'd1,
             LMUL_1, 3'd0, 1);
    legality("vfwadd.vv e16 m8", opv_word(6'b110000, 1, 5'd8, 5'd16, KDY_F3_OPFVV, 5'd0), 2'd1,
             LMUL_8, 3'd0, 1);
    legality("vfwadd.vv e16 m4", opv_word(6'b110000, 1, 5'd16, 5'd20, KDY_F3_OPFVV, 5'd8), 2'd1,
             LMUL_4, 3'd0, 0);
    legality("vfwadd.vv e64", opv_word(6'b110000, 1, 5'd2, 5'd3, KDY_F3_OPFVV, 5'd4), 2'd3, LMUL_1,
             3'd0, 1);
    legality("vfwadd.wv e16 vs2 misaligned", opv_word(6'b110100, 1, 5'd3, 5'd6, KDY_F3_OPFVV, 5'd4),
             2'd1, LMUL_1, 3'd0, 1);
    legality("vfwmacc.vf e16", opv_word(6'b111100, 1, 5'd2, 5'd1, KDY_F3_OPFVF, 5'd4), 2'd1, LMUL_1,
             3'd0, 0);
    legality("vfwcvt.f.f.v e16", opv_word(6'b010010, 1, 5'd2, 5'b01100, KDY_F3_OPFVV, 5'd4), 2'd1,
             LMUL_1, 3'd0, 0);
    legality("vfwcvt.f.f.v e8", opv_word(6'b010010, 1, 5'd2, 5'b01100, KDY_F3_OPFVV, 5'd4), 2'd0,
             LMUL_1, 3'd0, 1);
    legality("vfncvt.f.f.w e16 vd in low half of vs2", opv_word(6'b010010, 1, 5'd2, 5'b10100,
                                                            KDY_F3_OPFVV, 5'd2), 2'd1, LMUL_1, 3'd0, 0);
    legality("vfncvt.f.f.w e16 vd in high half of vs2", opv_word(6'b010010, 1, 5'd2, 5'b10100,
                                                             KDY_F3_OPFVV, 5'd3), 2'd1, LMUL_1, 3'd0,
             1);
    legality("vfncvt.rod.f.f.w e16", opv_word(6'b010010, 1, 5'd4, 5'b10101, KDY_F3_OPFVV, 5'd1), 2'd1,
             LMUL_1, 3'd0, 0);
    legality("vfncvt.f.x.w e8", opv_word(6'b010010, 1, 5'd4, 5'b10011, KDY_F3_OPFVV, 5'd1), 2'd0,
             LMUL_1, 3'd0, 1);
    legality("vfwcvt.f.x.v e8 mf8", opv_word(6'b010010, 1, 5'd2, 5'b01011, KDY_F3_OPFVV, 5'd4), 2'd0,
             LMUL_F8, 3'd0, 0);
    legality("vfwcvt.f.xu.v e8 m4", opv_word(6'b010010, 1, 5'd4, 5'b01010, KDY_F3_OPFVV, 5'd8), 2'd0,
             LMUL_4, 3'd0, 0);
    legality("vfwcvt.f.x.v e8 m8", opv_word(6'b010010, 1, 5'd8, 5'b01011, KDY_F3_OPFVV, 5'd16), 2'd0,
             LMUL_8, 3'd0, 1);
    legality("vfwcvt.f.x.v e8 vs2 in low half of vd", opv_word(6'b010010, 1, 5'd4, 5'b01011,
                                                           KDY_F3_OPFVV, 5'd4), 2'd0, LMUL_1, 3'd0, 1);
    legality("vfwcvt.f.x.v e8 vs2 in high half of vd", opv_word(6'b010010, 1, 5'd5, 5'b01011,
                                                            KDY_F3_OPFVV, 5'd4), 2'd0, LMUL_1, 3'd0,
             0);
    legality("vfwcvt.f.x.v e8 masked vs2 = v0", opv_word(6'b010010, 0, 5'd0, 5'b01011, KDY_F3_OPFVV,
                                                     5'd4), 2'd0, LMUL_1, 3'd0, 1);
    legality("vfwcvt.f.x.v e8 frm 7", opv_word(6'b010010, 1, 5'd2, 5'b01011, KDY_F3_OPFVV, 5'd4), 2'd0,
             LMUL_1, 3'd7, 1);
    legality("vfwcvt.x.f.v e8", opv_word(6'b010010, 1, 5'd2, 5'b01001, KDY_F3_OPFVV, 5'd4), 2'd0,
             LMUL_1, 3'd0, 1);
    legality("vfncvt.rtz.x.f.w e8 mf2", opv_word(6'b010010, 1, 5'd2, 5'b10111, KDY_F3_OPFVV, 5'd1),
             2'd0, LMUL_F2, 3'd0, 0);
    legality("vfncvt.rtz.xu.f.w e8 m4", opv_word(6'b010010, 1, 5'd8, 5'b10110, KDY_F3_OPFVV, 5'd4),
             2'd0, LMUL_4, 3'd0, 0);
    legality("vfncvt.x.f.w e8 m2 vd misaligned", opv_word(6'b010010, 1, 5'd8, 5'b10001, KDY_F3_OPFVV,
                                                      5'd3), 2'd0, LMUL_2, 3'd0, 1);
    legality("vfncvt.xu.f.w e8 mf4 vd = vs2", opv_word(6'b010010, 1, 5'd2, 5'b10000, KDY_F3_OPFVV,
                                                   5'd2), 2'd0, LMUL_F4, 3'd0, 0);
    legality("vfncvt.xu.f.w e8 mf4 vd after vs2", opv_word(6'b010010, 1, 5'd2, 5'b10000,
                                                       KDY_F3_OPFVV, 5'd3), 2'd0, LMUL_F4, 3'd0, 0);
    legality("vfncvt.x.f.w e8 m1 vd = vs2", opv_word(6'b010010, 1, 5'd2, 5'b10001, KDY_F3_OPFVV,
                                                 5'd2), 2'd0, LMUL_1, 3'd0, 0);
    legality("vfncvt.x.f.w e8 m8", opv_word(6'b010010, 1, 5'd16, 5'b10001, KDY_F3_OPFVV, 5'd8), 2'd0,
             LMUL_8, 3'd0, 1);
    legality("vfwcvtbf16.f.f.v e16", opv_word(6'b010010, 1, 5'd2, 5'b01101, KDY_F3_OPFVV, 5'd4), 2'd1,
             LMUL_1, 3'd0, 0);
    legality("vfwcvtbf16.f.f.v e8", opv_word(6'b010010, 1, 5'd2, 5'b01101, KDY_F3_OPFVV, 5'd4), 2'd0,
             LMUL_1, 3'd0, 1);
    legality("vfwcvtbf16.f.f.v e32", opv_word(6'b010010, 1, 5'd2, 5'b01101, KDY_F3_OPFVV, 5'd4), 2'd2,
             LMUL_1, 3'd0, 1);
    legality("vfwcvtbf16.f.f.v e16 m8", opv_word(6'b010010, 1, 5'd8, 5'b01101, KDY_F3_OPFVV, 5'd16),
             2'd1, LMUL_8, 3'd0, 1);
    legality("vfncvtbf16.f.f.w e16", opv_word(6'b010010, 1, 5'd2, 5'b11101, KDY_F3_OPFVV, 5'd2), 2'd1,
             LMUL_1, 3'd0, 0);
    legality("vfncvtbf16.f.f.w e16 vd in high half of vs2", opv_word(6'b010010, 1, 5'd2, 5'b11101,
                                                                 KDY_F3_OPFVV, 5'd3), 2'd1, LMUL_1,
             3'd0, 1);
    legality("vfncvtbf16.f.f.w e32", opv_word(6'b010010, 1, 5'd2, 5'b11101, KDY_F3_OPFVV, 5'd1), 2'd2,
             LMUL_1, 3'd0, 1);
    legality("vfncvtbf16.f.f.w e64", opv_word(6'b010010, 1, 5'd2, 5'b11101, KDY_F3_OPFVV, 5'd1), 2'd3,
             LMUL_1, 3'd0, 1);
    legality("vfncvtbf16.f.f.w e16 frm 6", opv_word(6'b010010, 1, 5'd2, 5'b11101, KDY_F3_OPFVV, 5'd2),
             2'd1, LMUL_1, 3'd6, 1);
    legality("vfredosum.vs e16", opv_word(6'b000011, 1, 5'd8, 5'd1, KDY_F3_OPFVV, 5'd1), 2'd1, LMUL_8,
             3'd0, 0);
    legality("vfredmax.vs e8", opv_word(6'b000111, 1, 5'd8, 5'd1, KDY_F3_OPFVV, 5'd1), 2'd0, LMUL_1,
             3'd0, 1);
    legality("vfwredusum.vs e16 m8", opv_word(6'b110001, 1, 5'd8, 5'd1, KDY_F3_OPFVV, 5'd1), 2'd1,
             LMUL_8, 3'd0, 0);
    legality("vfwredosum.vs e8", opv_word(6'b110011, 1, 5'd8, 5'd1, KDY_F3_OPFVV, 5'd1), 2'd0, LMUL_1,
             3'd0, 1);
    legality("vfwredosum.vs e64", opv_word(6'b110011, 1, 5'd8, 5'd1, KDY_F3_OPFVV, 5'd1), 2'd3, LMUL_1,
             3'd0, 1);
    legality("vfmv.f.s e16", opv_word(6'b010000, 1, 5'd8, 5'd0, KDY_F3_OPFVV, 5'd1), 2'd1, LMUL_1,
             3'd0, 0);
    legality("vfmv.f.s e8", opv_word(6'b010000, 1, 5'd8, 5'd0, KDY_F3_OPFVV, 5'd1), 2'd0, LMUL_1,
             3'd0, 1);
    legality("vfmv.s.f e16", opv_word(6'b010000, 1, 5'd0, 5'd1, KDY_F3_OPFVF, 5'd8), 2'd1, LMUL_1,
             3'd0, 0);
    legality("vfslide1up.vf e16 vd = vs2", opv_word(6'b001110, 1, 5'd8, 5'd1, KDY_F3_OPFVF, 5'd8),
             2'd1, LMUL_1, 3'd0, 1);
    legality("vfslide1down.vf e16", opv_word(6'b001111, 1, 5'd8, 5'd1, KDY_F3_OPFVF, 5'd8), 2'd1,
             LMUL_1, 3'd0, 0);
    legality("vfslide1down.vf e8", opv_word(6'b001111, 1, 5'd8, 5'd1, KDY_F3_OPFVF, 5'd16), 2'd0,
             LMUL_1, 3'd0, 1);
    legality("vfmerge.vfm e16 vd = v0", opv_word(6'b010111, 0, 5'd8, 5'd1, KDY_F3_OPFVF, 5'd0), 2'd1,
             LMUL_1, 3'd0, 1);
    legality("vmfeq.vf e16 vd = v0 masked", opv_word(6'b011000, 0, 5'd8, 5'd1, KDY_F3_OPFVF, 5'd0),
             2'd1, LMUL_1, 3'd0, 0);
    close_group("FP SEW cases");

    // Each sweep is one loop over its fields packed into an index. Nested
    // short loops are unrolled by Verilator, and unrolled, the sweeps took
    // minutes to build.

    // Every FP encoding at every vtype, on registers that no group rule can
    // reject except for the EMUL of 16 that a wide operand takes at LMUL 8
    open_group("Sweeping FP encodings over SEW, LMUL and frm");
    for (int index = 0; index < (1 << 18); index++) begin
      {f6, form, sel, high, sew, lmul} = index[17:0];
      if (lmul == 3'b100) continue;
      if (lmul == LMUL_F8 && sew != 0) continue;
      if (lmul == LMUL_F4 && sew > 1) continue;
      if (lmul == LMUL_F2 && sew > 2) continue;
      if (sel != 24 && !(f6 == 6'b010000 || f6 == 6'b010010 || f6 == 6'b010011)) continue;
      word = opv_word(f6, 1, high ? 5'd16 : 5'd0, sel, form ? KDY_F3_OPFVF : KDY_F3_OPFVV, 5'd8);
      fp_sweep_case(word, sew, lmul, $urandom);
    end
    close_group("FP SEW sweep");

    open_group("Sweeping OP-VE funct6 x funct3 x vm x vs1");
    for (int index = 0; index < (1 << 15); index++) begin
      {f6, f3, vm, vs1} = index[14:0];
      word = opv_word(f6, vm, $urandom, vs1, f3, $urandom);
      word[6:0] = KDY_OPC_OP_VE;
      add_word(word);
    end
    close_group("OP-VE vs1 sweep");

    open_group("Checking AES legality over vtype and registers");
    for (int rep = 0; rep < 6000; rep++) begin
      case (rep % 9)
        0, 1, 2, 3: word = opv_word(6'b101000, 1, $urandom, 5'(rep % 9), KDY_F3_OPMVV, $urandom);
        4, 5, 6, 7: word = opv_word(6'b101001, 1, $urandom, 5'(rep % 9 - 4), KDY_F3_OPMVV, $urandom);
        default: word = opv_word(rep[4] ? 6'b100010 : 6'b101010, 1, $urandom, $urandom, KDY_F3_OPMVV,
                                 $urandom);
      endcase
      if (rep % 9 == 7 && rep[5]) word[19:15] = 5'b00111;
      word[6:0] = KDY_OPC_OP_VE;
      do lmul = $urandom; while (lmul == 3'b100);
      sew = $urandom;
      if (lmul == LMUL_F8) sew = 2'd0;
      if (lmul == LMUL_F4 && sew > 2'd1) sew = 2'd1;
      if (lmul == LMUL_F2 && sew == 2'd3) sew = 2'd2;
      // Bias towards SEW 32, where the register rules decide
      if (rep % 3 != 0 && lmul != LMUL_F8 && lmul != LMUL_F4) sew = 2'd2;
      legality("AES legality", word, sew, lmul, 3'd0, aes_illegal_of(word, sew, lmul));
    end
    close_group("AES legality");

    open_group("Sweeping funct6 x funct3 x vm x vs1");
    for (int index = 0; index < (1 << 15); index++) begin
      {f6, f3, vm, vs1} = index[14:0];
      if (f3 == 3'd7) continue;
      vd = $urandom;
      add_word(opv_word(f6, vm, $urandom, vs1, f3, vd));
      add_word(opv_word(f6, vm, 5'd0, vs1, f3, vd));
    end
    close_group("OP-V vs1 sweep");

    open_group("Sweeping funct6 x funct3 x vm x vs2");
    for (int index = 0; index < (1 << 15); index++) begin
      {f6, f3, vm, vs2} = index[14:0];
      if (f3 == 3'd7) continue;
      add_word(opv_word(f6, vm, vs2, $urandom, f3, $urandom));
      add_word(opv_word(f6, vm, vs2, 5'd0, f3, 5'd0));
    end
    close_group("OP-V vs2 sweep");

    open_group("Sweeping register numbers of the unary groups");
    for (int index = 0; index < (1 << 14); index++) begin
      {f3, vm, sel, reg_num} = index[13:0];
      if (f3 == 3'd7) continue;
      add_word(opv_word(6'b010000, vm, sel, reg_num, f3, reg_num));
      add_word(opv_word(6'b010000, vm, reg_num, sel, f3, reg_num));
      add_word(opv_word(6'b010010, vm, reg_num, sel, f3, reg_num));
      add_word(opv_word(6'b010011, vm, reg_num, sel, f3, reg_num));
      add_word(opv_word(6'b010100, vm, reg_num, sel, f3, reg_num));
      add_word(opv_word(6'b010111, vm, sel, reg_num, f3, reg_num));
      add_word(opv_word(6'b100111, vm, reg_num, sel, f3, reg_num));
    end
    close_group("unary sub-encodings");

    open_group("Sweeping configuration instructions");
    for (int index = 0; index < (1 << 13); index++) begin
      word = {$urandom} & 32'h01FF_FFFF;
      word[31:25] = index[12:6];
      word[14:12] = KDY_F3_OPCFG;
      word[6:0] = KDY_OPC_OP_V;
      add_word(word);
    end
    close_group("vsetvli vsetivli vsetvl");

    open_group("Sweeping loads and stores");
    for (int index = 0; index < (1 << 16); index++) begin
      {store, nf, mew, mop, vm, umop, width} = index[15:0];
      word = $urandom;
      word[31:29] = nf;
      word[28] = mew;
      word[27:26] = mop;
      word[25] = vm;
      word[14:12] = width;
      word[6:0] = store ? KDY_OPC_STORE_FP : KDY_OPC_LOAD_FP;
      if (mop == 0 || mop == 2) word[24:20] = umop;
      add_word(word);
      word[11:7] = nf == 0 ? word[11:7] : {word[11:10], 3'b000};
      add_word(word);
    end
    close_group("memory fields");

    open_group("Sweeping whole-register register numbers");
    for (int index = 0; index < (1 << 12); index++) begin
      {store, nf, width, reg_num} = index[11:0];
      word = $urandom;
      word[31:29] = nf;
      word[28:25] = 4'b0001;
      word[24:20] = KDY_LUMOP_WHOLE;
      word[14:12] = width;
      word[11:7] = reg_num;
      word[6:0] = store ? KDY_OPC_STORE_FP : KDY_OPC_LOAD_FP;
      add_word(word);
    end
    close_group("whole-register forms");

    open_group("Sweeping CSR accesses and sfence.vma");
    for (int index = 0; index < (1 << 12); index++) begin
      {f3, csr_sel, rs1} = index[11:0];
      word = $urandom;
      case (csr_sel)
        0: word[31:20] = KDY_CSR_VSTART;
        1: word[31:20] = KDY_CSR_VXSAT;
        2: word[31:20] = KDY_CSR_VXRM;
        3: word[31:20] = KDY_CSR_VCSR;
        4: word[31:20] = KDY_CSR_VL;
        5: word[31:20] = KDY_CSR_VTYPE;
        6: word[31:20] = KDY_CSR_VLENB;
        7: word[31:20] = 12'h003;
        8: word[31:20] = 12'h001;
        9: word[31:20] = 12'hC00;
        10: word[31:25] = KDY_F7_SFENCE_VMA;
        11: begin word[31:25] = KDY_F7_SFENCE_VMA; word[11:7] = 5'd0; end
        12: word[31:20] = 12'h000;
        13: word[31:20] = 12'h105;
        14: word[31:20] = KDY_CSR_KDYPF;
        default: ;
      endcase
      word[19:15] = rs1;
      word[14:12] = f3;
      word[6:0] = KDY_OPC_SYSTEM;
      add_word(word);
    end
    close_group("system");

    open_group("Applying random words");
    for (int rep = 0; rep < 200000; rep++) begin
      word = $urandom;
      case (rep % 5)
        0: word[6:0] = KDY_OPC_OP_V;
        1: word[6:0] = KDY_OPC_LOAD_FP;
        2: word[6:0] = KDY_OPC_STORE_FP;
        3: word[6:0] = KDY_OPC_SYSTEM;
        default: ;
      endcase
      add_word(word);
    end
    close_group("random");

    // Apply them all
    run_cases();

    $display("  two-EEW rule: %0d words read a register at two EEWs", eew_cases);
    if (eew_cases == 0) $fatal(1, "FAIL: the sweeps drew no word that breaks the two-EEW rule");
    if (errors != 0) $fatal(1, "FAIL with %0d mismatches in %0d groups", errors, reported.num());
    $display("PASS tb_dec %0d checks", checks);
    $finish;
  end

endmodule
