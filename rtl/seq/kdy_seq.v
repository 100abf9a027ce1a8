// Sequencer and scoreboard

module kdy_seq (
    clk_i,
    rst_ni,
    dsp_iss_valid_i,
    dsp_iss_bus_i,
    dsp_iss_rsp_kind_i,
    dsp_iss_rsp_data_i,
    dsp_iss_rsp_cause_i,
    dsp_iss_rsp_vstart_i,
    seq_iss_id_o,
    seq_alu_valid_o,
    seq_ldu_valid_o,
    seq_stu_valid_o,
    seq_fpu_valid_o,
    seq_prm_valid_o,
    seq_adr_valid_o,
    seq_rq_room_o,
    seq_ift_room_o,
    seq_ift_empty_o,
    seq_idle_o,
    seq_vxsat_set_o,
    rsp_valid_o,
    rsp_ready_i,
    rsp_kind_o,
    rsp_scalar_o,
    rsp_fflags_o,
    rsp_vxsat_o,
    rsp_cause_o,
    rsp_tval_o,
    rsp_vstart_o,
    chk_valid_i,
    chk_id_i,
    chk_eg_i,
    chk_write_i,
    chk_ok_o,
    fpu_age_id_i,
    fpu_age_ok_o,
    prm_age_id_i,
    prm_age_ok_o,
    alu_dst_upd_valid_i,
    alu_dst_upd_id_i,
    alu_dst_upd_prog_i,
    ldu_dst_upd_valid_i,
    ldu_dst_upd_id_i,
    ldu_dst_upd_prog_i,
    fpu_dst_upd_valid_i,
    fpu_dst_upd_id_i,
    fpu_dst_upd_prog_i,
    prm_dst_upd_valid_i,
    prm_dst_upd_id_i,
    prm_dst_upd_prog_i,
    alu_src_upd_valid_i,
    alu_src_upd_id_i,
    alu_src_upd_prog_i,
    stu_src_upd_valid_i,
    stu_src_upd_id_i,
    stu_src_upd_prog_i,
    adr_src_upd_valid_i,
    adr_src_upd_id_i,
    adr_src_upd_prog_i,
    fpu_src_upd_valid_i,
    fpu_src_upd_id_i,
    fpu_src_upd_prog_i,
    prm_src_upd_valid_i,
    prm_src_upd_id_i,
    prm_src_upd_prog_i,
    alu_done_valid_i,
    alu_done_id_i,
    alu_done_vxsat_i,
    ldu_done_valid_i,
    ldu_done_id_i,
    stu_done_valid_i,
    stu_done_id_i,
    fpu_done_valid_i,
    fpu_done_id_i,
    fpu_done_fflags_i,
    prm_done_valid_i,
    prm_done_id_i,
    prm_done_fflags_i,
    prm_done_scalar_i,
    adr_xlt_done_i,
    adr_xlt_id_i,
    adr_xlt_trap_i,
    adr_xlt_cause_i,
    adr_xlt_tval_i,
    adr_xlt_elem_i,
    adr_xlt_trim_i
);

  // Each module uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Size the in-flight table and the check ports, which only the formal proof lowers
  parameter IFT_DEPTH = KDY_IFT_DEPTH;
  parameter SB_PORTS = KDY_SB_PORTS;

  localparam IFT_IDX_W = $clog2(IFT_DEPTH);
  localparam IFT_ID_W = IFT_IDX_W + 1;

  localparam BOUND_W = KDY_EG_W + 1;
  localparam VEC_SRCS = 3;
  localparam GROUPS_W = IFT_DEPTH * BOUND_W;
  localparam SRC_GROUPS_W = IFT_DEPTH * KDY_SRCS * BOUND_W;

  input wire clk_i;
  input wire rst_ni;

  input wire dsp_iss_valid_i;
  // The sequencer reads only the pipe, group, response and FP_RED fields of
  // the bus, and the memory shape of segment loads.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] dsp_iss_rsp_kind_i;
  input wire [63:0] dsp_iss_rsp_data_i;
  input wire [4:0] dsp_iss_rsp_cause_i;
  input wire [KDY_VSTART_W-1:0] dsp_iss_rsp_vstart_i;
  output wire [IFT_ID_W-1:0] seq_iss_id_o;
  output wire seq_alu_valid_o;
  output wire seq_ldu_valid_o;
  output wire seq_stu_valid_o;
  output wire seq_fpu_valid_o;
  output wire seq_prm_valid_o;
  output wire seq_adr_valid_o;

  output wire seq_rq_room_o;
  output wire seq_ift_room_o;
  output wire seq_ift_empty_o;
  output wire seq_idle_o;
  output wire seq_vxsat_set_o;

  output wire rsp_valid_o;
  input wire rsp_ready_i;
  output wire [1:0] rsp_kind_o;
  output wire [63:0] rsp_scalar_o;
  output wire [4:0] rsp_fflags_o;
  output wire rsp_vxsat_o;
  output wire [4:0] rsp_cause_o;
  output wire [63:0] rsp_tval_o;
  output wire [KDY_VSTART_W-1:0] rsp_vstart_o;

  input wire [SB_PORTS-1:0] chk_valid_i;
  input wire [SB_PORTS*IFT_ID_W-1:0] chk_id_i;
  input wire [SB_PORTS*KDY_EG_W-1:0] chk_eg_i;
  input wire [SB_PORTS-1:0] chk_write_i;
  output wire [SB_PORTS-1:0] chk_ok_o;

  input wire [IFT_ID_W-1:0] fpu_age_id_i;
  output wire fpu_age_ok_o;
  input wire [IFT_ID_W-1:0] prm_age_id_i;
  output wire prm_age_ok_o;

  input wire alu_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] alu_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] alu_dst_upd_prog_i;
  input wire ldu_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] ldu_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] ldu_dst_upd_prog_i;
  input wire fpu_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] fpu_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] fpu_dst_upd_prog_i;
  input wire prm_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] prm_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] prm_dst_upd_prog_i;
  input wire [KDY_SRCS-1:0] alu_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] alu_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] alu_src_upd_prog_i;
  input wire stu_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] stu_src_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] stu_src_upd_prog_i;
  input wire [KDY_SRCS-1:0] adr_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] adr_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] adr_src_upd_prog_i;
  input wire [KDY_SRCS-1:0] fpu_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] fpu_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] fpu_src_upd_prog_i;
  input wire [KDY_SRCS-1:0] prm_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] prm_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] prm_src_upd_prog_i;

  input wire alu_done_valid_i;
  input wire [IFT_ID_W-1:0] alu_done_id_i;
  input wire alu_done_vxsat_i;
  input wire ldu_done_valid_i;
  input wire [IFT_ID_W-1:0] ldu_done_id_i;
  input wire stu_done_valid_i;
  input wire [IFT_ID_W-1:0] stu_done_id_i;
  input wire fpu_done_valid_i;
  input wire [IFT_ID_W-1:0] fpu_done_id_i;
  input wire [4:0] fpu_done_fflags_i;
  input wire prm_done_valid_i;
  input wire [IFT_ID_W-1:0] prm_done_id_i;
  input wire [4:0] prm_done_fflags_i;
  input wire [63:0] prm_done_scalar_i;

  input wire adr_xlt_done_i;
  input wire [IFT_ID_W-1:0] adr_xlt_id_i;
  input wire adr_xlt_trap_i;
  input wire [4:0] adr_xlt_cause_i;
  input wire [63:0] adr_xlt_tval_i;
  input wire [KDY_VSTART_W-1:0] adr_xlt_elem_i;
  // A trim finishes like a clean translation, and dispatch takes the new vl.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire adr_xlt_trim_i;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [      KDY_ISS_PIPE_W-1:0] iss_pipe;
  wire                            iss_mem;
  wire                            iss_late;
  wire                            iss_vector;
  wire                            iss_alloc;
  wire                            iss_final;
  wire                            iss_fpu;
  wire                            iss_fp_red;
  wire [                     1:0] iss_kind;
  wire [            VEC_SRCS-1:0] iss_src_v;
  wire [   VEC_SRCS*KDY_EG_W-1:0] iss_src_base;
  wire [VEC_SRCS*KDY_EGCNT_W-1:0] iss_src_cnt;
  wire [         KDY_EGCNT_W-1:0] iss_dst_rows;
  wire [        KDY_RQ_IDX_W-1:0] rq_tail;
  wire                            rq_empty;
  wire                            ift_empty;
  wire [        KDY_RQ_IDX_W-1:0] xlt_slot;
  wire                            late_alu_done;
  wire [        KDY_RQ_IDX_W-1:0] late_alu_slot;
  wire                            late_fpu_done;
  wire [        KDY_RQ_IDX_W-1:0] late_fpu_slot;
  wire                            late_prm_done;
  wire [        KDY_RQ_IDX_W-1:0] late_prm_slot;
  wire [       IFT_DEPTH-1:0] entry_live;
  wire [       IFT_DEPTH-1:0] entry_wrap;
  wire [       IFT_DEPTH-1:0] entry_fpu;
  wire [       IFT_DEPTH-1:0] entry_fp_red;
  wire [            GROUPS_W-1:0] entry_dst_next;
  wire [            GROUPS_W-1:0] entry_dst_end;
  wire [IFT_DEPTH*KDY_EGCNT_W-1:0] entry_dst_rows;
  wire [IFT_DEPTH*KDY_EGCNT_W-1:0] entry_dst_row;
  wire [        SRC_GROUPS_W-1:0] entry_src_next;
  wire [        SRC_GROUPS_W-1:0] entry_src_end;

  // Decode the issue
  assign iss_pipe = dsp_iss_bus_i[KDY_ISS_PIPE+:KDY_ISS_PIPE_W];
  assign iss_mem = (iss_pipe == KDY_PIPE_LDU) | (iss_pipe == KDY_PIPE_STU);
  assign iss_late = dsp_iss_bus_i[KDY_ISS_RSP_LATE] & ~iss_mem;
  assign iss_vector = iss_pipe != KDY_PIPE_NONE;
  assign iss_alloc = dsp_iss_valid_i & iss_vector;
  assign iss_final = ~iss_vector | (~iss_late & ~iss_mem);
  assign iss_kind = (iss_vector & (dsp_iss_rsp_kind_i != KDY_RSP_SCALAR)) ? KDY_RSP_DONE :
                    dsp_iss_rsp_kind_i;
  assign iss_fpu = iss_pipe == KDY_PIPE_FPU;
  assign iss_fp_red = (iss_pipe == KDY_PIPE_PRM) & dsp_iss_bus_i[KDY_ISS_FP_RED];

  // Size the row mask of a segment load, whose fields each span a power of two EGs
  wire [2:0] iss_mem_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  wire [2:0] iss_mem_nf = dsp_iss_bus_i[KDY_ISS_MEM_NF+:3];
  wire [1:0] iss_mem_eew = dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2];
  wire [1:0] iss_sew = dsp_iss_bus_i[KDY_ISS_SEW+:2];
  wire [2:0] iss_lmul = dsp_iss_bus_i[KDY_ISS_LMUL+:3];
  wire iss_index = (iss_mem_mode == KDY_MEM_IDX_UNO) | (iss_mem_mode == KDY_MEM_IDX_ORD);
  wire [3:0] iss_lmul_bias = iss_lmul[2] ? {1'b0, iss_lmul} - 4'd5 : {1'b0, iss_lmul} + 4'd3;
  wire [3:0] iss_data_bias = iss_index ? iss_lmul_bias : iss_lmul_bias + {2'd0, iss_mem_eew} - {2'd0, iss_sew};
  wire [3:0] iss_field_shift = (iss_data_bias > 4'd3) ? iss_data_bias - 4'd3 : 4'd0;
  wire iss_segment = (iss_pipe == KDY_PIPE_LDU) & (iss_mem_nf != 3'd0) & (iss_mem_mode != KDY_MEM_WHOLE);
  assign iss_dst_rows = iss_segment ? (5'd2 << iss_field_shift) - 5'd1 : 5'd0;

  assign iss_src_v = {
    dsp_iss_bus_i[KDY_ISS_S3_V], dsp_iss_bus_i[KDY_ISS_S2_V], dsp_iss_bus_i[KDY_ISS_S1_V]
  };
  assign iss_src_base = {
    dsp_iss_bus_i[KDY_ISS_S3_BASE+:KDY_EG_W],
    dsp_iss_bus_i[KDY_ISS_S2_BASE+:KDY_EG_W],
    dsp_iss_bus_i[KDY_ISS_S1_BASE+:KDY_EG_W]
  };
  assign iss_src_cnt = {
    dsp_iss_bus_i[KDY_ISS_S3_CNT+:KDY_EGCNT_W],
    dsp_iss_bus_i[KDY_ISS_S2_CNT+:KDY_EGCNT_W],
    dsp_iss_bus_i[KDY_ISS_S1_CNT+:KDY_EGCNT_W]
  };

  // Route the issue to its pipes
  assign seq_alu_valid_o = dsp_iss_valid_i & (iss_pipe == KDY_PIPE_ALU);
  assign seq_ldu_valid_o = dsp_iss_valid_i & (iss_pipe == KDY_PIPE_LDU);
  assign seq_stu_valid_o = dsp_iss_valid_i & (iss_pipe == KDY_PIPE_STU);
  assign seq_fpu_valid_o = dsp_iss_valid_i & (iss_pipe == KDY_PIPE_FPU);
  assign seq_prm_valid_o = dsp_iss_valid_i & (iss_pipe == KDY_PIPE_PRM);
  assign seq_adr_valid_o = dsp_iss_valid_i & iss_mem;

  kdy_seq_rspq u_rspq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (dsp_iss_valid_i),
      .push_final_i (iss_final),
      .push_kind_i  (iss_kind),
      .push_data_i  (dsp_iss_rsp_data_i),
      .push_cause_i (dsp_iss_rsp_cause_i),
      .push_vstart_i(dsp_iss_rsp_vstart_i),
      .push_slot_o  (rq_tail),
      .rq_room_o    (seq_rq_room_o),
      .rq_empty_o   (rq_empty),
      .xlt_done_i   (adr_xlt_done_i),
      .xlt_slot_i   (xlt_slot),
      .xlt_trap_i   (adr_xlt_trap_i),
      .xlt_cause_i  (adr_xlt_cause_i),
      .xlt_tval_i   (adr_xlt_tval_i),
      .xlt_elem_i   (adr_xlt_elem_i),
      .late_alu_done_i  (late_alu_done),
      .late_alu_slot_i  (late_alu_slot),
      .late_alu_vxsat_i (alu_done_vxsat_i),
      .late_fpu_done_i  (late_fpu_done),
      .late_fpu_slot_i  (late_fpu_slot),
      .late_fpu_fflags_i(fpu_done_fflags_i),
      .late_prm_done_i  (late_prm_done),
      .late_prm_slot_i  (late_prm_slot),
      .late_prm_fflags_i(prm_done_fflags_i),
      .late_prm_scalar_i(prm_done_scalar_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_kind_o   (rsp_kind_o),
      .rsp_scalar_o (rsp_scalar_o),
      .rsp_vxsat_o  (rsp_vxsat_o),
      .rsp_fflags_o (rsp_fflags_o),
      .rsp_cause_o  (rsp_cause_o),
      .rsp_tval_o   (rsp_tval_o),
      .rsp_vstart_o (rsp_vstart_o)
  );

  kdy_seq_ift #(
      .IFT_DEPTH(IFT_DEPTH)
  ) u_ift (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (iss_alloc),
      .alloc_dst_v_i      (dsp_iss_bus_i[KDY_ISS_DST_V]),
      .alloc_dst_base_i   (dsp_iss_bus_i[KDY_ISS_DST_BASE+:KDY_EG_W]),
      .alloc_dst_cnt_i    (dsp_iss_bus_i[KDY_ISS_DST_CNT+:KDY_EGCNT_W]),
      .alloc_dst_rows_i   (iss_dst_rows),
      .alloc_src_v_i      (iss_src_v),
      .alloc_src_base_i   (iss_src_base),
      .alloc_src_cnt_i    (iss_src_cnt),
      .alloc_v0_v_i       (dsp_iss_bus_i[KDY_ISS_V0_V]),
      .alloc_late_i       (iss_late),
      .alloc_fpu_i        (iss_fpu),
      .alloc_fp_red_i     (iss_fp_red),
      .alloc_slot_i       (rq_tail),
      .alloc_id_o         (seq_iss_id_o),
      .ift_room_o         (seq_ift_room_o),
      .ift_empty_o        (ift_empty),
      .alu_dst_upd_valid_i(alu_dst_upd_valid_i),
      .alu_dst_upd_id_i   (alu_dst_upd_id_i),
      .alu_dst_upd_prog_i (alu_dst_upd_prog_i),
      .ldu_dst_upd_valid_i(ldu_dst_upd_valid_i),
      .ldu_dst_upd_id_i   (ldu_dst_upd_id_i),
      .ldu_dst_upd_prog_i (ldu_dst_upd_prog_i),
      .fpu_dst_upd_valid_i(fpu_dst_upd_valid_i),
      .fpu_dst_upd_id_i   (fpu_dst_upd_id_i),
      .fpu_dst_upd_prog_i (fpu_dst_upd_prog_i),
      .prm_dst_upd_valid_i(prm_dst_upd_valid_i),
      .prm_dst_upd_id_i   (prm_dst_upd_id_i),
      .prm_dst_upd_prog_i (prm_dst_upd_prog_i),
      .alu_src_upd_valid_i(alu_src_upd_valid_i),
      .alu_src_upd_id_i   (alu_src_upd_id_i),
      .alu_src_upd_prog_i (alu_src_upd_prog_i),
      .stu_src_upd_valid_i(stu_src_upd_valid_i),
      .stu_src_upd_id_i   (stu_src_upd_id_i),
      .stu_src_upd_prog_i (stu_src_upd_prog_i),
      .adr_src_upd_valid_i(adr_src_upd_valid_i),
      .adr_src_upd_id_i   (adr_src_upd_id_i),
      .adr_src_upd_prog_i (adr_src_upd_prog_i),
      .fpu_src_upd_valid_i(fpu_src_upd_valid_i),
      .fpu_src_upd_id_i   (fpu_src_upd_id_i),
      .fpu_src_upd_prog_i (fpu_src_upd_prog_i),
      .prm_src_upd_valid_i(prm_src_upd_valid_i),
      .prm_src_upd_id_i   (prm_src_upd_id_i),
      .prm_src_upd_prog_i (prm_src_upd_prog_i),
      .alu_done_valid_i   (alu_done_valid_i),
      .alu_done_id_i      (alu_done_id_i),
      .ldu_done_valid_i   (ldu_done_valid_i),
      .ldu_done_id_i      (ldu_done_id_i),
      .stu_done_valid_i   (stu_done_valid_i),
      .stu_done_id_i      (stu_done_id_i),
      .fpu_done_valid_i   (fpu_done_valid_i),
      .fpu_done_id_i      (fpu_done_id_i),
      .prm_done_valid_i   (prm_done_valid_i),
      .prm_done_id_i      (prm_done_id_i),
      .xlt_id_i           (adr_xlt_id_i),
      .xlt_slot_o         (xlt_slot),
      .late_alu_done_o    (late_alu_done),
      .late_alu_slot_o    (late_alu_slot),
      .late_fpu_done_o    (late_fpu_done),
      .late_fpu_slot_o    (late_fpu_slot),
      .late_prm_done_o    (late_prm_done),
      .late_prm_slot_o    (late_prm_slot),
      .entry_live_o       (entry_live),
      .entry_wrap_o       (entry_wrap),
      .entry_fpu_o        (entry_fpu),
      .entry_fp_red_o     (entry_fp_red),
      .entry_dst_next_o   (entry_dst_next),
      .entry_dst_end_o    (entry_dst_end),
      .entry_dst_rows_o   (entry_dst_rows),
      .entry_dst_row_o    (entry_dst_row),
      .entry_src_next_o   (entry_src_next),
      .entry_src_end_o    (entry_src_end)
  );

  genvar p;
  generate
    for (p = 0; p < SB_PORTS; p = p + 1) begin : g_chk
      kdy_seq_chk #(
          .IFT_DEPTH(IFT_DEPTH)
      ) u_chk (
          .chk_valid_i     (chk_valid_i[p]),
          .chk_id_i        (chk_id_i[p*IFT_ID_W+:IFT_ID_W]),
          .chk_eg_i        (chk_eg_i[p*KDY_EG_W+:KDY_EG_W]),
          .chk_write_i     (chk_write_i[p]),
          .chk_ok_o        (chk_ok_o[p]),
          .entry_live_i    (entry_live),
          .entry_wrap_i    (entry_wrap),
          .entry_dst_next_i(entry_dst_next),
          .entry_dst_end_i (entry_dst_end),
          .entry_dst_rows_i(entry_dst_rows),
          .entry_dst_row_i (entry_dst_row),
          .entry_src_next_i(entry_src_next),
          .entry_src_end_i (entry_src_end)
      );
    end
  endgenerate

  // Order the FP lanes by age
  kdy_seq_age #(
      .IFT_DEPTH(IFT_DEPTH)
  ) u_fpu_age (
      .age_id_i    (fpu_age_id_i),
      .age_ok_o    (fpu_age_ok_o),
      .entry_wrap_i(entry_wrap),
      .entry_busy_i(entry_live & entry_fp_red)
  );

  kdy_seq_age #(
      .IFT_DEPTH(IFT_DEPTH)
  ) u_prm_age (
      .age_id_i    (prm_age_id_i),
      .age_ok_o    (prm_age_ok_o),
      .entry_wrap_i(entry_wrap),
      .entry_busy_i(entry_live & entry_fpu)
  );

  // Report status
  assign seq_ift_empty_o = ift_empty;
  assign seq_idle_o      = rq_empty & ift_empty;
  assign seq_vxsat_set_o = alu_done_valid_i & alu_done_vxsat_i;

endmodule
