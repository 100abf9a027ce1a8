// Dispatch and CSR unit

module kdy_dsp (
    clk_i,
    rst_ni,
    dsp_valid_i,
    dsp_ready_o,
    dsp_insn_i,
    dsp_rs1_i,
    dsp_rs2_i,
    dsp_priv_i,
    dsp_xlate_i,
    dsp_asid_i,
    dsp_sum_i,
    dsp_mxr_i,
    dsp_frm_i,
    kill_i,
    dsp_iss_valid_o,
    dsp_iss_bus_o,
    dsp_iss_rsp_kind_o,
    dsp_iss_rsp_data_o,
    dsp_iss_rsp_cause_o,
    dsp_iss_rsp_vstart_o,
    seq_rq_room_i,
    seq_ift_room_i,
    seq_ift_empty_i,
    alu_room_i,
    ldu_room_i,
    stu_room_i,
    fpu_room_i,
    prm_room_i,
    stu_stt_empty_i,
    adr_xlt_done_i,
    adr_xlt_trap_i,
    adr_xlt_elem_i,
    adr_xlt_trim_i,
    seq_vxsat_set_i,
    dsp_sfence_o,
    dsp_pend_ld_o,
    dsp_pend_st_o,
    dsp_pf_en_o,
    dsp_pf_dist_o,
    dsp_pf_size_o,
    dsp_pf_base_o,
    dsp_pf_flush_o,
    dsp_idle_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire dsp_valid_i;
  output wire dsp_ready_o;
  input wire [31:0] dsp_insn_i;
  input wire [63:0] dsp_rs1_i;
  input wire [63:0] dsp_rs2_i;
  input wire [1:0] dsp_priv_i;
  input wire dsp_xlate_i;
  input wire [KDY_ASID_W-1:0] dsp_asid_i;
  input wire dsp_sum_i;
  input wire dsp_mxr_i;
  input wire [2:0] dsp_frm_i;
  input wire kill_i;
  output wire dsp_iss_valid_o;
  output reg [KDY_ISS_W-1:0] dsp_iss_bus_o;
  output reg [1:0] dsp_iss_rsp_kind_o;
  output reg [63:0] dsp_iss_rsp_data_o;
  output wire [4:0] dsp_iss_rsp_cause_o;
  output wire [KDY_VSTART_W-1:0] dsp_iss_rsp_vstart_o;
  input wire seq_rq_room_i;
  input wire seq_ift_room_i;
  input wire seq_ift_empty_i;
  input wire alu_room_i;
  input wire ldu_room_i;
  input wire stu_room_i;
  input wire fpu_room_i;
  input wire prm_room_i;
  input wire stu_stt_empty_i;
  input wire adr_xlt_done_i;
  input wire adr_xlt_trap_i;
  input wire [KDY_VSTART_W-1:0] adr_xlt_elem_i;
  input wire adr_xlt_trim_i;
  input wire seq_vxsat_set_i;
  output wire dsp_sfence_o;
  output wire dsp_pend_ld_o;
  output wire dsp_pend_st_o;
  output wire dsp_pf_en_o;
  output wire [KDY_PF_DIST_W-1:0] dsp_pf_dist_o;
  output wire [KDY_PF_SIZE_W-1:0] dsp_pf_size_o;
  output wire [KDY_PF_BASE_W-1:0] dsp_pf_base_o;
  output wire dsp_pf_flush_o;
  output wire dsp_idle_o;

  // Queue entry layout
  localparam Q_INSN = 0;
  localparam Q_RS1 = Q_INSN + 32;
  localparam Q_RS2 = Q_RS1 + 64;
  localparam Q_PRIV = Q_RS2 + 64;
  localparam Q_XLATE = Q_PRIV + 2;
  localparam Q_ASID = Q_XLATE + 1;
  localparam Q_SUM = Q_ASID + KDY_ASID_W;
  localparam Q_MXR = Q_SUM + 1;
  localparam Q_FRM = Q_MXR + 1;
  localparam Q_W = Q_FRM + 3;

  // Architectural state
  wire                    arch_vill;
  wire [             1:0] arch_sew;
  wire [             2:0] arch_lmul;
  wire [    KDY_VL_W-1:0] arch_vl;
  wire [KDY_VSTART_W-1:0] arch_vstart;
  wire [             1:0] arch_vxrm;
  wire [            63:0] csr_rdata;

  // Issue stage
  reg                     iss_valid_q;
  reg                     iss_illegal_q;
  reg                     iss_vstart_zero_q;
  reg                     iss_cfg_q;
  reg                     iss_csr_q;
  reg                     iss_sfence_q;
  reg                     iss_scalar_res_q;
  reg                     iss_whole_move_q;
  reg                     iss_aes_q;
  reg  [             2:0] iss_pipe_q;
  reg  [   KDY_ISS_W-1:0] iss_bus_q;
  reg  [    KDY_VL_W-1:0] iss_whole_evl_q;
  reg                     iss_cfg_vill_q;
  reg  [             7:0] iss_cfg_vtype_q;
  reg  [    KDY_VL_W-1:0] iss_cfg_avl_vl_q;
  reg                     iss_cfg_keep_vl_q;
  reg  [    KDY_VL_W-1:0] iss_cfg_vlmax_q;
  reg                     iss_csr_write_q;
  reg  [            63:0] iss_csr_operand_q;

  // Gate state
  reg                     xlt_busy_q;
  reg                     xlt_load_q;
  reg                     trap_pend_q;

  // Classify an instruction as a vector load or store
  function is_vmem;
    input [6:0] opcode;
    input [2:0] width;
    input [6:0] major;
    begin
      is_vmem = (opcode == major) &&
                (width == KDY_W_E8 || width == KDY_W_E16 || width == KDY_W_E32 || width == KDY_W_E64);
    end
  endfunction

  // Dispatch queue
  wire           dq_empty;
  wire           dq_full;
  wire           dq_any_load;
  wire           dq_any_store;
  wire [Q_W-1:0] dq_head;
  wire           iss_fire;
  wire           iss_load = !dq_empty && (!iss_valid_q || iss_fire) && !kill_i;
  wire           dsp_accept = dsp_valid_i && dsp_ready_o;
  wire           push_load = is_vmem(dsp_insn_i[6:0], dsp_insn_i[14:12], KDY_OPC_LOAD_FP);
  wire           push_store = is_vmem(dsp_insn_i[6:0], dsp_insn_i[14:12], KDY_OPC_STORE_FP);

  // Gate ready with the reset input itself, because the empty queue would otherwise
  // show room while reset is held.
  assign dsp_ready_o = rst_ni && !dq_full;

  kdy_dsp_queue #(
      .WIDTH(Q_W)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dq_flush_i(kill_i),
      .dq_push_i(dsp_accept && !kill_i),
      .dq_push_data_i({
        dsp_frm_i,
        dsp_mxr_i,
        dsp_sum_i,
        dsp_asid_i,
        dsp_xlate_i,
        dsp_priv_i,
        dsp_rs2_i,
        dsp_rs1_i,
        dsp_insn_i
      }),
      .dq_push_load_i(push_load),
      .dq_push_store_i(push_store),
      .dq_pop_i(iss_load),
      .dq_head_data_o(dq_head),
      .dq_empty_o(dq_empty),
      .dq_full_o(dq_full),
      .dq_any_load_o(dq_any_load),
      .dq_any_store_o(dq_any_store)
  );

  wire [31:0] head_insn = dq_head[Q_INSN+:32];

  // Decode against the vtype that a vset waiting in the issue stage will leave, so the
  // instruction behind it needs no bubble.
  wire        iss_is_cfg = iss_valid_q && !iss_illegal_q && iss_cfg_q;
  wire        dec_vill = iss_is_cfg ? iss_cfg_vill_q : arch_vill;
  wire [ 1:0] dec_sew = iss_is_cfg ? iss_cfg_vtype_q[4:3] : arch_sew;
  wire [ 2:0] dec_lmul = iss_is_cfg ? iss_cfg_vtype_q[2:0] : arch_lmul;

  wire        dec_fixed_bad;
  wire        dec_vtype_dep;
  wire        dec_built;
  wire [ 2:0] dec_pipe;
  wire        dec_cfg;
  wire        dec_csr;
  wire        dec_sfence;
  wire        dec_segment;
  wire [ 6:0] dec_op;
  wire        dec_vd_src;
  wire        dec_vd_acc;
  wire [ 1:0] dec_opsrc;
  wire        dec_uimm;
  wire        dec_v0_v;
  wire [ 2:0] dec_vd_kind;
  wire [ 1:0] dec_vd_aux;
  wire        dec_vd_dst;
  wire [ 2:0] dec_vs1_kind;
  wire [ 1:0] dec_vs1_aux;
  wire [ 2:0] dec_vs2_kind;
  wire [ 1:0] dec_vs2_aux;
  wire        dec_wide;
  wire        dec_fp;
  wire [ 1:0] dec_fp_width;
  wire        dec_forbid_vs1;
  wire        dec_forbid_vs2;
  wire        dec_forbid_v0;
  wire [ 1:0] dec_mem_eew;
  wire [ 2:0] dec_mem_mode;
  wire [ 2:0] dec_mem_nf;
  wire        dec_mem_st;
  wire [ 8:0] dec_whole_evl;
  wire        dec_csr_write;
  wire        dec_vstart_zero;
  wire        dec_fp_red;
  wire        dec_scalar_res;
  wire        dec_late;
  wire        dec_whole_move;
  wire        dec_aes;

  kdy_dsp_dec u_dec (
      .dec_insn_i       (head_insn),
      .dec_fixed_bad_o  (dec_fixed_bad),
      .dec_vtype_dep_o  (dec_vtype_dep),
      .dec_built_o      (dec_built),
      .dec_pipe_o       (dec_pipe),
      .dec_cfg_o        (dec_cfg),
      .dec_csr_o        (dec_csr),
      .dec_sfence_o     (dec_sfence),
      .dec_segment_o    (dec_segment),
      .dec_op_o         (dec_op),
      .dec_vd_src_o     (dec_vd_src),
      .dec_vd_acc_o     (dec_vd_acc),
      .dec_opsrc_o      (dec_opsrc),
      .dec_uimm_o       (dec_uimm),
      .dec_v0_v_o       (dec_v0_v),
      .dec_vd_kind_o    (dec_vd_kind),
      .dec_vd_aux_o     (dec_vd_aux),
      .dec_vd_dst_o     (dec_vd_dst),
      .dec_vs1_kind_o   (dec_vs1_kind),
      .dec_vs1_aux_o    (dec_vs1_aux),
      .dec_vs2_kind_o   (dec_vs2_kind),
      .dec_vs2_aux_o    (dec_vs2_aux),
      .dec_wide_o       (dec_wide),
      .dec_fp_o         (dec_fp),
      .dec_fp_width_o   (dec_fp_width),
      .dec_forbid_vs1_o (dec_forbid_vs1),
      .dec_forbid_vs2_o (dec_forbid_vs2),
      .dec_forbid_v0_o  (dec_forbid_v0),
      .dec_mem_eew_o    (dec_mem_eew),
      .dec_mem_mode_o   (dec_mem_mode),
      .dec_mem_nf_o     (dec_mem_nf),
      .dec_mem_st_o     (dec_mem_st),
      .dec_whole_evl_o  (dec_whole_evl),
      .dec_csr_write_o  (dec_csr_write),
      .dec_vstart_zero_o(dec_vstart_zero),
      .dec_fp_red_o     (dec_fp_red),
      .dec_scalar_res_o (dec_scalar_res),
      .dec_late_o       (dec_late),
      .dec_whole_move_o (dec_whole_move),
      .dec_aes_o        (dec_aes)
  );

  // Check legality against the effective vtype and size the groups
  wire        dec_illegal;
  wire [63:0] dec_scalar;
  wire        dec_dst_v;
  wire [ 4:0] dec_dst_cnt;
  wire        dec_dst_mask;
  wire        dec_s1_v;
  wire [ 4:0] dec_s1_cnt;
  wire        dec_s2_v;
  wire [ 4:0] dec_s2_cnt;
  wire        dec_s3_v;
  wire [ 4:0] dec_s3_cnt;
  wire        dec_cfg_vill;
  wire [ 7:0] dec_cfg_vtype;
  wire [ 8:0] dec_cfg_avl_vl;
  wire        dec_cfg_keep_vl;
  wire [ 8:0] dec_cfg_vlmax;
  wire [63:0] dec_csr_operand;

  kdy_dsp_chk u_chk (
      .chk_insn_i       (head_insn[31:14]),
      .chk_vd_i         (head_insn[11:7]),
      .chk_rs1_i        (dq_head[Q_RS1+:64]),
      .chk_rs2_i        (dq_head[Q_RS2+:64]),
      .chk_frm_i        (dq_head[Q_FRM+:3]),
      .chk_vill_i       (dec_vill),
      .chk_sew_i        (dec_sew),
      .chk_vlmul_i      (dec_lmul),
      .chk_fixed_bad_i  (dec_fixed_bad),
      .chk_vtype_dep_i  (dec_vtype_dep),
      .chk_built_i      (dec_built),
      .chk_segment_i    (dec_segment),
      .chk_opsrc_i      (dec_opsrc),
      .chk_uimm_i       (dec_uimm),
      .chk_vd_kind_i    (dec_vd_kind),
      .chk_vd_aux_i     (dec_vd_aux),
      .chk_vd_dst_i     (dec_vd_dst),
      .chk_vd_src_i     (dec_vd_src),
      .chk_vd_acc_i     (dec_vd_acc),
      .chk_vs1_kind_i   (dec_vs1_kind),
      .chk_vs1_aux_i    (dec_vs1_aux),
      .chk_vs2_kind_i   (dec_vs2_kind),
      .chk_vs2_aux_i    (dec_vs2_aux),
      .chk_wide_i       (dec_wide),
      .chk_fp_i         (dec_fp),
      .chk_fp_width_i   (dec_fp_width),
      .chk_forbid_vs1_i (dec_forbid_vs1),
      .chk_forbid_vs2_i (dec_forbid_vs2),
      .chk_forbid_v0_i  (dec_forbid_v0),
      .chk_aes_i        (dec_aes),
      .chk_illegal_o    (dec_illegal),
      .chk_scalar_o     (dec_scalar),
      .chk_dst_v_o      (dec_dst_v),
      .chk_dst_cnt_o    (dec_dst_cnt),
      .chk_dst_mask_o   (dec_dst_mask),
      .chk_s1_v_o       (dec_s1_v),
      .chk_s1_cnt_o     (dec_s1_cnt),
      .chk_s2_v_o       (dec_s2_v),
      .chk_s2_cnt_o     (dec_s2_cnt),
      .chk_s3_v_o       (dec_s3_v),
      .chk_s3_cnt_o     (dec_s3_cnt),
      .chk_cfg_vill_o   (dec_cfg_vill),
      .chk_cfg_vtype_o  (dec_cfg_vtype),
      .chk_cfg_avl_vl_o (dec_cfg_avl_vl),
      .chk_cfg_keep_vl_o(dec_cfg_keep_vl),
      .chk_cfg_vlmax_o  (dec_cfg_vlmax),
      .chk_csr_operand_o(dec_csr_operand)
  );

  // Take the top bit of the vror.vi amount from funct6. The check stage
  // sizes every other immediate at five bits.
  wire dec_imm6 = (dec_op == KDY_ALU_ROR) && (dec_opsrc == KDY_OPSRC_VI);
  wire [63:0] dec_operand = {
    dec_scalar[63:6], dec_scalar[5] | (dec_imm6 & head_insn[26]), dec_scalar[4:0]
  };

  // Pack the decode-time fields of the issue bus
  reg [KDY_ISS_W-1:0] dec_bus;
  always @* begin
    dec_bus = {KDY_ISS_W{1'b0}};
    dec_bus[KDY_ISS_OP+:KDY_ISS_OP_W] = dec_op;
    dec_bus[KDY_ISS_OPSRC+:KDY_ISS_OPSRC_W] = dec_opsrc;
    dec_bus[KDY_ISS_VD+:5] = head_insn[11:7];
    dec_bus[KDY_ISS_VS1+:5] = head_insn[19:15];
    dec_bus[KDY_ISS_VS2+:5] = head_insn[24:20];
    dec_bus[KDY_ISS_VM] = head_insn[25];
    dec_bus[KDY_ISS_SEW+:2] = dec_sew;
    dec_bus[KDY_ISS_LMUL+:3] = dec_lmul;
    dec_bus[KDY_ISS_FRM+:3] = dq_head[Q_FRM+:3];
    dec_bus[KDY_ISS_SCALAR+:64] = dec_operand;
    dec_bus[KDY_ISS_RS2+:64] = dq_head[Q_RS2+:64];
    dec_bus[KDY_ISS_DST_V] = dec_dst_v;
    dec_bus[KDY_ISS_DST_BASE+:KDY_EG_W] = {head_insn[11:7], 1'b0};
    dec_bus[KDY_ISS_DST_CNT+:KDY_EGCNT_W] = dec_dst_cnt;
    dec_bus[KDY_ISS_DST_MASK] = dec_dst_mask;
    dec_bus[KDY_ISS_S1_V] = dec_s1_v;
    dec_bus[KDY_ISS_S1_BASE+:KDY_EG_W] = {head_insn[19:15], 1'b0};
    dec_bus[KDY_ISS_S1_CNT+:KDY_EGCNT_W] = dec_s1_cnt;
    dec_bus[KDY_ISS_S2_V] = dec_s2_v;
    dec_bus[KDY_ISS_S2_BASE+:KDY_EG_W] = {head_insn[24:20], 1'b0};
    dec_bus[KDY_ISS_S2_CNT+:KDY_EGCNT_W] = dec_s2_cnt;
    dec_bus[KDY_ISS_S3_V] = dec_s3_v;
    dec_bus[KDY_ISS_S3_BASE+:KDY_EG_W] = {head_insn[11:7], 1'b0};
    dec_bus[KDY_ISS_S3_CNT+:KDY_EGCNT_W] = dec_s3_cnt;
    dec_bus[KDY_ISS_V0_V] = dec_v0_v;
    dec_bus[KDY_ISS_MEM_EEW+:2] = dec_mem_eew;
    dec_bus[KDY_ISS_MEM_MODE+:3] = dec_mem_mode;
    dec_bus[KDY_ISS_MEM_NF+:3] = dec_mem_nf;
    dec_bus[KDY_ISS_MEM_ST] = dec_mem_st;
    dec_bus[KDY_ISS_PRIV+:2] = dq_head[Q_PRIV+:2];
    dec_bus[KDY_ISS_SUM] = dq_head[Q_SUM];
    dec_bus[KDY_ISS_MXR] = dq_head[Q_MXR];
    dec_bus[KDY_ISS_XLATE] = dq_head[Q_XLATE];
    dec_bus[KDY_ISS_ASID+:KDY_ASID_W] = dq_head[Q_ASID+:KDY_ASID_W];
    dec_bus[KDY_ISS_RSP_LATE] = dec_late;
    dec_bus[KDY_ISS_FP_RED] = dec_fp_red;
    dec_bus[KDY_ISS_INSN+:32] = head_insn;
  end

  // Load the issue stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
      iss_illegal_q <= 1'b0;
      iss_vstart_zero_q <= 1'b0;
      iss_cfg_q <= 1'b0;
      iss_csr_q <= 1'b0;
      iss_sfence_q <= 1'b0;
      iss_scalar_res_q <= 1'b0;
      iss_whole_move_q <= 1'b0;
      iss_aes_q <= 1'b0;
      iss_pipe_q <= KDY_PIPE_NONE;
    end else if (kill_i) begin
      iss_valid_q <= 1'b0;
    end else if (iss_load) begin
      iss_valid_q <= 1'b1;
      iss_illegal_q <= dec_illegal;
      iss_vstart_zero_q <= dec_vstart_zero;
      iss_cfg_q <= dec_cfg;
      iss_csr_q <= dec_csr;
      iss_sfence_q <= dec_sfence;
      iss_scalar_res_q <= dec_scalar_res;
      iss_whole_move_q <= dec_whole_move;
      iss_aes_q <= dec_aes;
      iss_pipe_q <= dec_pipe;
    end else if (iss_fire) begin
      iss_valid_q <= 1'b0;
    end
  end

  // Hold the payload without reset, because iss_valid_q qualifies it
  always @(posedge clk_i) begin
    if (iss_load) begin
      iss_bus_q <= dec_bus;
      iss_whole_evl_q <= dec_whole_evl;
      iss_cfg_vill_q <= dec_cfg_vill;
      iss_cfg_vtype_q <= dec_cfg_vtype;
      iss_cfg_avl_vl_q <= dec_cfg_avl_vl;
      iss_cfg_keep_vl_q <= dec_cfg_keep_vl;
      iss_cfg_vlmax_q <= dec_cfg_vlmax;
      iss_csr_write_q <= dec_csr_write;
      iss_csr_operand_q <= dec_csr_operand;
    end
  end

  // Resolve the effective vl and the empty body with live vl and vstart
  wire [2:0] iss_mem_mode = iss_bus_q[KDY_ISS_MEM_MODE+:3];
  wire iss_is_mem = (iss_pipe_q == KDY_PIPE_LDU) || (iss_pipe_q == KDY_PIPE_STU);
  wire [KDY_VL_W-1:0] mask_evl = (arch_vl + 9'd7) >> 3;
  reg [KDY_VL_W-1:0] iss_evl;
  wire [KDY_VL_W-1:0] move_evl = ({6'd0, iss_bus_q[KDY_ISS_INSN+15+:3]} + 9'd1) <<
                                 (3'd5 - {1'b0, iss_bus_q[KDY_ISS_SEW+:2]});

  always @* begin
    iss_evl = arch_vl;
    if (iss_is_mem && iss_mem_mode == KDY_MEM_WHOLE) iss_evl = iss_whole_evl_q;
    if (iss_is_mem && iss_mem_mode == KDY_MEM_MASK) iss_evl = mask_evl;
    if (iss_whole_move_q) iss_evl = move_evl;
  end

  wire iss_body_empty = ({1'b0, arch_vstart} >= iss_evl);

  // Reductions and the mask-scan instructions trap unless vstart is zero, and AES
  // instructions unless vl and vstart are whole element groups. The checks read
  // the live values, which a CSR write or a trim just ahead can still change.
  wire aes_part = (arch_vl[1:0] != 2'b00) || (arch_vstart[1:0] != 2'b00);
  wire iss_illegal = iss_illegal_q || (iss_vstart_zero_q && (arch_vstart != {KDY_VSTART_W{1'b0}})) ||
                     (iss_aes_q && aes_part);

  // A scalar result is read even from an empty body
  wire [2:0] iss_pipe = (iss_illegal || (iss_body_empty && !iss_scalar_res_q)) ? KDY_PIPE_NONE :
                        iss_pipe_q;
  wire iss_csr = !iss_illegal && iss_csr_q;
  wire iss_sfence = !iss_illegal && iss_sfence_q;

  // Gate on room, translation, pending trap and drain
  reg pipe_room;
  always @* begin
    case (iss_pipe)
      KDY_PIPE_ALU: pipe_room = seq_ift_room_i && alu_room_i;
      KDY_PIPE_LDU: pipe_room = seq_ift_room_i && ldu_room_i;
      KDY_PIPE_STU: pipe_room = seq_ift_room_i && stu_room_i;
      KDY_PIPE_FPU: pipe_room = seq_ift_room_i && fpu_room_i;
      KDY_PIPE_PRM: pipe_room = seq_ift_room_i && prm_room_i;
      KDY_PIPE_NONE: pipe_room = 1'b1;
      default: pipe_room = 1'b0;
    endcase
  end

  wire drained = (!iss_csr || seq_ift_empty_i) && (!iss_sfence || (seq_ift_empty_i && stu_stt_empty_i));
  assign iss_fire = iss_valid_q && seq_rq_room_i && pipe_room && drained && !xlt_busy_q &&
                    !trap_pend_q && !kill_i;
  assign dsp_iss_valid_o = iss_fire;

  // Compute the vset result. The rs1 = x0, rd = x0 form reads the live vl, because a
  // fault-only-first trim can land while the vset waits at the gate.
  wire [KDY_VL_W-1:0] cfg_keep_vl = (arch_vl < iss_cfg_vlmax_q) ? arch_vl : iss_cfg_vlmax_q;
  wire [KDY_VL_W-1:0] cfg_new_vl = iss_cfg_keep_vl_q ? cfg_keep_vl : iss_cfg_avl_vl_q;

  // Drive the issue bus with live vl, vstart and vxrm
  always @* begin
    dsp_iss_bus_o = iss_bus_q;
    dsp_iss_bus_o[KDY_ISS_PIPE+:KDY_ISS_PIPE_W] = iss_pipe;
    dsp_iss_bus_o[KDY_ISS_VL+:KDY_VL_W] = arch_vl;
    dsp_iss_bus_o[KDY_ISS_VSTART+:KDY_VSTART_W] = arch_vstart;
    dsp_iss_bus_o[KDY_ISS_VXRM+:2] = arch_vxrm;
    dsp_iss_bus_o[KDY_ISS_MEM_EVL+:KDY_VL_W] = iss_evl;
  end

  // Build the issue-time response
  always @* begin
    dsp_iss_rsp_kind_o = KDY_RSP_DONE;
    dsp_iss_rsp_data_o = 64'd0;
    if (iss_illegal) begin
      dsp_iss_rsp_kind_o = KDY_RSP_TRAP;
      dsp_iss_rsp_data_o = {32'd0, iss_bus_q[KDY_ISS_INSN+:32]};
    end else if (iss_cfg_q) begin
      dsp_iss_rsp_kind_o = KDY_RSP_SCALAR;
      dsp_iss_rsp_data_o = {{(64 - KDY_VL_W) {1'b0}}, cfg_new_vl};
    end else if (iss_csr_q) begin
      dsp_iss_rsp_kind_o = KDY_RSP_SCALAR;
      dsp_iss_rsp_data_o = csr_rdata;
    end else if (iss_scalar_res_q) begin
      dsp_iss_rsp_kind_o = KDY_RSP_SCALAR;
    end
  end

  assign dsp_iss_rsp_cause_o  = KDY_CAUSE_ILLEGAL;
  assign dsp_iss_rsp_vstart_o = arch_vstart;

  // Vector CSR state
  wire pf_csr_write;
  wire vset_fire = iss_fire && !iss_illegal && iss_cfg_q;
  wire csr_fire = iss_fire && iss_csr;
  wire clear_vstart = iss_fire && !iss_illegal && !iss_csr && !iss_sfence;

  kdy_dsp_csr #(
      .VL_W    (KDY_VL_W),
      .VSTART_W(KDY_VSTART_W)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .csr_vset_i        (vset_fire),
      .csr_vset_vill_i   (iss_cfg_vill_q),
      .csr_vset_vtype_i  (iss_cfg_vtype_q),
      .csr_vset_vl_i     (cfg_new_vl),
      .csr_clear_vstart_i(clear_vstart),
      .csr_access_i      (csr_fire),
      .csr_addr_i        (iss_bus_q[KDY_ISS_INSN+20+:12]),
      .csr_op_i          (iss_bus_q[KDY_ISS_INSN+12+:2]),
      .csr_write_i       (iss_csr_write_q),
      .csr_operand_i     (iss_csr_operand_q),
      .csr_rdata_o       (csr_rdata),
      .csr_xlt_done_i    (adr_xlt_done_i),
      .csr_xlt_trap_i    (adr_xlt_trap_i),
      .csr_xlt_trim_i    (adr_xlt_trim_i),
      .csr_xlt_elem_i    (adr_xlt_elem_i),
      .csr_vxsat_set_i   (seq_vxsat_set_i),
      .csr_vill_o        (arch_vill),
      .csr_sew_o         (arch_sew),
      .csr_lmul_o        (arch_lmul),
      .csr_vl_o          (arch_vl),
      .csr_vstart_o      (arch_vstart),
      .csr_vxrm_o        (arch_vxrm),
      .csr_pf_en_o       (dsp_pf_en_o),
      .csr_pf_dist_o     (dsp_pf_dist_o),
      .csr_pf_size_o     (dsp_pf_size_o),
      .csr_pf_base_o     (dsp_pf_base_o),
      .csr_pf_write_o    (pf_csr_write)
  );

  // Track translation and the pending trap
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlt_busy_q  <= 1'b0;
      xlt_load_q  <= 1'b0;
      trap_pend_q <= 1'b0;
    end else begin
      if (iss_fire && iss_is_mem && iss_pipe != KDY_PIPE_NONE) begin
        xlt_busy_q <= 1'b1;
        xlt_load_q <= (iss_pipe == KDY_PIPE_LDU);
      end else if (adr_xlt_done_i) begin
        xlt_busy_q <= 1'b0;
      end

      if (kill_i) trap_pend_q <= 1'b0;
      else if ((iss_fire && iss_illegal) || (adr_xlt_done_i && adr_xlt_trap_i)) trap_pend_q <= 1'b1;
    end
  end

  // Report pending memory instructions, sfence and idle
  wire iss_ld = iss_valid_q && (iss_pipe_q == KDY_PIPE_LDU);
  wire iss_st = iss_valid_q && (iss_pipe_q == KDY_PIPE_STU);
  assign dsp_pend_ld_o = (dsp_accept && push_load) || dq_any_load || iss_ld || (xlt_busy_q && xlt_load_q);
  assign dsp_pend_st_o = (dsp_accept && push_store) || dq_any_store || iss_st || (xlt_busy_q && !xlt_load_q);
  assign dsp_sfence_o = iss_fire && iss_sfence;

  // Flush the prefetcher on every kdypf write and every sfence.vma
  assign dsp_pf_flush_o = pf_csr_write || dsp_sfence_o;
  assign dsp_idle_o = dq_empty && !iss_valid_q && !xlt_busy_q;

endmodule
