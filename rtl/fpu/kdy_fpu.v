// FP pipe

module kdy_fpu (
    clk_i,
    rst_ni,
    seq_fpu_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    fpu_room_o,
    fpu_chk_valid_o,
    fpu_chk_id_o,
    fpu_chk_eg_o,
    fpu_chk_write_o,
    fpu_chk_ok_i,
    fpu_rd_req_o,
    fpu_rd_eg_o,
    fpu_rd_gnt_i,
    fpu_rd_data_i,
    fpu_wr_req_o,
    fpu_wr_eg_o,
    fpu_wr_data_o,
    fpu_wr_be_o,
    fpu_wr_gnt_i,
    vrf_v0_i,
    fpu_dst_upd_valid_o,
    fpu_dst_upd_id_o,
    fpu_dst_upd_prog_o,
    fpu_src_upd_valid_o,
    fpu_src_upd_id_o,
    fpu_src_upd_prog_o,
    fpu_done_valid_o,
    fpu_done_id_o,
    fpu_done_fflags_o,
    fpu_idle_o,
    fpu_age_id_o,
    fpu_age_ok_i,
    prm_fpu_req_valid_i,
    fpu_prm_req_ready_o,
    prm_fpu_req_op_i,
    prm_fpu_req_dbl_i,
    prm_fpu_req_rm_i,
    prm_fpu_req_a_i,
    prm_fpu_req_b_i,
    fpu_prm_rsp_valid_o,
    fpu_prm_rsp_data_o,
    fpu_prm_rsp_flags_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  `include "kdy_fpu.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire seq_fpu_valid_i;
  input wire [KDY_IFT_ID_W-1:0] seq_iss_id_i;
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  output wire fpu_room_o;
  output wire [4:0] fpu_chk_valid_o;
  output wire [5*KDY_IFT_ID_W-1:0] fpu_chk_id_o;
  output wire [5*KDY_EG_W-1:0] fpu_chk_eg_o;
  output wire [4:0] fpu_chk_write_o;
  input wire [4:0] fpu_chk_ok_i;
  output wire [2:0] fpu_rd_req_o;
  output wire [3*KDY_EG_W-1:0] fpu_rd_eg_o;
  input wire [2:0] fpu_rd_gnt_i;
  input wire [3*KDY_DLEN-1:0] fpu_rd_data_i;
  output wire fpu_wr_req_o;
  output wire [KDY_EG_W-1:0] fpu_wr_eg_o;
  output wire [KDY_DLEN-1:0] fpu_wr_data_o;
  output wire [KDY_EG_BYTES-1:0] fpu_wr_be_o;
  input wire fpu_wr_gnt_i;
  input wire [KDY_VLEN-1:0] vrf_v0_i;
  output wire fpu_dst_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] fpu_dst_upd_id_o;
  output wire [KDY_EGCNT_W-1:0] fpu_dst_upd_prog_o;
  output wire [KDY_SRCS-1:0] fpu_src_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] fpu_src_upd_id_o;
  output wire [KDY_SRCS*KDY_EGCNT_W-1:0] fpu_src_upd_prog_o;
  output wire fpu_done_valid_o;
  output wire [KDY_IFT_ID_W-1:0] fpu_done_id_o;
  output wire [4:0] fpu_done_fflags_o;
  output wire fpu_idle_o;
  output wire [KDY_IFT_ID_W-1:0] fpu_age_id_o;
  input wire fpu_age_ok_i;
  input wire prm_fpu_req_valid_i;
  output wire fpu_prm_req_ready_o;
  input wire [1:0] prm_fpu_req_op_i;
  input wire prm_fpu_req_dbl_i;
  input wire [2:0] prm_fpu_req_rm_i;
  input wire [63:0] prm_fpu_req_a_i;
  input wire [63:0] prm_fpu_req_b_i;
  output wire fpu_prm_rsp_valid_o;
  output wire [63:0] fpu_prm_rsp_data_o;
  output wire [4:0] fpu_prm_rsp_flags_o;

  localparam IDX_W = 4;
  localparam PROG_W = KDY_EGCNT_W;
  localparam ID_W = KDY_IFT_ID_W;
  localparam EG_W = KDY_EG_W;
  localparam DATA_W = KDY_DLEN;

  // Local check ports
  localparam CHK_A = 0;
  localparam CHK_B = 1;
  localparam CHK_C = 2;
  localparam CHK_V0 = 3;
  localparam CHK_W = 4;

  // Conversion code of the reduction widen request (vfwcvt.f.f.v)
  localparam [4:0] CVT_WIDEN_FF = 5'b01100;

  // Split the issued instruction
  wire [31:0] iss_insn = dsp_iss_bus_i[KDY_ISS_INSN+:32];
  wire [5:0] iss_f6 = iss_insn[31:26];
  wire [4:0] iss_code = iss_insn[19:15];
  wire iss_vv = (dsp_iss_bus_i[KDY_ISS_OPSRC+:KDY_ISS_OPSRC_W] == KDY_OPSRC_VV);
  wire iss_vm = dsp_iss_bus_i[KDY_ISS_VM];
  wire [1:0] iss_sew = dsp_iss_bus_i[KDY_ISS_SEW+:2];
  wire [7:0] iss_vl = dsp_iss_bus_i[KDY_ISS_VL+:8];
  wire [7:0] iss_vstart = dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
  wire [2:0] iss_frm = dsp_iss_bus_i[KDY_ISS_FRM+:3];
  wire [63:0] iss_scalar = dsp_iss_bus_i[KDY_ISS_SCALAR+:64];
  wire [EG_W-1:0] iss_dst_base = dsp_iss_bus_i[KDY_ISS_DST_BASE+:EG_W];
  wire [EG_W-1:0] iss_s1_base = dsp_iss_bus_i[KDY_ISS_S1_BASE+:EG_W];
  wire [EG_W-1:0] iss_s2_base = dsp_iss_bus_i[KDY_ISS_S2_BASE+:EG_W];

  // Decode the operation
  wire [1:0] iss_unit;
  wire [3:0] iss_op;
  wire [1:0] iss_mode;
  wire [1:0] iss_route;
  wire iss_neg_a;
  wire iss_neg_c;
  wire iss_swap;
  wire iss_sqrt;
  wire iss_a_narrow;
  wire iss_b_narrow;
  wire iss_wide;
  wire iss_dst_narrow;
  wire iss_mask_dst;
  wire iss_need_a;
  wire iss_need_b;
  wire iss_need_c;

  kdy_fpu_dec u_dec (
      .dec_f6_i        (iss_f6),
      .dec_code_i      (iss_code),
      .dec_vv_i        (iss_vv),
      .dec_vm_i        (iss_vm),
      .dec_unit_o      (iss_unit),
      .dec_op_o        (iss_op),
      .dec_mode_o      (iss_mode),
      .dec_route_o     (iss_route),
      .dec_neg_a_o     (iss_neg_a),
      .dec_neg_c_o     (iss_neg_c),
      .dec_swap_o      (iss_swap),
      .dec_sqrt_o      (iss_sqrt),
      .dec_a_narrow_o  (iss_a_narrow),
      .dec_b_narrow_o  (iss_b_narrow),
      .dec_wide_o      (iss_wide),
      .dec_dst_narrow_o(iss_dst_narrow),
      .dec_mask_dst_o  (iss_mask_dst),
      .dec_need_a_o    (iss_need_a),
      .dec_need_b_o    (iss_need_b),
      .dec_need_c_o    (iss_need_c)
  );
  wire [1:0] iss_ulog = iss_sew + {1'b0, iss_wide};

  // Micro-ops cover four elements at 32 bits and two at 64 bits
  wire [7:0] iss_vl_m1 = iss_vl - 1'b1;
  wire iss_pair = (iss_ulog == 2'd2);
  wire [IDX_W-1:0] iss_first = iss_pair ? iss_vstart[5:2] : iss_vstart[4:1];
  wire [IDX_W-1:0] iss_last = iss_pair ? iss_vl_m1[5:2] : iss_vl_m1[4:1];
  wire [1:0] iss_first_low = iss_pair ? iss_vstart[1:0] : {1'b0, iss_vstart[0]};
  wire [1:0] iss_last_low = iss_pair ? iss_vl_m1[1:0] : {1'b0, iss_vl_m1[0]};
  wire [IDX_W-1:0] iss_a_first = iss_a_narrow ? (iss_first >> 1) : iss_first;
  wire [IDX_W-1:0] iss_b_first = iss_b_narrow ? (iss_first >> 1) : iss_first;
  wire [IDX_W-1:0] iss_c_first = iss_mask_dst ? {IDX_W{1'b0}} : iss_first;

  // A binary32 scalar that is not NaN-boxed reads as the canonical NaN
  wire [31:0] iss_scalar_s = (&iss_scalar[63:32]) ? iss_scalar[31:0] : KDY_FPU_QNAN_S;

  // Pipe queue
  reg [1:0] pq_valid_q;
  reg pq_head_q;
  reg pq_tail_q;
  reg [ID_W-1:0] pq_id_q[0:1];
  reg [1:0] pq_unit_q[0:1];
  reg [3:0] pq_op_q[0:1];
  reg [1:0] pq_mode_q[0:1];
  reg [1:0] pq_route_q[0:1];
  reg [1:0] pq_neg_q[0:1];
  reg pq_swap_q[0:1];
  reg pq_sqrt_q[0:1];
  reg pq_vv_q[0:1];
  reg pq_vm_q[0:1];
  reg [1:0] pq_sew_q[0:1];
  reg [1:0] pq_ulog_q[0:1];
  reg [4:0] pq_code_q[0:1];
  reg [2:0] pq_rm_q[0:1];
  reg [63:0] pq_scalar_q[0:1];
  reg [EG_W-1:0] pq_dst_base_q[0:1];
  reg [EG_W-1:0] pq_s1_base_q[0:1];
  reg [EG_W-1:0] pq_s2_base_q[0:1];
  reg [IDX_W-1:0] pq_first_q[0:1];
  reg [IDX_W-1:0] pq_last_q[0:1];
  reg [1:0] pq_first_low_q[0:1];
  reg [1:0] pq_last_low_q[0:1];
  reg [1:0] pq_a_narrow_q;
  reg [1:0] pq_b_narrow_q;
  reg [1:0] pq_dst_narrow_q;
  reg [1:0] pq_mask_dst_q;
  reg [1:0] pq_need_a_q;
  reg [1:0] pq_need_b_q;
  reg [1:0] pq_need_c_q;
  reg [1:0] pq_need_v0_q;

  wire done_fire;

  assign fpu_room_o = ~(pq_valid_q[0] & pq_valid_q[1]);
  assign fpu_idle_o = ~(pq_valid_q[0] | pq_valid_q[1]);

  // Track occupancy
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_valid_q <= 2'b00;
      pq_head_q <= 1'b0;
      pq_tail_q <= 1'b0;
      pq_a_narrow_q <= 2'b00;
      pq_b_narrow_q <= 2'b00;
      pq_dst_narrow_q <= 2'b00;
      pq_mask_dst_q <= 2'b00;
      pq_need_a_q <= 2'b00;
      pq_need_b_q <= 2'b00;
      pq_need_c_q <= 2'b00;
      pq_need_v0_q <= 2'b00;
    end else begin
      if (done_fire) begin
        pq_valid_q[pq_head_q] <= 1'b0;
        pq_head_q <= ~pq_head_q;
      end
      if (seq_fpu_valid_i) begin
        pq_valid_q[pq_tail_q] <= 1'b1;
        pq_tail_q <= ~pq_tail_q;
        pq_a_narrow_q[pq_tail_q] <= iss_a_narrow;
        pq_b_narrow_q[pq_tail_q] <= iss_b_narrow;
        pq_dst_narrow_q[pq_tail_q] <= iss_dst_narrow;
        pq_mask_dst_q[pq_tail_q] <= iss_mask_dst;
        pq_need_a_q[pq_tail_q] <= iss_need_a;
        pq_need_b_q[pq_tail_q] <= iss_need_b;
        pq_need_c_q[pq_tail_q] <= iss_need_c;
        pq_need_v0_q[pq_tail_q] <= ~iss_vm;
      end
    end
  end

  // Hold the instruction fields
  always @(posedge clk_i) begin
    if (seq_fpu_valid_i) begin
      pq_id_q[pq_tail_q] <= seq_iss_id_i;
      pq_unit_q[pq_tail_q] <= iss_unit;
      pq_op_q[pq_tail_q] <= iss_op;
      pq_mode_q[pq_tail_q] <= iss_mode;
      pq_route_q[pq_tail_q] <= iss_route;
      pq_neg_q[pq_tail_q] <= {iss_neg_c, iss_neg_a};
      pq_swap_q[pq_tail_q] <= iss_swap;
      pq_sqrt_q[pq_tail_q] <= iss_sqrt;
      pq_vv_q[pq_tail_q] <= iss_vv;
      pq_vm_q[pq_tail_q] <= iss_vm;
      pq_sew_q[pq_tail_q] <= iss_sew;
      pq_ulog_q[pq_tail_q] <= iss_ulog;
      pq_code_q[pq_tail_q] <= iss_code;
      pq_rm_q[pq_tail_q] <= iss_frm;
      pq_scalar_q[pq_tail_q] <= (iss_sew == 2'd3) ? iss_scalar : {32'hffff_ffff, iss_scalar_s};
      pq_dst_base_q[pq_tail_q] <= iss_dst_base;
      pq_s1_base_q[pq_tail_q] <= iss_s1_base;
      pq_s2_base_q[pq_tail_q] <= iss_s2_base;
      pq_first_q[pq_tail_q] <= iss_first;
      pq_last_q[pq_tail_q] <= iss_last;
      pq_first_low_q[pq_tail_q] <= iss_first_low;
      pq_last_low_q[pq_tail_q] <= iss_last_low;
    end
  end

  // Fetch
  wire [IDX_W-1:0] a_first0 = pq_a_narrow_q[0] ? (pq_first_q[0] >> 1) : pq_first_q[0];
  wire [IDX_W-1:0] a_first1 = pq_a_narrow_q[1] ? (pq_first_q[1] >> 1) : pq_first_q[1];
  wire [IDX_W-1:0] a_last0 = pq_a_narrow_q[0] ? (pq_last_q[0] >> 1) : pq_last_q[0];
  wire [IDX_W-1:0] a_last1 = pq_a_narrow_q[1] ? (pq_last_q[1] >> 1) : pq_last_q[1];
  wire [IDX_W-1:0] b_first0 = pq_b_narrow_q[0] ? (pq_first_q[0] >> 1) : pq_first_q[0];
  wire [IDX_W-1:0] b_first1 = pq_b_narrow_q[1] ? (pq_first_q[1] >> 1) : pq_first_q[1];
  wire [IDX_W-1:0] b_last0 = pq_b_narrow_q[0] ? (pq_last_q[0] >> 1) : pq_last_q[0];
  wire [IDX_W-1:0] b_last1 = pq_b_narrow_q[1] ? (pq_last_q[1] >> 1) : pq_last_q[1];
  wire [IDX_W-1:0] c_first0 = pq_mask_dst_q[0] ? {IDX_W{1'b0}} : pq_first_q[0];
  wire [IDX_W-1:0] c_first1 = pq_mask_dst_q[1] ? {IDX_W{1'b0}} : pq_first_q[1];
  wire [IDX_W-1:0] c_last0 = pq_mask_dst_q[0] ? {IDX_W{1'b0}} : pq_last_q[0];
  wire [IDX_W-1:0] c_last1 = pq_mask_dst_q[1] ? {IDX_W{1'b0}} : pq_last_q[1];
  wire [2*ID_W-1:0] slot_id = {pq_id_q[1], pq_id_q[0]};

  wire a_head_valid;
  wire b_head_valid;
  wire c_head_valid;
  wire [DATA_W-1:0] a_head;
  wire [DATA_W-1:0] b_head;
  wire [DATA_W-1:0] c_head;
  wire a_pop;
  wire b_pop;
  wire c_pop;
  wire [2:0] fetch_prog_valid;
  wire [2:0] fetch_prog_slot;
  wire [3*PROG_W-1:0] fetch_prog;

  kdy_alu_fetch #(
      .DEPTH (3),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (IDX_W),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_fpu_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s2_base),
      .enq_first_i (iss_a_first),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_a_q),
      .slot_base_i ({pq_s2_base_q[1], pq_s2_base_q[0]}),
      .slot_first_i({a_first1, a_first0}),
      .slot_last_i ({a_last1, a_last0}),
      .slot_id_i   (slot_id),
      .chk_valid_o (fpu_chk_valid_o[CHK_A]),
      .chk_id_o    (fpu_chk_id_o[CHK_A*ID_W+:ID_W]),
      .chk_eg_o    (fpu_chk_eg_o[CHK_A*EG_W+:EG_W]),
      .chk_ok_i    (fpu_chk_ok_i[CHK_A]),
      .rd_req_o    (fpu_rd_req_o[0]),
      .rd_eg_o     (fpu_rd_eg_o[0*EG_W+:EG_W]),
      .rd_gnt_i    (fpu_rd_gnt_i[0]),
      .rd_data_i   (fpu_rd_data_i[0*DATA_W+:DATA_W]),
      .head_valid_o(a_head_valid),
      .head_data_o (a_head),
      .pop_i       (a_pop),
      .prog_valid_o(fetch_prog_valid[0]),
      .prog_slot_o (fetch_prog_slot[0]),
      .prog_o      (fetch_prog[0*PROG_W+:PROG_W])
  );

  kdy_alu_fetch #(
      .DEPTH (3),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (IDX_W),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_fpu_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s1_base),
      .enq_first_i (iss_b_first),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_b_q),
      .slot_base_i ({pq_s1_base_q[1], pq_s1_base_q[0]}),
      .slot_first_i({b_first1, b_first0}),
      .slot_last_i ({b_last1, b_last0}),
      .slot_id_i   (slot_id),
      .chk_valid_o (fpu_chk_valid_o[CHK_B]),
      .chk_id_o    (fpu_chk_id_o[CHK_B*ID_W+:ID_W]),
      .chk_eg_o    (fpu_chk_eg_o[CHK_B*EG_W+:EG_W]),
      .chk_ok_i    (fpu_chk_ok_i[CHK_B]),
      .rd_req_o    (fpu_rd_req_o[1]),
      .rd_eg_o     (fpu_rd_eg_o[1*EG_W+:EG_W]),
      .rd_gnt_i    (fpu_rd_gnt_i[1]),
      .rd_data_i   (fpu_rd_data_i[1*DATA_W+:DATA_W]),
      .head_valid_o(b_head_valid),
      .head_data_o (b_head),
      .pop_i       (b_pop),
      .prog_valid_o(fetch_prog_valid[1]),
      .prog_slot_o (fetch_prog_slot[1]),
      .prog_o      (fetch_prog[1*PROG_W+:PROG_W])
  );

  // Old destination, for the multiply-adds and the old mask
  kdy_alu_fetch #(
      .DEPTH (2),
      .PTR_W (1),
      .CNT_W (2),
      .IDX_W (IDX_W),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_c (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_fpu_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_dst_base),
      .enq_first_i (iss_c_first),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_c_q),
      .slot_base_i ({pq_dst_base_q[1], pq_dst_base_q[0]}),
      .slot_first_i({c_first1, c_first0}),
      .slot_last_i ({c_last1, c_last0}),
      .slot_id_i   (slot_id),
      .chk_valid_o (fpu_chk_valid_o[CHK_C]),
      .chk_id_o    (fpu_chk_id_o[CHK_C*ID_W+:ID_W]),
      .chk_eg_o    (fpu_chk_eg_o[CHK_C*EG_W+:EG_W]),
      .chk_ok_i    (fpu_chk_ok_i[CHK_C]),
      .rd_req_o    (fpu_rd_req_o[2]),
      .rd_eg_o     (fpu_rd_eg_o[2*EG_W+:EG_W]),
      .rd_gnt_i    (fpu_rd_gnt_i[2]),
      .rd_data_i   (fpu_rd_data_i[2*DATA_W+:DATA_W]),
      .head_valid_o(c_head_valid),
      .head_data_o (c_head),
      .pop_i       (c_pop),
      .prog_valid_o(fetch_prog_valid[2]),
      .prog_slot_o (fetch_prog_slot[2]),
      .prog_o      (fetch_prog[2*PROG_W+:PROG_W])
  );

  // Execute slot position
  reg x_slot_q;
  reg [IDX_W-1:0] x_idx_q;
  reg x_first_q;
  reg x_need_a_q;
  reg x_need_b_q;
  reg x_need_c_q;
  reg x_need_v0_q;

  // Execute slot controls, loaded when the slot is entered or filled
  reg [ID_W-1:0] x_id_q;
  reg [1:0] x_unit_q;
  reg [3:0] x_op_q;
  reg [1:0] x_mode_q;
  reg [1:0] x_route_q;
  reg [1:0] x_neg_q;
  reg x_swap_q;
  reg x_sqrt_q;
  reg x_vv_q;
  reg x_vm_q;
  reg [1:0] x_sew_q;
  reg [1:0] x_ulog_q;
  reg [4:0] x_code_q;
  reg [2:0] x_rm_q;
  reg [63:0] x_scalar_q;
  reg [EG_W-1:0] x_dst_base_q;
  reg [IDX_W-1:0] x_end_q;
  reg [1:0] x_first_low_q;
  reg [1:0] x_last_low_q;
  reg x_a_narrow_q;
  reg x_b_narrow_q;
  reg x_dst_narrow_q;
  reg x_mask_dst_q;

  // A slot whose micro-ops have all issued stays valid until its last write,
  // several cycles later, so it must not be stepped again meanwhile
  reg [1:0] pq_issued_q;
  wire x_live = pq_valid_q[x_slot_q] & ~pq_issued_q[x_slot_q];
  wire x_last = (x_idx_q == x_end_q);
  wire x_pair = (x_ulog_q == 2'd2);
  wire x_dbl = ~x_pair;
  wire [5:0] x_elem = x_pair ? {x_idx_q, 2'b00} : {1'b0, x_idx_q, 1'b0};
  wire x_is_div = (x_unit_q == KDY_FPU_UNIT_DIV);

  // Operand stage, pipeline tags and the divide sequencer
  reg xr_valid_q;
  reg [5:1] tag_valid_q;
  wire dseq_busy;
  wire xr_is_div;
  wire hold;
  wire mask_old_busy;

  wire pipe_empty = ~xr_valid_q & ~(|tag_valid_q);
  wire div_clear = ~dseq_busy & ~(xr_valid_q & xr_is_div);
  wire c_ready = x_mask_dst_q ? (~x_last | (c_head_valid & ~mask_old_busy)) : c_head_valid;

  wire x_go = x_live & ~hold & ~prm_fpu_req_valid_i & fpu_age_ok_i & div_clear &
              (~x_is_div | pipe_empty) &
              (~x_need_a_q | a_head_valid) &
              (~x_need_b_q | b_head_valid) &
              (~x_need_c_q | c_ready) &
              (~x_need_v0_q | fpu_chk_ok_i[CHK_V0]);

  assign a_pop = x_go & x_need_a_q & (~x_a_narrow_q | x_last | x_idx_q[0]);
  assign b_pop = x_go & x_need_b_q & (~x_b_narrow_q | x_last | x_idx_q[0]);
  assign c_pop = x_go & x_need_c_q & (~x_mask_dst_q | x_last);

  assign fpu_age_id_o = x_id_q;

  // Check v0 before reading its mask bits. FP bodies end below element 64,
  // so v0 EG 0 holds every bit they need.
  assign fpu_chk_valid_o[CHK_V0] = x_live & x_need_v0_q;
  assign fpu_chk_id_o[CHK_V0*ID_W+:ID_W] = x_id_q;
  assign fpu_chk_eg_o[CHK_V0*EG_W+:EG_W] = {EG_W{1'b0}};

  // Detect a fill or a turn of the execute slot
  wire x_turn = x_go & x_last;
  wire x_other = ~x_slot_q;
  wire x_fill_same = seq_fpu_valid_i & (pq_tail_q == x_slot_q);
  wire x_fill_other = seq_fpu_valid_i & (pq_tail_q == x_other);

  // Step through the micro-ops of each instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_issued_q <= 2'b00;
    end else begin
      if (x_turn) begin
        pq_issued_q[x_slot_q] <= 1'b1;
      end
      if (seq_fpu_valid_i) begin
        pq_issued_q[pq_tail_q] <= 1'b0;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_slot_q <= 1'b0;
      x_idx_q <= {IDX_W{1'b0}};
      x_first_q <= 1'b1;
      x_need_a_q <= 1'b0;
      x_need_b_q <= 1'b0;
      x_need_c_q <= 1'b0;
      x_need_v0_q <= 1'b0;
    end else begin
      if (x_turn) begin
        x_slot_q <= x_other;
        x_idx_q <= x_fill_other ? iss_first : pq_first_q[x_other];
        x_first_q <= 1'b1;
        x_need_a_q <= x_fill_other ? iss_need_a : pq_need_a_q[x_other];
        x_need_b_q <= x_fill_other ? iss_need_b : pq_need_b_q[x_other];
        x_need_c_q <= x_fill_other ? iss_need_c : pq_need_c_q[x_other];
        x_need_v0_q <= x_fill_other ? ~iss_vm : pq_need_v0_q[x_other];
      end else if (x_fill_same) begin
        x_idx_q <= iss_first;
        x_first_q <= 1'b1;
        x_need_a_q <= iss_need_a;
        x_need_b_q <= iss_need_b;
        x_need_c_q <= iss_need_c;
        x_need_v0_q <= ~iss_vm;
      end else if (x_go) begin
        x_idx_q <= x_idx_q + 1'b1;
        x_first_q <= 1'b0;
      end
    end
  end

  // Load the controls from the issue bus or the other slot
  wire x_load = x_turn | x_fill_same;
  wire x_from_iss = x_turn ? x_fill_other : 1'b1;

  always @(posedge clk_i) begin
    if (x_load) begin
      if (x_from_iss) begin
        x_id_q <= seq_iss_id_i;
        x_unit_q <= iss_unit;
        x_op_q <= iss_op;
        x_mode_q <= iss_mode;
        x_route_q <= iss_route;
        x_neg_q <= {iss_neg_c, iss_neg_a};
        x_swap_q <= iss_swap;
        x_sqrt_q <= iss_sqrt;
        x_vv_q <= iss_vv;
        x_vm_q <= iss_vm;
        x_sew_q <= iss_sew;
        x_ulog_q <= iss_ulog;
        x_code_q <= iss_code;
        x_rm_q <= iss_frm;
        x_scalar_q <= (iss_sew == 2'd3) ? iss_scalar : {32'hffff_ffff, iss_scalar_s};
        x_dst_base_q <= iss_dst_base;
        x_end_q <= iss_last;
        x_first_low_q <= iss_first_low;
        x_last_low_q <= iss_last_low;
        x_a_narrow_q <= iss_a_narrow;
        x_b_narrow_q <= iss_b_narrow;
        x_dst_narrow_q <= iss_dst_narrow;
        x_mask_dst_q <= iss_mask_dst;
      end else begin
        x_id_q <= pq_id_q[x_other];
        x_unit_q <= pq_unit_q[x_other];
        x_op_q <= pq_op_q[x_other];
        x_mode_q <= pq_mode_q[x_other];
        x_route_q <= pq_route_q[x_other];
        x_neg_q <= pq_neg_q[x_other];
        x_swap_q <= pq_swap_q[x_other];
        x_sqrt_q <= pq_sqrt_q[x_other];
        x_vv_q <= pq_vv_q[x_other];
        x_vm_q <= pq_vm_q[x_other];
        x_sew_q <= pq_sew_q[x_other];
        x_ulog_q <= pq_ulog_q[x_other];
        x_code_q <= pq_code_q[x_other];
        x_rm_q <= pq_rm_q[x_other];
        x_scalar_q <= pq_scalar_q[x_other];
        x_dst_base_q <= pq_dst_base_q[x_other];
        x_end_q <= pq_last_q[x_other];
        x_first_low_q <= pq_first_low_q[x_other];
        x_last_low_q <= pq_last_low_q[x_other];
        x_a_narrow_q <= pq_a_narrow_q[x_other];
        x_b_narrow_q <= pq_b_narrow_q[x_other];
        x_dst_narrow_q <= pq_dst_narrow_q[x_other];
        x_mask_dst_q <= pq_mask_dst_q[x_other];
      end
    end
  end

  // Mark the body and active elements of the micro-op
  wire [63:0] v0_shifted = vrf_v0_i[63:0] >> x_elem;
  wire [3:0] v0_bits = v0_shifted[3:0];
  wire x_merge = (x_op_q == KDY_FPU_MERGE) & (x_unit_q == KDY_FPU_UNIT_MISC);
  reg [3:0] x_body;
  reg [3:0] x_active;
  integer elem;

  always @* begin
    for (elem = 0; elem < 4; elem = elem + 1) begin
      x_body[elem] = (x_pair | (elem < 2)) &
                     ~(x_first_q & (elem[1:0] < x_first_low_q)) &
                     ~(x_last & (elem[1:0] > x_last_low_q));
      x_active[elem] = x_body[elem] & (x_vm_q | x_merge | v0_bits[elem]);
    end
  end

  // Byte enables of a full and of a narrowed result
  reg [15:0] x_be;
  reg [7:0] x_half_be;
  integer byte_idx;

  always @* begin
    for (byte_idx = 0; byte_idx < 16; byte_idx = byte_idx + 1) begin
      x_be[byte_idx] = x_pair ? x_active[byte_idx/4] : x_active[byte_idx/8];
    end
    for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin
      x_half_be[byte_idx] = x_pair ? x_active[byte_idx/2] : x_active[byte_idx/4];
    end
  end

  // Prepare the operands of each unit
  wire [127:0] opnd_a;
  wire [127:0] opnd_b;
  wire [127:0] opnd_c;

  kdy_fpu_opnd u_opnd (
      .opnd_a_head_i  (a_head),
      .opnd_b_head_i  (b_head),
      .opnd_c_head_i  (c_head),
      .opnd_scalar_i  (x_scalar_q),
      .opnd_part_i    (x_idx_q[0]),
      .opnd_a_narrow_i(x_a_narrow_q),
      .opnd_b_narrow_i(x_b_narrow_q),
      .opnd_vv_i      (x_vv_q),
      .opnd_dbl_i     (x_dbl),
      .opnd_unit_i    (x_unit_q),
      .opnd_route_i   (x_route_q),
      .opnd_neg_i     (x_neg_q),
      .opnd_swap_i    (x_swap_q),
      .opnd_a_o       (opnd_a),
      .opnd_b_o       (opnd_b),
      .opnd_c_o       (opnd_c)
  );

  // Select the v0 bits of each lane for vfmerge
  wire [3:0] merge_sel = x_vm_q ? 4'hf : v0_bits;
  wire [3:0] lane_v0 = x_pair ? merge_sel : {1'b0, merge_sel[1], 1'b0, merge_sel[0]};

  // Operand stage
  reg [1:0] xr_unit_q;
  reg [3:0] xr_op_q;
  reg [1:0] xr_mode_q;
  reg xr_dbl_q;
  reg xr_sqrt_q;
  reg [4:0] xr_code_q;
  reg [1:0] xr_sew_q;
  reg [2:0] xr_rm_q;
  reg [127:0] xr_a_q;
  reg [127:0] xr_b_q;
  reg [127:0] xr_c_q;
  reg [3:0] xr_v0_q;

  // Tags travelling beside the FMA
  reg tag_rsp_q[0:5];
  reg tag_last_q[0:5];
  reg tag_mask_q[0:5];
  reg tag_narrow_q[0:5];
  reg tag_part_q[0:5];
  reg tag_dbl_q[0:5];
  reg [1:0] tag_unit_q[0:5];
  reg [ID_W-1:0] tag_id_q[0:5];
  reg [EG_W-1:0] tag_eg_q[0:5];
  reg [IDX_W-1:0] tag_idx_q[0:5];
  reg [5:0] tag_elem_q[0:5];
  reg [3:0] tag_active_q[0:5];
  reg [3:0] tag_body_q[0:5];
  reg [15:0] tag_be_q[0:5];

  // Serve a reduction step of the permute pipe between micro-ops
  wire prm_fire = prm_fpu_req_valid_i & fpu_prm_req_ready_o;
  wire prm_add = (prm_fpu_req_op_i == 2'd0);
  wire prm_widen = (prm_fpu_req_op_i == 2'd3);

  assign fpu_prm_req_ready_o = ~hold & div_clear;

  wire xr_load = x_go | prm_fire;
  wire [IDX_W-1:0] x_dst_idx = x_mask_dst_q ? {IDX_W{1'b0}} :
                               x_dst_narrow_q ? (x_idx_q >> 1) : x_idx_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xr_valid_q <= 1'b0;
    end else if (!hold) begin
      xr_valid_q <= xr_load;
    end
  end

  always @(posedge clk_i) begin
    if (xr_load) begin
      if (prm_fire) begin
        xr_unit_q <= prm_add ? KDY_FPU_UNIT_FMA : KDY_FPU_UNIT_MISC;
        xr_op_q <= prm_widen ? KDY_FPU_CVT : (prm_fpu_req_op_i == 2'd1) ? KDY_FPU_MIN : KDY_FPU_MAX;
        xr_mode_q <= KDY_FMA_ADD;
        xr_dbl_q <= prm_fpu_req_dbl_i;
        xr_sqrt_q <= 1'b0;
        xr_code_q <= CVT_WIDEN_FF;
        xr_sew_q <= 2'd2;
        xr_rm_q <= prm_fpu_req_rm_i;
        xr_a_q <= {64'd0, prm_fpu_req_a_i};
        xr_b_q <= {64'd0, prm_fpu_req_b_i};
        xr_c_q <= {64'd0, prm_fpu_req_b_i};
        xr_v0_q <= 4'd0;
        tag_rsp_q[0] <= 1'b1;
        tag_dbl_q[0] <= prm_fpu_req_dbl_i | prm_widen;
        tag_last_q[0] <= 1'b0;
        tag_mask_q[0] <= 1'b0;
        tag_narrow_q[0] <= 1'b0;
        tag_unit_q[0] <= prm_add ? KDY_FPU_UNIT_FMA : KDY_FPU_UNIT_MISC;
        tag_active_q[0] <= 4'b0001;
      end else begin
        xr_unit_q <= x_unit_q;
        xr_op_q <= x_op_q;
        xr_mode_q <= x_mode_q;
        xr_dbl_q <= x_dbl;
        xr_sqrt_q <= x_sqrt_q;
        xr_code_q <= x_code_q;
        xr_sew_q <= x_sew_q;
        xr_rm_q <= x_rm_q;
        xr_v0_q <= lane_v0;
        xr_a_q <= opnd_a;
        xr_b_q <= opnd_b;
        xr_c_q <= opnd_c;
        tag_rsp_q[0] <= 1'b0;
        tag_dbl_q[0] <= x_dbl;
        tag_last_q[0] <= x_last;
        tag_mask_q[0] <= x_mask_dst_q;
        tag_narrow_q[0] <= x_dst_narrow_q;
        tag_unit_q[0] <= x_unit_q;
        tag_active_q[0] <= x_active;
      end
      tag_part_q[0] <= x_idx_q[0];
      tag_id_q[0] <= x_id_q;
      tag_eg_q[0] <= x_dst_base_q + {{(EG_W - IDX_W) {1'b0}}, x_dst_idx};
      tag_idx_q[0] <= x_dst_idx;
      tag_elem_q[0] <= x_elem;
      tag_body_q[0] <= x_body;
      tag_be_q[0] <= x_dst_narrow_q ? {8'd0, x_half_be} : x_be;
    end
  end

  assign xr_is_div = (xr_unit_q == KDY_FPU_UNIT_DIV);

  // Advance the tags with the FMA
  integer stage;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 5'd0;
    end else if (!hold) begin
      tag_valid_q <= {tag_valid_q[4:1], xr_valid_q & ~xr_is_div};
    end
  end

  always @(posedge clk_i) begin
    if (!hold) begin
      for (stage = 1; stage <= 5; stage = stage + 1) begin
        tag_rsp_q[stage] <= tag_rsp_q[stage-1];
        tag_last_q[stage] <= tag_last_q[stage-1];
        tag_mask_q[stage] <= tag_mask_q[stage-1];
        tag_narrow_q[stage] <= tag_narrow_q[stage-1];
        tag_part_q[stage] <= tag_part_q[stage-1];
        tag_dbl_q[stage] <= tag_dbl_q[stage-1];
        tag_unit_q[stage] <= tag_unit_q[stage-1];
        tag_id_q[stage] <= tag_id_q[stage-1];
        tag_eg_q[stage] <= tag_eg_q[stage-1];
        tag_idx_q[stage] <= tag_idx_q[stage-1];
        tag_elem_q[stage] <= tag_elem_q[stage-1];
        tag_active_q[stage] <= tag_active_q[stage-1];
        tag_body_q[stage] <= tag_body_q[stage-1];
        tag_be_q[stage] <= tag_be_q[stage-1];
      end
    end
  end

  // FMA lanes
  genvar lane_gen;

  wire [127:0] fma_res;
  wire [19:0] fma_flags;
  wire [1:0] fma_valid;
  wire fma_start = xr_valid_q & (xr_unit_q == KDY_FPU_UNIT_FMA);

  generate
    for (lane_gen = 0; lane_gen < 2; lane_gen = lane_gen + 1) begin : g_fma
      kdy_fpu_fma u_fma (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .fma_valid_i(fma_start),
          .fma_hold_i (hold),
          .fma_dbl_i  (xr_dbl_q),
          .fma_rm_i   (xr_rm_q),
          .fma_mode_i (xr_mode_q),
          .fma_a_i    (xr_a_q[64*lane_gen+:64]),
          .fma_b_i    (xr_b_q[64*lane_gen+:64]),
          .fma_c_i    (xr_c_q[64*lane_gen+:64]),
          .fma_valid_o(fma_valid[lane_gen]),
          .fma_res_o  (fma_res[64*lane_gen+:64]),
          .fma_flags_o(fma_flags[10*lane_gen+:10])
      );
    end
  endgenerate

  // Other lane operations
  wire [127:0] lane_res;
  wire [19:0] lane_flags;
  wire [3:0] lane_cmp;

  generate
    for (lane_gen = 0; lane_gen < 2; lane_gen = lane_gen + 1) begin : g_lane
      kdy_fpu_lane u_lane (
          .clk_i       (clk_i),
          .lane_en_i   (~hold),
          .lane_op_i   (xr_op_q),
          .lane_dbl_i  (xr_dbl_q),
          .lane_cvt_i  (xr_code_q),
          .lane_sew_i  (xr_sew_q),
          .lane_rm_i   (xr_rm_q),
          .lane_a_i    (xr_a_q[64*lane_gen+:64]),
          .lane_b_i    (xr_b_q[64*lane_gen+:64]),
          .lane_v0_i   (xr_v0_q[2*lane_gen+:2]),
          .lane_res_o  (lane_res[64*lane_gen+:64]),
          .lane_flags_o(lane_flags[10*lane_gen+:10]),
          .lane_cmp_o  (lane_cmp[2*lane_gen+:2])
      );
    end
  endgenerate

  // Divide and square root, one element at a time
  wire dseq_done;
  wire [127:0] dseq_res;
  wire [4:0] dseq_flags;
  wire fdiv_valid;
  wire fdiv_ready;
  wire fdiv_sqrt;
  wire fdiv_dbl;
  wire [2:0] fdiv_rm;
  wire [63:0] fdiv_a;
  wire [63:0] fdiv_b;
  wire fdiv_res_valid;
  wire fdiv_res_ready;
  wire [63:0] fdiv_res;
  wire [4:0] fdiv_flags;
  wire dseq_load = ~hold & xr_valid_q & xr_is_div;
  wire dseq_take;

  kdy_fpu_dseq u_dseq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dseq_load_i  (dseq_load),
      .dseq_dbl_i   (xr_dbl_q),
      .dseq_sqrt_i  (xr_sqrt_q),
      .dseq_rm_i    (xr_rm_q),
      .dseq_active_i(tag_active_q[0]),
      .dseq_a_i     (xr_a_q),
      .dseq_b_i     (xr_b_q),
      .dseq_busy_o  (dseq_busy),
      .dseq_done_o  (dseq_done),
      .dseq_take_i  (dseq_take),
      .dseq_res_o   (dseq_res),
      .dseq_flags_o (dseq_flags),
      .fdiv_valid_o (fdiv_valid),
      .fdiv_ready_i (fdiv_ready),
      .fdiv_sqrt_o  (fdiv_sqrt),
      .fdiv_dbl_o   (fdiv_dbl),
      .fdiv_rm_o    (fdiv_rm),
      .fdiv_a_o     (fdiv_a),
      .fdiv_b_o     (fdiv_b),
      .fdiv_valid_i (fdiv_res_valid),
      .fdiv_ready_o (fdiv_res_ready),
      .fdiv_res_i   (fdiv_res),
      .fdiv_flags_i (fdiv_flags)
  );

  kdy_fpu_div u_div (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fdiv_valid_i(fdiv_valid),
      .fdiv_ready_o(fdiv_ready),
      .fdiv_sqrt_i (fdiv_sqrt),
      .fdiv_dbl_i  (fdiv_dbl),
      .fdiv_rm_i   (fdiv_rm),
      .fdiv_a_i    (fdiv_a),
      .fdiv_b_i    (fdiv_b),
      .fdiv_valid_o(fdiv_res_valid),
      .fdiv_ready_i(fdiv_res_ready),
      .fdiv_res_o  (fdiv_res),
      .fdiv_flags_o(fdiv_flags)
  );

  // Hold the divide micro-op's tag while the sequencer runs
  reg d_last_q;
  reg d_dbl_q;
  reg [ID_W-1:0] d_id_q;
  reg [EG_W-1:0] d_eg_q;
  reg [IDX_W-1:0] d_idx_q;
  reg [15:0] d_be_q;

  always @(posedge clk_i) begin
    if (dseq_load) begin
      d_last_q <= tag_last_q[0];
      d_dbl_q <= tag_dbl_q[0];
      d_id_q <= tag_id_q[0];
      d_eg_q <= tag_eg_q[0];
      d_idx_q <= tag_idx_q[0];
      d_be_q <= tag_be_q[0];
    end
  end

  // Exit stage: one micro-op from the lanes or the divider
  wire e_pipe = tag_valid_q[5];
  wire e_valid = e_pipe | dseq_done;
  wire e_fire;
  wire e_rsp = e_pipe & tag_rsp_q[5];
  wire e_fma = (tag_unit_q[5] == KDY_FPU_UNIT_FMA);
  wire e_dbl = e_pipe ? tag_dbl_q[5] : d_dbl_q;
  wire [127:0] e_data = ~e_pipe ? dseq_res : e_fma ? fma_res : lane_res;
  wire [19:0] e_lane_flags = e_fma ? fma_flags : lane_flags;
  wire [3:0] e_active = tag_active_q[5];
  wire [3:0] flag_en = e_dbl ? {1'b0, e_active[1], 1'b0, e_active[0]} : e_active;
  wire [4:0] e_pipe_flags = (e_lane_flags[4:0] & {5{flag_en[0]}}) |
                            (e_lane_flags[9:5] & {5{flag_en[1]}}) |
                            (e_lane_flags[14:10] & {5{flag_en[2]}}) |
                            (e_lane_flags[19:15] & {5{flag_en[3]}});
  wire [4:0] e_flags = e_pipe ? e_pipe_flags : dseq_flags;
  wire e_last = e_pipe ? tag_last_q[5] : d_last_q;
  wire e_mask = e_pipe & tag_mask_q[5];
  wire e_narrow = e_pipe & tag_narrow_q[5];

  assign dseq_take = dseq_done & ~hold;

  // Answer the permute pipe
  assign fpu_prm_rsp_valid_o = e_fire & e_rsp;
  assign fpu_prm_rsp_data_o = e_dbl ? e_data[63:0] : {32'd0, e_data[31:0]};
  assign fpu_prm_rsp_flags_o = e_lane_flags[4:0];

  // Gather compare bits in element order
  wire [3:0] e_cmp = e_dbl ? {2'b00, lane_cmp[2], lane_cmp[0]} : lane_cmp;

  // Merge, assemble and write the results
  kdy_fpu_wb u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wb_valid_i       (e_valid),
      .wb_rsp_i         (e_rsp),
      .wb_mask_i        (e_mask),
      .wb_narrow_i      (e_narrow),
      .wb_part_i        (tag_part_q[5]),
      .wb_last_i        (e_last),
      .wb_elem_i        (tag_elem_q[5]),
      .wb_active_i      (tag_active_q[5]),
      .wb_body_i        (tag_body_q[5]),
      .wb_cmp_i         (e_cmp),
      .wb_data_i        (e_data),
      .wb_flags_i       (e_flags),
      .wb_eg_i          (e_pipe ? tag_eg_q[5] : d_eg_q),
      .wb_idx_i         (e_pipe ? tag_idx_q[5] : d_idx_q),
      .wb_be_i          (e_pipe ? tag_be_q[5] : d_be_q),
      .wb_id_i          (e_pipe ? tag_id_q[5] : d_id_q),
      .wb_mask_load_i   (c_pop & x_mask_dst_q),
      .wb_mask_old_i    (c_head),
      .wb_hold_o        (hold),
      .wb_fire_o        (e_fire),
      .wb_mask_busy_o   (mask_old_busy),
      .wb_chk_valid_o   (fpu_chk_valid_o[CHK_W]),
      .wb_chk_id_o      (fpu_chk_id_o[CHK_W*ID_W+:ID_W]),
      .wb_chk_eg_o      (fpu_chk_eg_o[CHK_W*EG_W+:EG_W]),
      .wb_chk_ok_i      (fpu_chk_ok_i[CHK_W]),
      .wb_req_o         (fpu_wr_req_o),
      .wb_eg_o          (fpu_wr_eg_o),
      .wb_data_o        (fpu_wr_data_o),
      .wb_be_o          (fpu_wr_be_o),
      .wb_gnt_i         (fpu_wr_gnt_i),
      .wb_upd_valid_o   (fpu_dst_upd_valid_o),
      .wb_upd_id_o      (fpu_dst_upd_id_o),
      .wb_upd_prog_o    (fpu_dst_upd_prog_o),
      .wb_done_valid_o  (fpu_done_valid_o),
      .wb_done_id_o     (fpu_done_id_o),
      .wb_done_fflags_o (fpu_done_fflags_o)
  );

  assign done_fire = fpu_done_valid_o;
  assign fpu_chk_write_o = 5'b10000;

  // Source progress, held per slot until the update port takes it
  reg [PROG_W-1:0] src_prog_q[0:1][0:KDY_SRCS-1];
  reg [KDY_SRCS-1:0] src_dirty_q[0:1];

  wire src_sel = (|src_dirty_q[pq_head_q]) ? pq_head_q : ~pq_head_q;
  wire src_blocked = done_fire & (src_sel == pq_head_q);
  wire [KDY_SRCS-1:0] src_send = src_blocked ? {KDY_SRCS{1'b0}} : src_dirty_q[src_sel];
  wire c_prog_report = fetch_prog_valid[2] & pq_mask_dst_q[fetch_prog_slot[2]];

  integer src;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_dirty_q[0] <= {KDY_SRCS{1'b0}};
      src_dirty_q[1] <= {KDY_SRCS{1'b0}};
    end else begin
      src_dirty_q[src_sel] <= src_dirty_q[src_sel] & ~src_send;
      if (fetch_prog_valid[0]) begin
        src_dirty_q[fetch_prog_slot[0]][KDY_SRC_S2] <= 1'b1;
      end
      if (fetch_prog_valid[1]) begin
        src_dirty_q[fetch_prog_slot[1]][KDY_SRC_S1] <= 1'b1;
      end
      if (c_prog_report) begin
        src_dirty_q[fetch_prog_slot[2]][KDY_SRC_S3] <= 1'b1;
      end
      if (done_fire) begin
        src_dirty_q[pq_head_q] <= {KDY_SRCS{1'b0}};
      end
      if (seq_fpu_valid_i) begin
        src_dirty_q[pq_tail_q] <= {KDY_SRCS{1'b0}};
      end
    end
  end

  always @(posedge clk_i) begin
    if (fetch_prog_valid[0]) begin
      src_prog_q[fetch_prog_slot[0]][KDY_SRC_S2] <= fetch_prog[0*PROG_W+:PROG_W];
    end
    if (fetch_prog_valid[1]) begin
      src_prog_q[fetch_prog_slot[1]][KDY_SRC_S1] <= fetch_prog[1*PROG_W+:PROG_W];
    end
    if (c_prog_report) begin
      src_prog_q[fetch_prog_slot[2]][KDY_SRC_S3] <= fetch_prog[2*PROG_W+:PROG_W];
    end
  end

  reg [KDY_SRCS*PROG_W-1:0] src_prog_out;

  always @* begin
    for (src = 0; src < KDY_SRCS; src = src + 1) begin
      src_prog_out[src*PROG_W+:PROG_W] = src_prog_q[src_sel][src];
    end
  end

  assign fpu_src_upd_valid_o = src_send;
  assign fpu_src_upd_id_o = pq_id_q[src_sel];
  assign fpu_src_upd_prog_o = src_prog_out;

  // FP bodies stay below element 64 and vstart 64, and the tags already
  // say when the FMA result is valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, vrf_v0_i[255:64], iss_insn[25:20], iss_insn[14:0], iss_vstart[7:6],
                     iss_vl_m1[7:6], fma_valid, v0_shifted[63:4]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
