// Dispatch legality checks

module kdy_dsp_chk (
    input  wire [31:14] chk_insn_i,
    input  wire [  4:0] chk_vd_i,
    input  wire [ 63:0] chk_rs1_i,
    input  wire [ 63:0] chk_rs2_i,
    input  wire [  2:0] chk_frm_i,
    input  wire         chk_vill_i,
    input  wire [  1:0] chk_sew_i,
    input  wire [  2:0] chk_vlmul_i,
    input  wire         chk_fixed_bad_i,
    input  wire         chk_vtype_dep_i,
    input  wire         chk_built_i,
    input  wire         chk_segment_i,
    input  wire [  1:0] chk_opsrc_i,
    input  wire         chk_uimm_i,
    input  wire [  2:0] chk_vd_kind_i,
    input  wire [  1:0] chk_vd_aux_i,
    input  wire         chk_vd_dst_i,
    input  wire         chk_vd_src_i,
    input  wire         chk_vd_acc_i,
    input  wire [  2:0] chk_vs1_kind_i,
    input  wire [  1:0] chk_vs1_aux_i,
    input  wire [  2:0] chk_vs2_kind_i,
    input  wire [  1:0] chk_vs2_aux_i,
    input  wire         chk_wide_i,
    input  wire         chk_fp_i,
    input  wire [  1:0] chk_fp_width_i,
    input  wire         chk_forbid_vs1_i,
    input  wire         chk_forbid_vs2_i,
    input  wire         chk_forbid_v0_i,
    input  wire         chk_aes_i,
    output wire         chk_illegal_o,
    output wire [ 63:0] chk_scalar_o,
    output wire         chk_dst_v_o,
    output wire [  4:0] chk_dst_cnt_o,
    output wire         chk_dst_mask_o,
    output wire         chk_s1_v_o,
    output wire [  4:0] chk_s1_cnt_o,
    output wire         chk_s2_v_o,
    output wire [  4:0] chk_s2_cnt_o,
    output wire         chk_s3_v_o,
    output wire [  4:0] chk_s3_cnt_o,
    output wire         chk_cfg_vill_o,
    output wire [  7:0] chk_cfg_vtype_o,
    output wire [  8:0] chk_cfg_avl_vl_o,
    output wire         chk_cfg_keep_vl_o,
    output wire [  8:0] chk_cfg_vlmax_o,
    output wire [ 63:0] chk_csr_operand_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  `include "kdy_dsp.vh"

  // Register count of a group, from EMUL biased by 3
  function [3:0] group_regs;
    input [3:0] emul;
    begin
      case (emul)
        4'd4: group_regs = 4'd2;
        4'd5: group_regs = 4'd4;
        4'd6: group_regs = 4'd8;
        default: group_regs = 4'd1;
      endcase
    end
  endfunction

  // Element-group count of a group, from EMUL biased by 3
  function [4:0] group_egs;
    input [3:0] emul;
    begin
      case (emul)
        4'd3: group_egs = 5'd2;
        4'd4: group_egs = 5'd4;
        4'd5: group_egs = 5'd8;
        4'd6: group_egs = 5'd16;
        default: group_egs = 5'd1;
      endcase
    end
  endfunction

  // Two groups that share a register
  function groups_meet;
    input [4:0] a_base;
    input [6:0] a_regs;
    input [4:0] b_base;
    input [3:0] b_regs;
    reg [6:0] a_end;
    reg [6:0] b_end;
    begin
      a_end = {2'b00, a_base} + a_regs;
      b_end = {2'b00, b_base} + {3'b000, b_regs};
      groups_meet = ({2'b00, a_base} < b_end) && ({2'b00, b_base} < a_end);
    end
  endfunction

  // Overlap rule of RVV 1.0 section 5.2
  function overlap_bad;
    input [4:0] dst_base;
    input [6:0] dst_regs;
    input [2:0] dst_eew;
    input [4:0] src_base;
    input [3:0] src_regs;
    input [2:0] src_eew;
    input [3:0] src_emul;
    input forbid;
    reg [6:0] dst_end;
    reg [6:0] src_end;
    begin
      dst_end = {2'b00, dst_base} + dst_regs;
      src_end = {2'b00, src_base} + {3'b000, src_regs};
      if (!groups_meet(dst_base, dst_regs, src_base, src_regs)) overlap_bad = 1'b0;
      else if (forbid) overlap_bad = 1'b1;
      else if (dst_eew == src_eew) overlap_bad = 1'b0;
      else if (dst_eew < src_eew) overlap_bad = (dst_base != src_base);
      else overlap_bad = (src_emul < 4'd3) || (src_end != dst_end);
    end
  endfunction

  // Two sources that share a register at different EEWs
  function eew_clash;
    input [4:0] a_base;
    input [6:0] a_regs;
    input [2:0] a_eew;
    input [4:0] b_base;
    input [3:0] b_regs;
    input [2:0] b_eew;
    begin
      eew_clash = groups_meet(a_base, a_regs, b_base, b_regs) && (a_eew != b_eew);
    end
  endfunction

  // Split the instruction fields
  wire [4:0] vd = chk_vd_i;
  wire       csr_imm = chk_insn_i[14];
  wire [4:0] vs1 = chk_insn_i[19:15];
  wire [4:0] vs2 = chk_insn_i[24:20];
  wire       vm = chk_insn_i[25];
  wire [2:0] nf = chk_insn_i[31:29];

  // Convert vtype to log2 terms. EMUL is carried as log2 + 3, so 0 is 1/8 and 6 is 8.
  wire [1:0] sew_log = chk_sew_i;
  wire [3:0] lmul_bias = chk_vlmul_i[2] ? {1'b0, chk_vlmul_i} - 4'd5 : {1'b0, chk_vlmul_i} + 4'd3;

  // Shape each register operand
  reg  [3:0] vd_emul;
  reg        vd_emul_bad;
  reg  [2:0] vd_eew;
  reg  [3:0] vs1_emul;
  reg        vs1_emul_bad;
  reg  [2:0] vs1_eew;
  reg  [3:0] vs2_emul;
  reg        vs2_emul_bad;
  reg  [2:0] vs2_eew;

  task shape;
    input [2:0] kind;
    input [1:0] aux;
    input [3:0] lmul;
    input [1:0] sew;
    input wide;
    output [3:0] emul;
    output bad;
    output [2:0] eew;
    reg [4:0] scaled;
    begin
      bad  = 1'b0;
      emul = lmul;
      eew  = {1'b0, sew} + 3'd1;
      case (kind)
        KDY_DSP_SHAPE_WIDE: begin
          emul = lmul + 4'd1;
          eew  = {1'b0, sew} + 3'd2;
          bad  = (lmul == 4'd6);
        end
        KDY_DSP_SHAPE_MASK: begin
          emul = 4'd3;
          eew  = 3'd0;
        end
        KDY_DSP_SHAPE_ELEM: begin
          emul = 4'd3;
          eew  = {1'b0, sew} + (wide ? 3'd2 : 3'd1);
        end
        KDY_DSP_SHAPE_EXT: begin
          emul = lmul - {2'b00, aux};
          eew  = {1'b0, sew} + 3'd1 - {1'b0, aux};
          bad  = (lmul < {2'b00, aux}) || (sew < aux);
        end
        KDY_DSP_SHAPE_MEM: begin
          scaled = {1'b0, lmul} + {3'b000, aux};
          emul = scaled[3:0] - {2'b00, sew};
          eew = {1'b0, aux} + 3'd1;
          bad = (scaled < {3'b000, sew}) || (scaled > {3'b000, sew} + 5'd6);
        end
        KDY_DSP_SHAPE_WHOLE: begin
          emul = {2'b00, aux} + 4'd3;
          eew  = 3'd1;
        end
        default: ;
      endcase
    end
  endtask

  always @* begin
    shape(chk_vd_kind_i, chk_vd_aux_i, lmul_bias, sew_log, chk_wide_i, vd_emul, vd_emul_bad,
          vd_eew);
    shape(chk_vs1_kind_i, chk_vs1_aux_i, lmul_bias, sew_log, chk_wide_i, vs1_emul, vs1_emul_bad,
          vs1_eew);
    shape(chk_vs2_kind_i, chk_vs2_aux_i, lmul_bias, sew_log, chk_wide_i, vs2_emul, vs2_emul_bad,
          vs2_eew);
  end

  // Size the groups, adding segment fields to vd
  wire [3:0] vd_regs = group_regs(vd_emul);
  wire [3:0] vs1_regs = group_regs(vs1_emul);
  wire [3:0] vs2_regs = group_regs(vs2_emul);
  wire       segment = chk_segment_i;
  wire [2:0] vd_fields = segment ? nf : 3'd0;
  reg  [6:0] vd_span;
  always @* begin
    case (vd_regs)
      4'd2:    vd_span = {3'b000, vd_fields, 1'b0} + 7'd2;
      4'd4:    vd_span = {2'b00, vd_fields, 2'b00} + 7'd4;
      4'd8:    vd_span = {1'b0, vd_fields, 3'b000} + 7'd8;
      default: vd_span = {4'b0000, vd_fields} + 7'd1;
    endcase
  end

  // Check alignment and register range
  wire vd_used = (chk_vd_kind_i != KDY_DSP_SHAPE_NONE);
  wire vs1_used = (chk_vs1_kind_i != KDY_DSP_SHAPE_NONE);
  wire vs2_used = (chk_vs2_kind_i != KDY_DSP_SHAPE_NONE);
  wire vd_misaligned = vd_used && ((vd & ({1'b0, vd_regs} - 5'd1)) != 5'd0);
  wire vs1_misaligned = vs1_used && ((vs1 & ({1'b0, vs1_regs} - 5'd1)) != 5'd0);
  wire vs2_misaligned = vs2_used && ((vs2 & ({1'b0, vs2_regs} - 5'd1)) != 5'd0);
  wire seg_bad = segment && ((vd_span > 7'd8) || ({2'b00, vd} + vd_span > 7'd32));
  wire shape_bad = (vd_used && vd_emul_bad) || (vs1_used && vs1_emul_bad) ||
                   (vs2_used && vs2_emul_bad) || vd_misaligned || vs1_misaligned ||
                   vs2_misaligned || seg_bad || (chk_wide_i && sew_log == 2'd3);

  // Check destination overlap with each source and with the v0 mask
  wire ovl_skip = !chk_vd_dst_i || !vd_used || (chk_vd_kind_i == KDY_DSP_SHAPE_ELEM);
  wire vs1_ovl_bad = vs1_used && (chk_vs1_kind_i != KDY_DSP_SHAPE_ELEM) && overlap_bad(
      vd, vd_span, vd_eew, vs1, vs1_regs, vs1_eew, vs1_emul, chk_forbid_vs1_i
  );
  wire vs2_ovl_on = (chk_vs2_kind_i != KDY_DSP_SHAPE_ELEM) || chk_forbid_vs2_i;
  wire vs2_ovl_bad = vs2_used && vs2_ovl_on && overlap_bad(
      vd, vd_span, vd_eew, vs2, vs2_regs, vs2_eew, vs2_emul, chk_forbid_vs2_i
  );
  wire v0_ovl_bad = !vm && (vd == 5'd0) && (chk_vd_kind_i != KDY_DSP_SHAPE_MASK || chk_forbid_v0_i);
  wire overlap_fail = !ovl_skip && (vs1_ovl_bad || vs2_ovl_bad || v0_ovl_bad);

  // Check that no register is read at two EEWs. Store data and the multiply-add
  // addend count as sources, and the mask in v0 has EEW 1.
  wire vd_read = vd_used && (!chk_vd_dst_i || chk_vd_acc_i);
  wire v0_read = !vm;
  wire src_pair_bad = vs1_used && vs2_used && eew_clash(
      vs1, {3'b000, vs1_regs}, vs1_eew, vs2, vs2_regs, vs2_eew
  );
  wire vd_vs1_bad = vd_read && vs1_used && eew_clash(vd, vd_span, vd_eew, vs1, vs1_regs, vs1_eew);
  wire vd_vs2_bad = vd_read && vs2_used && eew_clash(vd, vd_span, vd_eew, vs2, vs2_regs, vs2_eew);
  wire v0_src_bad = v0_read && ((vs1_used && vs1 == 5'd0 && vs1_eew != 3'd0) ||
                                (vs2_used && vs2 == 5'd0 && vs2_eew != 3'd0) ||
                                (vd_read && vd == 5'd0 && vd_eew != 3'd0));
  wire eew_fail = src_pair_bad || vd_vs1_bad || vd_vs2_bad || v0_src_bad;

  // Check the FP operand width and rounding mode. The FP_WIDE conversions
  // keep their FP operand at twice SEW, which makes them legal at SEW 8.
  reg fp_bad;
  always @* begin
    case (chk_fp_width_i)
      KDY_DSP_FP_WIDE: fp_bad = (sew_log == 2'd3);
      KDY_DSP_FP_BOTH: fp_bad = (sew_log == 2'd0) || (sew_log == 2'd3);
      KDY_DSP_FP_BF16: fp_bad = (sew_log != 2'd1);
      default: fp_bad = (sew_log == 2'd0);
    endcase
    if (chk_frm_i[2] && chk_frm_i[1:0] != 2'b00) fp_bad = 1'b1;
  end

  // Hold AES to SEW 32. LMUL 1/4 and 1/8 need no rule of their own, because
  // either of them with SEW 32 sets vill.
  wire aes_bad = chk_aes_i && (sew_log != 2'd2);

  // Size mask operands, two EGs only at e8 m8
  wire [4:0] mask_egs = (sew_log == 2'd0 && chk_vlmul_i == KDY_LMUL_8) ? 5'd2 : 5'd1;

  // Compute the vset vtype, VLMAX and vl
  wire cfg_vsetvl = chk_insn_i[31];
  wire cfg_ivli = chk_insn_i[31] && chk_insn_i[30];
  wire [63:0] cfg_raw = cfg_vsetvl && !cfg_ivli ? chk_rs2_i :
                        cfg_ivli ? {54'd0, chk_insn_i[29:20]} : {53'd0, chk_insn_i[30:20]};
  wire [2:0] cfg_sew = cfg_raw[5:3];
  wire [2:0] cfg_lmul = cfg_raw[2:0];
  wire        cfg_frac_bad = (cfg_lmul == KDY_LMUL_F8 && cfg_sew != KDY_SEW_8) ||
                             (cfg_lmul == KDY_LMUL_F4 && cfg_sew[2:1] != 2'b00) ||
                             (cfg_lmul == KDY_LMUL_F2 && cfg_sew == KDY_SEW_64);
  wire cfg_vill = cfg_sew[2] || (cfg_lmul == 3'b100) || cfg_frac_bad || (cfg_raw[63:8] != 56'd0);
  wire [3:0] cfg_lmul_bias = cfg_lmul[2] ? {1'b0, cfg_lmul} - 4'd5 : {1'b0, cfg_lmul} + 4'd3;
  wire [3:0] cfg_vlmax_log = cfg_lmul_bias + 4'd2 - {2'b00, cfg_sew[1:0]};
  wire [8:0] cfg_vlmax = cfg_vill ? 9'd0 : (9'd1 << cfg_vlmax_log);
  wire [63:0] cfg_avl = cfg_ivli ? {59'd0, vs1} : chk_rs1_i;
  wire cfg_avl_big = (cfg_avl[63:9] != 55'd0) || (cfg_avl[8:0] >= cfg_vlmax);
  wire cfg_avl_x0 = !cfg_ivli && (vs1 == 5'd0);

  // Combine the checks
  wire legal = !chk_fixed_bad_i && !(chk_vtype_dep_i && chk_vill_i) && !shape_bad &&
               !overlap_fail && !eew_fail && !(chk_fp_i && fp_bad) && !aes_bad;
  assign chk_illegal_o = !legal || !chk_built_i;

  // Drive the group fields
  assign chk_scalar_o = (chk_opsrc_i != KDY_OPSRC_VI) ? chk_rs1_i :
                        chk_uimm_i ? {59'd0, vs1} : {{59{vs1[4]}}, vs1};
  assign chk_dst_v_o = chk_vd_dst_i && vd_used;
  // Cover every field of a segment access, each field in whole registers
  wire [4:0] vd_egs = segment ? {vd_span[3:0], 1'b0} : group_egs(vd_emul);
  assign chk_dst_cnt_o = (chk_vd_kind_i == KDY_DSP_SHAPE_MASK) ? mask_egs : vd_egs;
  assign chk_dst_mask_o = (chk_vd_kind_i == KDY_DSP_SHAPE_MASK);
  assign chk_s1_v_o = vs1_used;
  assign chk_s1_cnt_o = (chk_vs1_kind_i == KDY_DSP_SHAPE_MASK) ? mask_egs : group_egs(vs1_emul);
  assign chk_s2_v_o = vs2_used;
  // The key of an AES .vs form is one EG
  wire aes_key_eg = chk_aes_i && (chk_vs2_kind_i == KDY_DSP_SHAPE_ELEM);
  wire [4:0] vs2_egs = aes_key_eg ? 5'd1 : group_egs(vs2_emul);
  assign chk_s2_cnt_o = (chk_vs2_kind_i == KDY_DSP_SHAPE_MASK) ? mask_egs : vs2_egs;
  assign chk_s3_v_o = vd_used && (!chk_vd_dst_i || chk_vd_kind_i == KDY_DSP_SHAPE_MASK || chk_vd_src_i);
  assign chk_s3_cnt_o = chk_dst_cnt_o;

  // Drive the vset and CSR results
  assign chk_cfg_vill_o = cfg_vill;
  assign chk_cfg_vtype_o = cfg_vill ? 8'd0 : cfg_raw[7:0];
  assign chk_cfg_avl_vl_o = (cfg_avl_big || (cfg_avl_x0 && vd != 5'd0)) ? cfg_vlmax : cfg_avl[8:0];
  assign chk_cfg_keep_vl_o = cfg_avl_x0 && (vd == 5'd0);
  assign chk_cfg_vlmax_o = cfg_vlmax;
  assign chk_csr_operand_o = csr_imm ? {59'd0, vs1} : chk_rs1_i;

endmodule
