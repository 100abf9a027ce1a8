// Reduction, permute and mask pipe

module kdy_prm (
    clk_i,
    rst_ni,
    seq_prm_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    prm_room_o,
    prm_chk_valid_o,
    prm_chk_id_o,
    prm_chk_eg_o,
    prm_chk_write_o,
    prm_chk_ok_i,
    prm_rd_req_o,
    prm_rd_eg_o,
    prm_rd_gnt_i,
    prm_rd_data_i,
    prm_wr_req_o,
    prm_wr_eg_o,
    prm_wr_data_o,
    prm_wr_be_o,
    prm_wr_gnt_i,
    vrf_v0_i,
    prm_dst_upd_valid_o,
    prm_dst_upd_id_o,
    prm_dst_upd_prog_o,
    prm_src_upd_valid_o,
    prm_src_upd_id_o,
    prm_src_upd_prog_o,
    prm_done_valid_o,
    prm_done_id_o,
    prm_done_fflags_o,
    prm_done_scalar_o,
    prm_idle_o,
    prm_age_id_o,
    prm_age_ok_i,
    prm_fpu_req_valid_o,
    fpu_prm_req_ready_i,
    prm_fpu_req_op_o,
    prm_fpu_req_dbl_o,
    prm_fpu_req_rm_o,
    prm_fpu_req_a_o,
    prm_fpu_req_b_o,
    fpu_prm_rsp_valid_i,
    fpu_prm_rsp_data_i,
    fpu_prm_rsp_flags_i
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  `include "kdy_prm.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire seq_prm_valid_i;
  input wire [KDY_IFT_ID_W-1:0] seq_iss_id_i;
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  output wire prm_room_o;
  output wire [4:0] prm_chk_valid_o;
  output wire [5*KDY_IFT_ID_W-1:0] prm_chk_id_o;
  output wire [5*KDY_EG_W-1:0] prm_chk_eg_o;
  output wire [4:0] prm_chk_write_o;
  input wire [4:0] prm_chk_ok_i;
  output wire [2:0] prm_rd_req_o;
  output wire [3*KDY_EG_W-1:0] prm_rd_eg_o;
  input wire [2:0] prm_rd_gnt_i;
  input wire [3*KDY_DLEN-1:0] prm_rd_data_i;
  output wire prm_wr_req_o;
  output wire [KDY_EG_W-1:0] prm_wr_eg_o;
  output wire [KDY_DLEN-1:0] prm_wr_data_o;
  output wire [KDY_EG_BYTES-1:0] prm_wr_be_o;
  input wire prm_wr_gnt_i;
  input wire [KDY_VLEN-1:0] vrf_v0_i;
  output wire prm_dst_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] prm_dst_upd_id_o;
  output wire [KDY_EGCNT_W-1:0] prm_dst_upd_prog_o;
  output wire [KDY_SRCS-1:0] prm_src_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] prm_src_upd_id_o;
  output wire [KDY_SRCS*KDY_EGCNT_W-1:0] prm_src_upd_prog_o;
  output wire prm_done_valid_o;
  output wire [KDY_IFT_ID_W-1:0] prm_done_id_o;
  output wire [4:0] prm_done_fflags_o;
  output wire [KDY_ELEN-1:0] prm_done_scalar_o;
  output wire prm_idle_o;
  output wire [KDY_IFT_ID_W-1:0] prm_age_id_o;
  input wire prm_age_ok_i;
  output wire prm_fpu_req_valid_o;
  input wire fpu_prm_req_ready_i;
  output wire [1:0] prm_fpu_req_op_o;
  output wire prm_fpu_req_dbl_o;
  output wire [2:0] prm_fpu_req_rm_o;
  output wire [KDY_ELEN-1:0] prm_fpu_req_a_o;
  output wire [KDY_ELEN-1:0] prm_fpu_req_b_o;
  input wire fpu_prm_rsp_valid_i;
  input wire [KDY_ELEN-1:0] fpu_prm_rsp_data_i;
  input wire [4:0] fpu_prm_rsp_flags_i;

  localparam ID_W = KDY_IFT_ID_W;
  localparam EG_W = KDY_EG_W;
  localparam CNT_W = KDY_EGCNT_W;
  localparam VL_W = KDY_VL_W;
  localparam DATA_W = KDY_DLEN;
  localparam BYTES = KDY_EG_BYTES;
  localparam KIND_W = KDY_PRM_KIND_W;

  // Local check port order
  localparam CHK_A = 0;
  localparam CHK_B = 1;
  localparam CHK_C = 2;
  localparam CHK_V0 = 3;
  localparam CHK_W = 4;

  // Execute-stage view of the pipe queue
  wire [1:0] pq_valid;
  wire [ID_W-1:0] pq_head_id;
  wire [ID_W-1:0] pq_id;
  wire [KIND_W-1:0] pq_kind;
  wire [2:0] pq_sub;
  wire pq_wide;
  wire pq_vm;
  wire [1:0] pq_sew;
  wire [63:0] pq_scalar;
  wire [VL_W-1:0] pq_lo;
  wire [VL_W-1:0] pq_hi;
  wire [VL_W-1:0] pq_vlmax;
  wire [VL_W-1:0] pq_zero_from;
  wire [3:0] pq_shift;
  wire [CNT_W-1:0] pq_offset_eg;
  wire pq_prime;
  wire pq_prime_zero;
  wire [CNT_W-1:0] pq_d_first;
  wire [CNT_W-1:0] pq_d_last;
  wire pq_need_a;
  wire pq_need_b;
  wire [CNT_W-1:0] pq_a_first;
  wire [CNT_W-1:0] pq_a_last;
  wire [EG_W-1:0] pq_dst_base;
  wire [EG_W-1:0] pq_s2_base;
  wire [2:0] pq_frm;
  wire [2:0] opq_chk_valid;
  wire [3*ID_W-1:0] opq_chk_id;
  wire [3*EG_W-1:0] opq_chk_eg;
  wire [2:0] opq_rd_req;
  wire [3*EG_W-1:0] opq_rd_eg;
  wire a_valid;
  wire [DATA_W-1:0] a_head;
  wire a_pop;
  wire b_valid;
  wire [DATA_W-1:0] b_head;
  wire b_pop;
  wire c_valid;
  wire [DATA_W-1:0] c_head;
  wire c_pop;
  wire done_fire;
  wire g1_valid;
  wire [15:0] eg_active;
  wire x_slot;

  // Pipe queue and operand fetch
  kdy_prm_opq u_opq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .iss_valid_i(seq_prm_valid_i),
      .iss_id_i(seq_iss_id_i),
      .iss_bus_i(dsp_iss_bus_i),
      .done_i(done_fire),
      .room_o(prm_room_o),
      .idle_o(prm_idle_o),
      .valid_o(pq_valid),
      .head_id_o(pq_head_id),
      .x_slot_i(x_slot),
      .slot_id_o(pq_id),
      .slot_kind_o(pq_kind),
      .slot_sub_o(pq_sub),
      .slot_wide_o(pq_wide),
      .slot_vm_o(pq_vm),
      .slot_sew_o(pq_sew),
      .slot_scalar_o(pq_scalar),
      .slot_lo_o(pq_lo),
      .slot_hi_o(pq_hi),
      .slot_vlmax_o(pq_vlmax),
      .slot_zero_from_o(pq_zero_from),
      .slot_shift_o(pq_shift),
      .slot_offset_eg_o(pq_offset_eg),
      .slot_prime_o(pq_prime),
      .slot_prime_zero_o(pq_prime_zero),
      .slot_d_first_o(pq_d_first),
      .slot_d_last_o(pq_d_last),
      .slot_need_a_o(pq_need_a),
      .slot_need_b_o(pq_need_b),
      .slot_a_first_o(pq_a_first),
      .slot_a_last_o(pq_a_last),
      .slot_dst_base_o(pq_dst_base),
      .slot_s2_base_o(pq_s2_base),
      .slot_frm_o(pq_frm),
      .a_hold_i(g1_valid),
      .chk_valid_o(opq_chk_valid),
      .chk_id_o(opq_chk_id),
      .chk_eg_o(opq_chk_eg),
      .chk_ok_i(prm_chk_ok_i[2:0]),
      .rd_req_o(opq_rd_req),
      .rd_eg_o(opq_rd_eg),
      .rd_gnt_i(prm_rd_gnt_i),
      .rd_data_i(prm_rd_data_i),
      .a_valid_o(a_valid),
      .a_head_o(a_head),
      .a_pop_i(a_pop),
      .b_valid_o(b_valid),
      .b_head_o(b_head),
      .b_pop_i(b_pop),
      .c_valid_o(c_valid),
      .c_head_o(c_head),
      .c_pop_i(c_pop)
  );

  // Execute state
  reg [KIND_W-1:0] x_kind_q;
  reg [2:0] x_sub_q;
  reg x_wide_q;
  reg x_vm_q;
  reg [1:0] x_sew_q;
  reg [63:0] x_scalar_q;
  reg [VL_W-1:0] x_lo_q;
  reg [VL_W-1:0] x_hi_q;
  reg [VL_W-1:0] x_vlmax_q;
  reg [VL_W-1:0] x_zero_from_q;
  reg [4:0] x_slide_bytes_q;
  reg [EG_W-1:0] x_dst_base_q;
  reg [EG_W-1:0] x_s2_base_q;
  reg [ID_W-1:0] x_id_q;
  reg [2:0] x_frm_q;

  // Walk state from the step control
  wire x_load;
  wire x_run;
  wire x_prime;
  wire [CNT_W-1:0] x_d;
  wire [VL_W-1:0] x_elem;
  wire [VL_W-1:0] x_count;
  wire x_found;
  wire x_need_b;
  wire [DATA_W-1:0] x_window;
  wire [DATA_W-1:0] asm_data;
  wire [BYTES-1:0] asm_be;
  wire x_gather = x_run & (x_kind_q == KDY_PRM_GATHER);

  // Element geometry
  reg x_red_kind_q;
  reg x_slup_q;
  wire x_red_kind = x_red_kind_q;
  wire x_elem_kind = (x_kind_q == KDY_PRM_GATHER) | (x_kind_q == KDY_PRM_COMPRESS) |
                     (x_kind_q == KDY_PRM_FRED);
  wire x_mask_kind = (x_kind_q == KDY_PRM_MLOGIC) | (x_kind_q == KDY_PRM_MSET) |
                     (x_kind_q == KDY_PRM_CPOP) | (x_kind_q == KDY_PRM_FIRST);
  reg [VL_W-1:0] x_base_q;
  wire [VL_W-1:0] x_base = x_base_q;

  // Pass the B and C fetch checks and reads through
  assign prm_chk_valid_o[CHK_C:CHK_B] = opq_chk_valid[2:1];
  assign prm_chk_id_o[CHK_B*ID_W+:2*ID_W] = opq_chk_id[ID_W+:2*ID_W];
  assign prm_chk_eg_o[CHK_B*EG_W+:2*EG_W] = opq_chk_eg[EG_W+:2*EG_W];
  assign prm_rd_req_o[2:1] = opq_rd_req[2:1];
  assign prm_rd_eg_o[EG_W+:2*EG_W] = opq_rd_eg[EG_W+:2*EG_W];

  // Check v0 for the EG or element in work
  wire [DATA_W-1:0] v0_half = x_d[0] ? vrf_v0_i[DATA_W+:DATA_W] : vrf_v0_i[0+:DATA_W];
  wire x_uses_v0 = ~x_vm_q & (x_run | x_prime);

  reg [EG_W-1:0] v0_eg;

  always @* begin
    if (x_elem_kind) v0_eg = {5'd0, x_elem[7]};
    else if (x_mask_kind) v0_eg = {5'd0, x_d[0]};
    else v0_eg = {5'd0, x_base[7]};
  end

  wire v0_ok = ~x_uses_v0 | prm_chk_ok_i[CHK_V0];

  assign prm_chk_valid_o[CHK_V0] = x_uses_v0;
  assign prm_chk_id_o[CHK_V0*ID_W+:ID_W] = x_id_q;
  assign prm_chk_eg_o[CHK_V0*EG_W+:EG_W] = v0_eg;

  // Compare each element's offset in the EG with the bounds less the EG base,
  // so no element needs an adder of its own
  reg signed [VL_W:0] lo_rel;
  reg signed [VL_W:0] hi_rel;
  reg signed [VL_W:0] from_rel;

  wire w_valid;
  wire w_free;

  // Slide data
  wire [DATA_W-1:0] slide_hi;

  // Mask group step
  wire [DATA_W-1:0] mask_data;
  wire [BYTES-1:0] mask_be;
  wire [7:0] mask_count;
  wire mask_found;
  wire [6:0] mask_first;

  kdy_prm_mask u_mask (
      .kind_i (x_kind_q),
      .sub_i  (x_sub_q),
      .found_i(x_found),
      .eg_i   (x_d[0]),
      .lo_i   (x_lo_q),
      .hi_i   (x_hi_q),
      .vm_i   (x_vm_q),
      .v0_i   (v0_half),
      .a_i    (a_head),
      .b_i    (b_head),
      .old_i  (c_head),
      .data_o (mask_data),
      .be_o   (mask_be),
      .count_o(mask_count),
      .found_o(mask_found),
      .first_o(mask_first)
  );

  // Integer reduction
  wire red_busy;
  wire [DATA_W-1:0] red_acc;
  wire red_init;
  wire red_mask;
  wire red_mask_valid;
  wire red_step;
  wire red_fold;
  wire [1:0] red_width = x_sew_q + {1'b0, x_wide_q};
  wire [1:0] result_width = x_red_kind ? red_width : x_sew_q;

  kdy_prm_red u_red (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (x_sub_q),
      .sew_i        (x_sew_q),
      .wide_i       (x_wide_q),
      .signed_i     (x_sub_q[0]),
      .init_i       (red_init),
      .init_data_i  (b_head),
      .mask_i       (red_mask),
      .mask_active_i(eg_active),
      .step_i       (red_step),
      .step_data_i  (a_head),
      .fold_i       (red_fold),
      .mask_valid_o (red_mask_valid),
      .busy_o       (red_busy),
      .acc_o        (red_acc)
  );

  // Element engine
  wire [BYTES-1:0] eg_be;
  wire [DATA_W-1:0] slide_data;
  wire [DATA_W-1:0] count_data;
  wire [4:0] iota_run;
  wire [3:0] x_slot_elem;
  wire x_elem_last;
  wire gather_go;
  wire gather_active;
  wire gather_idx_end;
  wire g1_go;
  wire g1_last;
  wire g2_valid;
  wire g2_complete;
  wire [EG_W-1:0] g2_eg;
  wire [CNT_W-1:0] g2_prog;
  wire g2_last;
  wire [DATA_W-1:0] g2_data;
  wire [BYTES-1:0] g2_be;
  wire [63:0] fred_elem;
  wire compress_sel;
  wire compress_fill;
  wire [DATA_W-1:0] compress_data;
  wire [BYTES-1:0] compress_be;
  wire [BYTES-1:0] elem0_be;

  kdy_prm_elem u_elem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .kind_i(x_kind_q),
      .sub_i(x_sub_q),
      .sew_i(x_sew_q),
      .vm_i(x_vm_q),
      .scalar_i(x_scalar_q),
      .hi_i(x_hi_q),
      .vlmax_i(x_vlmax_q),
      .zero_from_i(x_zero_from_q),
      .slup_i(x_slup_q),
      .need_b_i(x_need_b),
      .s2_base_i(x_s2_base_q),
      .dst_base_i(x_dst_base_q),
      .id_i(x_id_q),
      .base_i(x_base),
      .lo_rel_i(lo_rel),
      .hi_rel_i(hi_rel),
      .from_rel_i(from_rel),
      .elem_i(x_elem),
      .count_i(x_count),
      .result_width_i(result_width),
      .v0_i(vrf_v0_i),
      .v0_ok_i(v0_ok),
      .slide_hi_i(slide_hi),
      .window_i(x_window),
      .slide_bytes_i(x_slide_bytes_q),
      .a_head_i(a_head),
      .b_head_i(b_head),
      .b_valid_i(b_valid),
      .asm_data_i(asm_data),
      .asm_be_i(asm_be),
      .gather_i(x_gather),
      .w_valid_i(w_valid),
      .fetch_chk_valid_i(opq_chk_valid[0]),
      .fetch_chk_id_i(opq_chk_id[0+:ID_W]),
      .fetch_chk_eg_i(opq_chk_eg[0+:EG_W]),
      .fetch_rd_req_i(opq_rd_req[0]),
      .fetch_rd_eg_i(opq_rd_eg[0+:EG_W]),
      .chk_valid_o(prm_chk_valid_o[CHK_A]),
      .chk_id_o(prm_chk_id_o[CHK_A*ID_W+:ID_W]),
      .chk_eg_o(prm_chk_eg_o[CHK_A*EG_W+:EG_W]),
      .chk_ok_i(prm_chk_ok_i[CHK_A]),
      .rd_req_o(prm_rd_req_o[0]),
      .rd_eg_o(prm_rd_eg_o[0+:EG_W]),
      .rd_gnt_i(prm_rd_gnt_i[0]),
      .rd_data_i(prm_rd_data_i[0+:DATA_W]),
      .eg_active_o(eg_active),
      .eg_be_o(eg_be),
      .slide_data_o(slide_data),
      .count_data_o(count_data),
      .iota_run_o(iota_run),
      .slot_elem_o(x_slot_elem),
      .elem_last_o(x_elem_last),
      .gather_go_o(gather_go),
      .gather_active_o(gather_active),
      .gather_idx_end_o(gather_idx_end),
      .g1_valid_o(g1_valid),
      .g1_go_o(g1_go),
      .g1_last_o(g1_last),
      .g2_valid_o(g2_valid),
      .g2_complete_o(g2_complete),
      .g2_eg_o(g2_eg),
      .g2_prog_o(g2_prog),
      .g2_last_o(g2_last),
      .g2_data_o(g2_data),
      .g2_be_o(g2_be),
      .fred_elem_o(fred_elem),
      .compress_sel_o(compress_sel),
      .compress_fill_o(compress_fill),
      .compress_data_o(compress_data),
      .compress_be_o(compress_be),
      .elem0_be_o(elem0_be)
  );

  // Step control and walk counters
  wire x_base_step;
  wire push;
  wire push_write;
  wire [DATA_W-1:0] push_data;
  wire [BYTES-1:0] push_be;
  wire push_last;
  wire [63:0] push_scalar;
  wire [4:0] push_fflags;

  kdy_prm_step u_step (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pq_valid_i(pq_valid),
      .pq_kind_i(pq_kind),
      .pq_prime_i(pq_prime),
      .pq_prime_zero_i(pq_prime_zero),
      .pq_need_a_i(pq_need_a),
      .pq_need_b_i(pq_need_b),
      .pq_lo_i(pq_lo),
      .pq_d_first_i(pq_d_first),
      .pq_d_last_i(pq_d_last),
      .pq_a_first_i(pq_a_first),
      .pq_a_last_i(pq_a_last),
      .pq_offset_eg_i(pq_offset_eg),
      .kind_i(x_kind_q),
      .sub_i(x_sub_q[1:0]),
      .sew_i(x_sew_q),
      .wide_i(x_wide_q),
      .slup_i(x_slup_q),
      .red_kind_i(x_red_kind),
      .mask_kind_i(x_mask_kind),
      .scalar_i(x_scalar_q),
      .hi_i(x_hi_q),
      .base_i(x_base),
      .frm_i(x_frm_q),
      .head_valid_i({c_valid, b_valid, a_valid}),
      .a_head_i(a_head),
      .b_scalar_i(b_head[63:0]),
      .age_ok_i(prm_age_ok_i),
      .v0_ok_i(v0_ok),
      .w_free_i(w_free),
      .slide_data_i(slide_data),
      .eg_be_i(eg_be),
      .count_data_i(count_data),
      .elem0_be_i(elem0_be),
      .iota_run_i(iota_run),
      .slot_elem_i(x_slot_elem),
      .elem_last_i(x_elem_last),
      .gather_go_i(gather_go),
      .gather_active_i(gather_active),
      .gather_idx_end_i(gather_idx_end),
      .g1_go_i(g1_go),
      .g1_last_i(g1_last),
      .g2_valid_i(g2_valid),
      .g2_complete_i(g2_complete),
      .g2_data_i(g2_data),
      .g2_be_i(g2_be),
      .compress_sel_i(compress_sel),
      .compress_fill_i(compress_fill),
      .compress_data_i(compress_data),
      .compress_be_i(compress_be),
      .fred_elem_i(fred_elem),
      .mask_data_i(mask_data),
      .mask_be_i(mask_be),
      .mask_count_i(mask_count),
      .mask_found_i(mask_found),
      .mask_first_i(mask_first),
      .red_mask_valid_i(red_mask_valid),
      .red_busy_i(red_busy),
      .red_acc_i(red_acc),
      .fpu_req_ready_i(fpu_prm_req_ready_i),
      .fpu_rsp_valid_i(fpu_prm_rsp_valid_i),
      .fpu_rsp_data_i(fpu_prm_rsp_data_i),
      .fpu_rsp_flags_i(fpu_prm_rsp_flags_i),
      .slot_o(x_slot),
      .load_o(x_load),
      .run_o(x_run),
      .prime_o(x_prime),
      .d_o(x_d),
      .elem_o(x_elem),
      .count_o(x_count),
      .found_o(x_found),
      .need_b_o(x_need_b),
      .slide_hi_o(slide_hi),
      .window_o(x_window),
      .asm_data_o(asm_data),
      .asm_be_o(asm_be),
      .base_step_o(x_base_step),
      .pop_a_o(a_pop),
      .pop_b_o(b_pop),
      .pop_c_o(c_pop),
      .red_init_o(red_init),
      .red_mask_o(red_mask),
      .red_step_o(red_step),
      .red_fold_o(red_fold),
      .push_o(push),
      .push_write_o(push_write),
      .push_data_o(push_data),
      .push_be_o(push_be),
      .push_last_o(push_last),
      .push_scalar_o(push_scalar),
      .fflags_o(push_fflags),
      .fpu_req_valid_o(prm_fpu_req_valid_o),
      .fpu_req_op_o(prm_fpu_req_op_o),
      .fpu_req_dbl_o(prm_fpu_req_dbl_o),
      .fpu_req_rm_o(prm_fpu_req_rm_o),
      .fpu_req_a_o(prm_fpu_req_a_o),
      .fpu_req_b_o(prm_fpu_req_b_o)
  );

  assign prm_age_id_o = x_id_q;

  // A funnel moves the window pair down by the slide's byte shift, or by a
  // whole EG for a slide-up and for a copy without a window
  wire slot_up = (pq_kind == KDY_PRM_SLUP);
  wire [4:0] slot_shift = {1'b0, pq_shift};
  wire [4:0] slot_slide_bytes = !pq_prime ? 5'd16 : slot_up ? 5'd16 - slot_shift : slot_shift;

  // Track the first element of the current EG and the element bounds relative
  // to it in registers, which keeps an adder off the element masks
  wire [VL_W-1:0] x_epe = 9'd16 >> x_sew_q;
  wire slot_red = (pq_kind == KDY_PRM_RED) | (pq_kind == KDY_PRM_FRED);
  wire [CNT_W-1:0] slot_first = slot_red ? pq_a_first : pq_d_first;
  wire [VL_W-1:0] slot_base = {4'd0, slot_first} << (3'd4 - {1'b0, pq_sew});

  always @(posedge clk_i) begin
    if (x_load) begin
      x_base_q <= slot_base;
      lo_rel   <= $signed({1'b0, pq_lo}) - $signed({1'b0, slot_base});
      hi_rel   <= $signed({1'b0, pq_hi}) - $signed({1'b0, slot_base});
      from_rel <= $signed({1'b0, pq_zero_from}) - $signed({1'b0, slot_base});
    end else if (x_base_step) begin
      x_base_q <= x_base_q + x_epe;
      lo_rel   <= lo_rel - $signed({1'b0, x_epe});
      hi_rel   <= hi_rel - $signed({1'b0, x_epe});
      from_rel <= from_rel - $signed({1'b0, x_epe});
    end
  end

  // Load the instruction controls when the slot is entered
  always @(posedge clk_i) begin
    if (x_load) begin
      x_kind_q <= pq_kind;
      x_red_kind_q <= slot_red;
      x_slup_q <= slot_up;
      x_sub_q <= pq_sub;
      x_wide_q <= pq_wide;
      x_vm_q <= pq_vm;
      x_sew_q <= pq_sew;
      x_scalar_q <= pq_scalar;
      x_lo_q <= pq_lo;
      x_hi_q <= pq_hi;
      x_vlmax_q <= pq_vlmax;
      x_zero_from_q <= pq_zero_from;
      x_slide_bytes_q <= slot_slide_bytes;
      x_dst_base_q <= pq_dst_base;
      x_s2_base_q <= pq_s2_base;
      x_id_q <= pq_id;
      x_frm_q <= pq_frm;
    end
  end

  // Write stage
  kdy_prm_wb u_wb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .id_i(x_id_q),
      .x_push_i(push),
      .x_write_i(push_write),
      .x_eg_i(x_dst_base_q + {1'b0, x_d}),
      .x_data_i(push_data),
      .x_be_i(push_be),
      .x_last_i(push_last),
      .x_prog_i(x_d + 1'b1),
      .x_scalar_i(push_scalar),
      .x_fflags_i(push_fflags),
      .g2_push_i(g2_valid & g2_complete),
      .g2_eg_i(g2_eg),
      .g2_data_i(g2_data),
      .g2_be_i(g2_be),
      .g2_last_i(g2_last),
      .g2_prog_i(g2_prog),
      .chk_valid_o(prm_chk_valid_o[CHK_W]),
      .chk_id_o(prm_chk_id_o[CHK_W*ID_W+:ID_W]),
      .chk_eg_o(prm_chk_eg_o[CHK_W*EG_W+:EG_W]),
      .chk_ok_i(prm_chk_ok_i[CHK_W]),
      .wr_req_o(prm_wr_req_o),
      .wr_eg_o(prm_wr_eg_o),
      .wr_data_o(prm_wr_data_o),
      .wr_be_o(prm_wr_be_o),
      .wr_gnt_i(prm_wr_gnt_i),
      .valid_o(w_valid),
      .free_o(w_free),
      .dst_upd_valid_o(prm_dst_upd_valid_o),
      .dst_upd_id_o(prm_dst_upd_id_o),
      .dst_upd_prog_o(prm_dst_upd_prog_o),
      .done_o(done_fire),
      .done_id_o(prm_done_id_o),
      .done_fflags_o(prm_done_fflags_o),
      .done_scalar_o(prm_done_scalar_o)
  );

  assign prm_chk_write_o = 5'b10000;
  assign prm_done_valid_o = done_fire;

  // Every source counts as unread until done, because gathers, slides and
  // reductions read their sources out of order
  assign prm_src_upd_valid_o = {KDY_SRCS{1'b0}};
  assign prm_src_upd_id_o = {ID_W{1'b0}};
  assign prm_src_upd_prog_o = {(KDY_SRCS * CNT_W) {1'b0}};

  // Only the checker reads the head id
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, pq_head_id};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
