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

  // Execute phases
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_AGE = 3'd1;
  localparam [2:0] PH_PRIME = 3'd2;
  localparam [2:0] PH_RUN = 3'd3;
  localparam [2:0] PH_FOLD = 3'd4;
  localparam [2:0] PH_FREQ = 3'd5;
  localparam [2:0] PH_FWAIT = 3'd6;
  localparam [2:0] PH_FLUSH = 3'd7;

  // Decode the issued instruction
  wire [KIND_W-1:0] iss_kind;
  wire [2:0] iss_sub;
  wire iss_wide;
  wire iss_vm;
  wire [1:0] iss_sew;
  wire [63:0] iss_scalar;
  wire [VL_W-1:0] iss_lo;
  wire [VL_W-1:0] iss_hi;
  wire [VL_W-1:0] iss_vlmax;
  wire [VL_W-1:0] iss_zero_from;
  wire [3:0] iss_shift;
  wire [CNT_W-1:0] iss_offset_eg;
  wire iss_prime;
  wire iss_prime_zero;
  wire [CNT_W-1:0] iss_d_first;
  wire [CNT_W-1:0] iss_d_last;
  wire iss_need_a;
  wire [CNT_W-1:0] iss_a_first;
  wire [CNT_W-1:0] iss_a_last;
  wire iss_need_b;
  wire [CNT_W-1:0] iss_b_first;
  wire [CNT_W-1:0] iss_b_last;
  wire iss_need_c;

  kdy_prm_dec u_dec (
      .dec_bus_i       (dsp_iss_bus_i),
      .dec_kind_o      (iss_kind),
      .dec_sub_o       (iss_sub),
      .dec_wide_o      (iss_wide),
      .dec_vm_o        (iss_vm),
      .dec_sew_o       (iss_sew),
      .dec_scalar_o    (iss_scalar),
      .dec_lo_o        (iss_lo),
      .dec_hi_o        (iss_hi),
      .dec_vlmax_o     (iss_vlmax),
      .dec_zero_from_o (iss_zero_from),
      .dec_shift_o     (iss_shift),
      .dec_offset_eg_o (iss_offset_eg),
      .dec_prime_o     (iss_prime),
      .dec_prime_zero_o(iss_prime_zero),
      .dec_d_first_o   (iss_d_first),
      .dec_d_last_o    (iss_d_last),
      .dec_need_a_o    (iss_need_a),
      .dec_a_first_o   (iss_a_first),
      .dec_a_last_o    (iss_a_last),
      .dec_need_b_o    (iss_need_b),
      .dec_b_first_o   (iss_b_first),
      .dec_b_last_o    (iss_b_last),
      .dec_need_c_o    (iss_need_c)
  );

  wire [EG_W-1:0] iss_dst_base = dsp_iss_bus_i[KDY_ISS_DST_BASE+:EG_W];
  wire [EG_W-1:0] iss_s1_base = dsp_iss_bus_i[KDY_ISS_S1_BASE+:EG_W];
  wire [EG_W-1:0] iss_s2_base = dsp_iss_bus_i[KDY_ISS_S2_BASE+:EG_W];
  wire [2:0] iss_frm = dsp_iss_bus_i[KDY_ISS_FRM+:3];

  // Pipe queue
  reg [1:0] pq_valid_q;
  reg pq_head_q;
  reg pq_tail_q;
  reg [1:0] pq_need_a_q;
  reg [1:0] pq_need_b_q;
  reg [1:0] pq_need_c_q;
  reg [ID_W-1:0] pq_id_q[0:1];
  reg [KIND_W-1:0] pq_kind_q[0:1];
  reg [2:0] pq_sub_q[0:1];
  reg pq_wide_q[0:1];
  reg pq_vm_q[0:1];
  reg [1:0] pq_sew_q[0:1];
  reg [63:0] pq_scalar_q[0:1];
  reg [VL_W-1:0] pq_lo_q[0:1];
  reg [VL_W-1:0] pq_hi_q[0:1];
  reg [VL_W-1:0] pq_vlmax_q[0:1];
  reg [VL_W-1:0] pq_zero_from_q[0:1];
  reg [3:0] pq_shift_q[0:1];
  reg [CNT_W-1:0] pq_offset_eg_q[0:1];
  reg pq_prime_q[0:1];
  reg pq_prime_zero_q[0:1];
  reg [CNT_W-1:0] pq_d_first_q[0:1];
  reg [CNT_W-1:0] pq_d_last_q[0:1];
  reg [CNT_W-1:0] pq_a_first_q[0:1];
  reg [CNT_W-1:0] pq_a_last_q[0:1];
  reg [CNT_W-1:0] pq_b_first_q[0:1];
  reg [CNT_W-1:0] pq_b_last_q[0:1];
  reg [CNT_W-1:0] pq_c_first_q[0:1];
  reg [EG_W-1:0] pq_dst_base_q[0:1];
  reg [EG_W-1:0] pq_s1_base_q[0:1];
  reg [EG_W-1:0] pq_s2_base_q[0:1];
  reg [2:0] pq_frm_q[0:1];

  wire done_fire;

  assign prm_room_o = ~(pq_valid_q[0] & pq_valid_q[1]);
  assign prm_idle_o = ~(pq_valid_q[0] | pq_valid_q[1]);

  // Track occupancy
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_valid_q  <= 2'b00;
      pq_head_q   <= 1'b0;
      pq_tail_q   <= 1'b0;
      pq_need_a_q <= 2'b00;
      pq_need_b_q <= 2'b00;
      pq_need_c_q <= 2'b00;
    end else begin
      if (done_fire) begin
        pq_valid_q[pq_head_q] <= 1'b0;
        pq_head_q             <= ~pq_head_q;
      end
      if (seq_prm_valid_i) begin
        pq_valid_q[pq_tail_q]  <= 1'b1;
        pq_tail_q              <= ~pq_tail_q;
        pq_need_a_q[pq_tail_q] <= iss_need_a;
        pq_need_b_q[pq_tail_q] <= iss_need_b;
        pq_need_c_q[pq_tail_q] <= iss_need_c;
      end
    end
  end

  // Hold the instruction fields
  always @(posedge clk_i) begin
    if (seq_prm_valid_i) begin
      pq_id_q[pq_tail_q]         <= seq_iss_id_i;
      pq_kind_q[pq_tail_q]       <= iss_kind;
      pq_sub_q[pq_tail_q]        <= iss_sub;
      pq_wide_q[pq_tail_q]       <= iss_wide;
      pq_vm_q[pq_tail_q]         <= iss_vm;
      pq_sew_q[pq_tail_q]        <= iss_sew;
      pq_scalar_q[pq_tail_q]     <= iss_scalar;
      pq_lo_q[pq_tail_q]         <= iss_lo;
      pq_hi_q[pq_tail_q]         <= iss_hi;
      pq_vlmax_q[pq_tail_q]      <= iss_vlmax;
      pq_zero_from_q[pq_tail_q]  <= iss_zero_from;
      pq_shift_q[pq_tail_q]      <= iss_shift;
      pq_offset_eg_q[pq_tail_q]  <= iss_offset_eg;
      pq_prime_q[pq_tail_q]      <= iss_prime;
      pq_prime_zero_q[pq_tail_q] <= iss_prime_zero;
      pq_d_first_q[pq_tail_q]    <= iss_d_first;
      pq_d_last_q[pq_tail_q]     <= iss_d_last;
      pq_a_first_q[pq_tail_q]    <= iss_a_first;
      pq_a_last_q[pq_tail_q]     <= iss_a_last;
      pq_b_first_q[pq_tail_q]    <= iss_b_first;
      pq_b_last_q[pq_tail_q]     <= iss_b_last;
      pq_c_first_q[pq_tail_q]    <= iss_d_first;
      pq_dst_base_q[pq_tail_q]   <= iss_dst_base;
      pq_s1_base_q[pq_tail_q]    <= iss_s1_base;
      pq_s2_base_q[pq_tail_q]    <= iss_s2_base;
      pq_frm_q[pq_tail_q]        <= iss_frm;
    end
  end

  // Execute state
  reg [2:0] x_phase_q;
  reg x_slot_q;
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
  reg [CNT_W-1:0] x_offset_eg_q;
  reg [4:0] x_slide_bytes_q;
  reg x_prime_zero_q;
  reg [CNT_W-1:0] x_d_last_q;
  reg x_need_a_q;
  reg x_need_b_q;
  reg [CNT_W-1:0] x_a_last_q;
  reg [EG_W-1:0] x_dst_base_q;
  reg [EG_W-1:0] x_s2_base_q;
  reg [ID_W-1:0] x_id_q;
  reg [2:0] x_frm_q;

  reg [CNT_W-1:0] x_d_q;
  reg [CNT_W-1:0] x_src_q;
  reg [VL_W-1:0] x_elem_q;
  reg x_first_q;
  reg [VL_W-1:0] x_count_q;
  reg x_found_q;
  reg [7:0] x_first_idx_q;
  reg [1:0] x_fold_q;
  reg [63:0] x_facc_q;
  reg [63:0] x_felem_q;
  reg x_fstage_q;
  reg [4:0] x_fflags_q;
  reg [DATA_W-1:0] x_window_q;
  reg [DATA_W-1:0] asm_data_q;
  reg [BYTES-1:0] asm_be_q;

  wire x_load = (x_phase_q == PH_IDLE) & pq_valid_q[x_slot_q];
  wire x_run = (x_phase_q == PH_RUN);
  wire x_gather = x_run & (x_kind_q == KDY_PRM_GATHER);
  reg g1_valid_q;

  // Element geometry
  wire [2:0] x_epe_log = 3'd4 - {1'b0, x_sew_q};
  wire [3:0] x_epe_mask = 4'hf >> x_sew_q;
  wire [3:0] x_byte_mask = (4'd1 << x_sew_q) - 4'd1;
  reg x_red_kind_q;
  reg x_slup_q;
  wire x_red_kind = x_red_kind_q;
  wire x_elem_kind = (x_kind_q == KDY_PRM_GATHER) | (x_kind_q == KDY_PRM_COMPRESS) |
                     (x_kind_q == KDY_PRM_FRED);
  wire x_mask_kind = (x_kind_q == KDY_PRM_MLOGIC) | (x_kind_q == KDY_PRM_MSET) |
                     (x_kind_q == KDY_PRM_CPOP) | (x_kind_q == KDY_PRM_FIRST);
  wire [VL_W-1:0] x_base = {4'd0, x_red_kind ? x_src_q : x_d_q} << x_epe_log;

  // Operand fetch
  wire [DATA_W-1:0] a_head;
  wire [DATA_W-1:0] b_head;
  wire [DATA_W-1:0] c_head;
  wire a_valid;
  wire b_valid;
  wire c_valid;
  wire a_pop;
  wire b_pop;
  wire c_pop;
  wire fetch_a_chk_valid;
  wire [ID_W-1:0] fetch_a_chk_id;
  wire [EG_W-1:0] fetch_a_chk_eg;
  wire fetch_a_rd_req;
  wire [EG_W-1:0] fetch_a_rd_eg;
  wire [2:0] fetch_prog_valid;
  wire [2:0] fetch_prog_slot;
  wire [3*CNT_W-1:0] fetch_prog;

  wire [2*ID_W-1:0] slot_id = {pq_id_q[1], pq_id_q[0]};

  // vrgather reads its data EGs on port A, so the A fetch waits while a
  // gather request is pending
  kdy_alu_fetch #(
      .DEPTH (3),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (4),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_prm_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s2_base),
      .enq_first_i (iss_a_first[3:0]),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_a_q),
      .slot_base_i ({pq_s2_base_q[1], pq_s2_base_q[0]}),
      .slot_first_i({pq_a_first_q[1][3:0], pq_a_first_q[0][3:0]}),
      .slot_last_i ({pq_a_last_q[1][3:0], pq_a_last_q[0][3:0]}),
      .slot_id_i   (slot_id),
      .chk_valid_o (fetch_a_chk_valid),
      .chk_id_o    (fetch_a_chk_id),
      .chk_eg_o    (fetch_a_chk_eg),
      .chk_ok_i    (prm_chk_ok_i[CHK_A] & ~g1_valid_q),
      .rd_req_o    (fetch_a_rd_req),
      .rd_eg_o     (fetch_a_rd_eg),
      .rd_gnt_i    (prm_rd_gnt_i[0] & ~g1_valid_q),
      .rd_data_i   (prm_rd_data_i[0+:DATA_W]),
      .head_valid_o(a_valid),
      .head_data_o (a_head),
      .pop_i       (a_pop),
      .prog_valid_o(fetch_prog_valid[0]),
      .prog_slot_o (fetch_prog_slot[0]),
      .prog_o      (fetch_prog[0+:CNT_W])
  );

  kdy_alu_fetch #(
      .DEPTH (3),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (4),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_prm_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s1_base),
      .enq_first_i (iss_b_first[3:0]),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_b_q),
      .slot_base_i ({pq_s1_base_q[1], pq_s1_base_q[0]}),
      .slot_first_i({pq_b_first_q[1][3:0], pq_b_first_q[0][3:0]}),
      .slot_last_i ({pq_b_last_q[1][3:0], pq_b_last_q[0][3:0]}),
      .slot_id_i   (slot_id),
      .chk_valid_o (prm_chk_valid_o[CHK_B]),
      .chk_id_o    (prm_chk_id_o[CHK_B*ID_W+:ID_W]),
      .chk_eg_o    (prm_chk_eg_o[CHK_B*EG_W+:EG_W]),
      .chk_ok_i    (prm_chk_ok_i[CHK_B]),
      .rd_req_o    (prm_rd_req_o[1]),
      .rd_eg_o     (prm_rd_eg_o[1*EG_W+:EG_W]),
      .rd_gnt_i    (prm_rd_gnt_i[1]),
      .rd_data_i   (prm_rd_data_i[1*DATA_W+:DATA_W]),
      .head_valid_o(b_valid),
      .head_data_o (b_head),
      .pop_i       (b_pop),
      .prog_valid_o(fetch_prog_valid[1]),
      .prog_slot_o (fetch_prog_slot[1]),
      .prog_o      (fetch_prog[1*CNT_W+:CNT_W])
  );

  // Old mask destination, one EG at a time
  kdy_alu_fetch #(
      .DEPTH (1),
      .PTR_W (1),
      .CNT_W (1),
      .IDX_W (4),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_c (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_prm_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_dst_base),
      .enq_first_i (iss_d_first[3:0]),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_c_q),
      .slot_base_i ({pq_dst_base_q[1], pq_dst_base_q[0]}),
      .slot_first_i({pq_c_first_q[1][3:0], pq_c_first_q[0][3:0]}),
      .slot_last_i ({pq_d_last_q[1][3:0], pq_d_last_q[0][3:0]}),
      .slot_id_i   (slot_id),
      .chk_valid_o (prm_chk_valid_o[CHK_C]),
      .chk_id_o    (prm_chk_id_o[CHK_C*ID_W+:ID_W]),
      .chk_eg_o    (prm_chk_eg_o[CHK_C*EG_W+:EG_W]),
      .chk_ok_i    (prm_chk_ok_i[CHK_C]),
      .rd_req_o    (prm_rd_req_o[2]),
      .rd_eg_o     (prm_rd_eg_o[2*EG_W+:EG_W]),
      .rd_gnt_i    (prm_rd_gnt_i[2]),
      .rd_data_i   (prm_rd_data_i[2*DATA_W+:DATA_W]),
      .head_valid_o(c_valid),
      .head_data_o (c_head),
      .pop_i       (c_pop),
      .prog_valid_o(fetch_prog_valid[2]),
      .prog_slot_o (fetch_prog_slot[2]),
      .prog_o      (fetch_prog[2*CNT_W+:CNT_W])
  );

  // Mask bits of the current EG from v0
  reg [15:0] v0_chunk;
  integer row;

  always @* begin
    v0_chunk = 16'd0;
    for (row = 0; row < 16; row = row + 1) begin
      if (x_base[7:4] == row[3:0]) v0_chunk = vrf_v0_i[16*row+:16];
    end
  end

  wire [15:0] v0_bits = v0_chunk >> x_base[3:0];
  wire v0_elem = vrf_v0_i[x_elem_q[7:0]];
  wire [DATA_W-1:0] v0_half = x_d_q[0] ? vrf_v0_i[DATA_W+:DATA_W] : vrf_v0_i[0+:DATA_W];
  wire x_uses_v0 = ~x_vm_q & (x_run | (x_phase_q == PH_PRIME));

  reg [EG_W-1:0] v0_eg;

  always @* begin
    if (x_elem_kind) v0_eg = {5'd0, x_elem_q[7]};
    else if (x_mask_kind) v0_eg = {5'd0, x_d_q[0]};
    else v0_eg = {5'd0, x_base[7]};
  end

  wire v0_ok = ~x_uses_v0 | prm_chk_ok_i[CHK_V0];

  assign prm_chk_valid_o[CHK_V0] = x_uses_v0;
  assign prm_chk_id_o[CHK_V0*ID_W+:ID_W] = x_id_q;
  assign prm_chk_eg_o[CHK_V0*EG_W+:EG_W] = v0_eg;

  // Body and active elements of an EG step
  reg [15:0] eg_body;
  reg [15:0] eg_active;
  integer elem;

  // Compare each element's offset in the EG with the bounds less the EG base,
  // so no element needs an adder of its own
  wire signed [VL_W:0] lo_rel = $signed({1'b0, x_lo_q}) - $signed({1'b0, x_base});
  wire signed [VL_W:0] hi_rel = $signed({1'b0, x_hi_q}) - $signed({1'b0, x_base});
  wire signed [VL_W:0] from_rel = $signed({1'b0, x_zero_from_q}) - $signed({1'b0, x_base});

  always @* begin
    for (elem = 0; elem < 16; elem = elem + 1) begin
      eg_body[elem] = (elem[3:0] <= x_epe_mask) & (lo_rel <= $signed({6'd0, elem[3:0]})) &
          (hi_rel > $signed({6'd0, elem[3:0]}));
      eg_active[elem] = eg_body[elem] & (x_vm_q | v0_bits[elem]) &
                        (~x_slup_q | (from_rel <= $signed({6'd0, elem[3:0]})));
    end
  end

  // Element access helpers
  function [63:0] elem_get;
    input [DATA_W-1:0] data;
    input [1:0] sew;
    input [3:0] idx;
    begin
      case (sew)
        2'd0: elem_get = {56'd0, data[8*idx+:8]};
        2'd1: elem_get = {48'd0, data[16*idx[2:0]+:16]};
        2'd2: elem_get = {32'd0, data[32*idx[1:0]+:32]};
        default: elem_get = data[64*idx[0]+:64];
      endcase
    end
  endfunction

  function [DATA_W-1:0] elem_put;
    input [DATA_W-1:0] data;
    input [63:0] value;
    input [1:0] sew;
    input [3:0] idx;
    reg [2:0] mask;
    reg [2:0] pick;
    integer b;
    begin
      elem_put = data;
      mask = (3'd1 << sew) - 3'd1;
      for (b = 0; b < BYTES; b = b + 1) begin
        pick = b[2:0] & mask;
        if ((b[3:0] >> sew) == idx) elem_put[8*b+:8] = value[8*pick+:8];
      end
    end
  endfunction

  function [BYTES-1:0] elem_bytes;
    input [15:0] elems;
    input [1:0] sew;
    integer b;
    begin
      for (b = 0; b < BYTES; b = b + 1) begin
        elem_bytes[b] = elems[b[3:0]>>sew];
      end
    end
  endfunction

  // Write stage
  reg w_valid_q;
  reg w_write_q;
  reg [EG_W-1:0] w_eg_q;
  reg [DATA_W-1:0] w_data_q;
  reg [BYTES-1:0] w_be_q;
  reg w_last_q;
  reg [ID_W-1:0] w_id_q;
  reg [CNT_W-1:0] w_prog_q;
  reg [63:0] w_scalar_q;
  reg [4:0] w_fflags_q;

  wire w_fire = prm_wr_req_o & prm_wr_gnt_i;
  wire w_leave = w_fire | (w_valid_q & ~w_write_q);
  wire w_free = ~w_valid_q | w_leave;

  // Slide data
  wire a_avail = x_need_a_q & (x_src_q <= x_a_last_q) & (~x_slup_q | (x_d_q >= x_offset_eg_q));
  wire [DATA_W-1:0] slide_hi = a_avail ? a_head : {DATA_W{1'b0}};
  wire [2*DATA_W-1:0] slide_pair = {slide_hi, x_window_q};
  wire [2*DATA_W-1:0] slide_all = slide_pair >> {x_slide_bytes_q, 3'd0};
  reg [DATA_W-1:0] slide_data;
  reg [VL_W-1:0] byte_elem;
  reg [3:0] byte_idx4;
  reg [2:0] scalar_pick;
  integer b;

  always @* begin
    slide_data = slide_all[0+:DATA_W];
    for (b = 0; b < BYTES; b = b + 1) begin
      byte_idx4   = b[3:0];
      byte_elem   = x_base + {5'd0, byte_idx4 >> x_sew_q};
      scalar_pick = byte_idx4[2:0] & x_byte_mask[2:0];
      if ((x_kind_q == KDY_PRM_SLDN) && (byte_elem >= x_zero_from_q)) slide_data[8*b+:8] = 8'd0;
      if (x_sub_q[0] && (((x_kind_q == KDY_PRM_SLDN) && (byte_elem == x_hi_q - 1'b1)) ||
                         ((x_kind_q == KDY_PRM_SLUP) && (byte_elem == 9'd0)))) begin
        slide_data[8*b+:8] = x_scalar_q[8*scalar_pick+:8];
      end
    end
  end

  // Index and element-number results
  reg [15:0] iota_chunk;

  always @* begin
    iota_chunk = 16'd0;
    for (row = 0; row < 8; row = row + 1) begin
      if (x_base[6:4] == row[2:0]) iota_chunk = a_head[16*row+:16];
    end
  end

  wire [15:0] iota_window = iota_chunk >> x_base[3:0];
  wire [15:0] iota_bits = iota_window & eg_active;
  reg [VL_W-1:0] iota_val[0:15];
  reg [3:0] count_byte;
  reg [4:0] iota_run;
  reg [DATA_W-1:0] count_data;
  reg [VL_W-1:0] count_val;

  always @* begin
    iota_run = 5'd0;
    for (elem = 0; elem < 16; elem = elem + 1) begin
      iota_val[elem] = x_count_q + {4'd0, iota_run};
      iota_run = iota_run + {4'd0, iota_bits[elem]};
    end
    for (b = 0; b < BYTES; b = b + 1) begin
      count_byte = b[3:0];
      count_val = (x_kind_q == KDY_PRM_VID) ? x_base + {5'd0, count_byte >> x_sew_q} :
                  iota_val[count_byte>>x_sew_q];
      case (count_byte & x_byte_mask)
        4'd0: count_data[8*b+:8] = count_val[7:0];
        4'd1: count_data[8*b+:8] = {7'd0, count_val[8]};
        default: count_data[8*b+:8] = 8'd0;
      endcase
    end
  end

  // Mask group step
  wire [DATA_W-1:0] mask_data;
  wire [BYTES-1:0] mask_be;
  wire [7:0] mask_count;
  wire mask_found;
  wire [6:0] mask_first;

  kdy_prm_mask u_mask (
      .kind_i (x_kind_q),
      .sub_i  (x_sub_q),
      .found_i(x_found_q),
      .eg_i   (x_d_q[0]),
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
  wire red_step;
  wire red_fold;
  wire [1:0] red_width = x_sew_q + {1'b0, x_wide_q};
  wire [1:0] red_folds = 2'd3 - red_width;

  kdy_prm_red u_red (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (x_sub_q),
      .sew_i        (x_sew_q),
      .wide_i       (x_wide_q),
      .signed_i     (x_sub_q[0]),
      .init_i       (red_init),
      .init_data_i  (b_head),
      .step_i       (red_step),
      .step_data_i  (a_head),
      .step_active_i(eg_active),
      .fold_i       (red_fold),
      .busy_o       (red_busy),
      .acc_o        (red_acc)
  );

  // Gather element stage, one element per cycle
  reg g2_valid_q;
  reg g2_read_q;
  reg g2_active_q;
  reg g2_complete_q;
  reg g2_last_q;
  reg [3:0] g2_slot_q;
  reg [3:0] g2_src_slot_q;
  reg [EG_W-1:0] g2_eg_q;
  reg [CNT_W-1:0] g2_prog_q;

  wire gather_vv = x_need_b_q;
  wire [3:0] x_slot_elem = x_elem_q[3:0] & x_epe_mask;
  wire x_elem_last = (x_elem_q == x_hi_q - 1'b1);
  wire [63:0] gather_index = x_sub_q[0] ? elem_get(
      b_head, 2'd1, {1'b0, x_elem_q[2:0]}
  ) : gather_vv ? elem_get(
      b_head, x_sew_q, x_slot_elem
  ) : x_scalar_q;
  wire gather_in_range = (gather_index[63:VL_W] == {(64 - VL_W) {1'b0}}) &
                         (gather_index[VL_W-1:0] < x_vlmax_q);
  wire gather_active = x_vm_q | v0_elem;
  wire gather_read = gather_active & gather_in_range;
  wire [VL_W-1:0] gather_src_eg = gather_index[VL_W-1:0] >> x_epe_log;
  wire gather_complete = (x_slot_elem == x_epe_mask) | x_elem_last;
  wire [VL_W-1:0] gather_d = x_elem_q >> x_epe_log;
  wire gather_idx_end = x_sub_q[0] ? (x_elem_q[2:0] == 3'd7) : (x_slot_elem == x_epe_mask);

  // Request stage. The source EG of each element is registered before its
  // scoreboard check, because the index select and the bound compare in front
  // of the check and the bank arbiter miss the cycle.
  reg g1_read_q;
  reg g1_active_q;
  reg g1_complete_q;
  reg g1_last_q;
  reg [3:0] g1_slot_q;
  reg [3:0] g1_src_slot_q;
  reg [EG_W-1:0] g1_src_eg_q;
  reg [EG_W-1:0] g1_eg_q;
  reg [CNT_W-1:0] g1_prog_q;

  // Send the last element of an EG only while the write register is empty, because
  // the arriving element cannot be held
  wire g1_room = ~g1_complete_q | (~w_valid_q & ~(g2_valid_q & g2_complete_q));
  wire g1_ready = g1_valid_q & g1_room;
  wire g1_go = g1_ready & (~g1_read_q | (prm_chk_ok_i[CHK_A] & prm_rd_gnt_i[0]));
  wire g1_free = ~g1_valid_q | g1_go;
  wire gather_more = (x_elem_q != x_hi_q);
  wire gather_go = x_gather & gather_more & (~gather_vv | b_valid) & v0_ok & g1_free;

  assign prm_chk_valid_o[CHK_A] = g1_valid_q ? g1_ready & g1_read_q : fetch_a_chk_valid;
  assign prm_chk_id_o[CHK_A*ID_W+:ID_W] = g1_valid_q ? x_id_q : fetch_a_chk_id;
  assign prm_chk_eg_o[CHK_A*EG_W+:EG_W] = g1_valid_q ? g1_src_eg_q : fetch_a_chk_eg;
  assign prm_rd_req_o[0] = g1_valid_q ? g1_ready & g1_read_q & prm_chk_ok_i[CHK_A] : fetch_a_rd_req;
  assign prm_rd_eg_o[0+:EG_W] = g1_valid_q ? g1_src_eg_q : fetch_a_rd_eg;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
    end else begin
      if (gather_go) g1_valid_q <= 1'b1;
      else if (g1_go) g1_valid_q <= 1'b0;
      g2_valid_q <= g1_go;
    end
  end

  always @(posedge clk_i) begin
    if (gather_go) begin
      g1_read_q     <= gather_read;
      g1_active_q   <= gather_active;
      g1_complete_q <= gather_complete;
      g1_last_q     <= x_elem_last;
      g1_slot_q     <= x_slot_elem;
      g1_src_slot_q <= gather_index[3:0] & x_epe_mask;
      g1_src_eg_q   <= x_s2_base_q + gather_src_eg[EG_W-1:0];
      g1_eg_q       <= x_dst_base_q + gather_d[EG_W-1:0];
      g1_prog_q     <= gather_d[CNT_W-1:0] + 1'b1;
    end
    if (g1_go) begin
      g2_read_q     <= g1_read_q;
      g2_active_q   <= g1_active_q;
      g2_complete_q <= g1_complete_q;
      g2_last_q     <= g1_last_q;
      g2_slot_q     <= g1_slot_q;
      g2_src_slot_q <= g1_src_slot_q;
      g2_eg_q       <= g1_eg_q;
      g2_prog_q     <= g1_prog_q;
    end
  end

  wire [63:0] g2_value = g2_read_q ? elem_get(
      prm_rd_data_i[0+:DATA_W], x_sew_q, g2_src_slot_q
  ) : 64'd0;
  wire [DATA_W-1:0] g2_data = g2_active_q ? elem_put(
      asm_data_q, g2_value, x_sew_q, g2_slot_q
  ) : asm_data_q;
  wire [BYTES-1:0] g2_be = asm_be_q | (g2_active_q ? elem_bytes(
      16'd1 << g2_slot_q, x_sew_q
  ) : 16'd0);

  // Step control of the execute stage
  wire x_eg_last = (x_d_q == x_d_last_q);
  wire x_slide = (x_kind_q == KDY_PRM_MOVE) | (x_kind_q == KDY_PRM_SLDN) | (x_kind_q == KDY_PRM_SLUP);
  wire [VL_W-1:0] x_base_next = x_base + {4'd0, x_epe_mask} + 9'd1;
  wire iota_mask_end = x_eg_last | (x_base_next[6:0] == 7'd0);
  wire [63:0] fred_elem = elem_get(a_head, x_sew_q, x_slot_elem);
  wire fred_dbl_add = (x_sew_q == 2'd3) | x_wide_q;
  wire [1:0] fred_op = x_sub_q[1] ? (x_sub_q[0] ? KDY_PRM_FOP_MAX : KDY_PRM_FOP_MIN) : KDY_PRM_FOP_ADD;
  wire fred_widen = x_wide_q & ~x_fstage_q;
  wire [3:0] compress_slot = x_count_q[3:0] & x_epe_mask;
  wire compress_sel = b_head[x_elem_q[6:0]];
  wire compress_fill = compress_sel & (compress_slot == x_epe_mask);
  wire [DATA_W-1:0] compress_data = elem_put(
      asm_data_q, elem_get(a_head, x_sew_q, x_slot_elem), x_sew_q, compress_slot
  );
  wire [BYTES-1:0] compress_be = asm_be_q | elem_bytes(16'd1 << compress_slot, x_sew_q);
  wire [1:0] result_width = x_red_kind ? red_width : x_sew_q;
  wire [BYTES-1:0] elem0_be = elem_bytes(16'd1, result_width);

  // Scalar results
  reg [63:0] mvxs_value;

  always @* begin
    case (x_sew_q)
      2'd0: mvxs_value = {{56{a_head[7]}}, a_head[7:0]};
      2'd1: mvxs_value = {{48{a_head[15]}}, a_head[15:0]};
      2'd2: mvxs_value = {{32{a_head[31] | x_sub_q[0]}}, a_head[31:0]};
      default: mvxs_value = a_head[63:0];
    endcase
  end

  wire [VL_W-1:0] cpop_total = x_count_q + {1'b0, mask_count};
  wire [63:0] first_value = x_found_q ? {56'd0, x_first_idx_q} :
                            (mask_found ? {56'd0, x_d_q[0], mask_first} : {64{1'b1}});

  reg x_go;
  reg x_turn;
  reg [2:0] x_phase_next;
  reg push;
  reg push_write;
  reg [DATA_W-1:0] push_data;
  reg [BYTES-1:0] push_be;
  reg push_last;
  reg [63:0] push_scalar;
  reg pop_a;
  reg pop_b;
  reg pop_c;
  reg red_init_r;
  reg red_step_r;
  reg red_fold_r;
  reg fred_req;

  always @* begin
    x_go = 1'b0;
    x_turn = 1'b0;
    x_phase_next = x_phase_q;
    push = 1'b0;
    push_write = 1'b1;
    push_data = slide_data;
    push_be = elem_bytes(eg_active, x_sew_q);
    push_last = x_eg_last;
    push_scalar = 64'd0;
    pop_a = 1'b0;
    pop_b = 1'b0;
    pop_c = 1'b0;
    red_init_r = 1'b0;
    red_step_r = 1'b0;
    red_fold_r = 1'b0;
    fred_req = 1'b0;
    case (x_phase_q)
      PH_AGE: begin
        if (prm_age_ok_i) x_phase_next = PH_RUN;
      end
      PH_PRIME: begin
        if (x_kind_q == KDY_PRM_SLDN ? a_avail : ~x_prime_zero_q) begin
          x_go  = a_valid;
          pop_a = a_valid;
        end else begin
          x_go = 1'b1;
        end
        if (x_go) x_phase_next = PH_RUN;
      end
      PH_RUN: begin
        case (x_kind_q)
          KDY_PRM_MOVE, KDY_PRM_SLDN, KDY_PRM_SLUP: begin
            x_go   = (~a_avail | a_valid) & v0_ok & w_free;
            push   = x_go;
            pop_a  = x_go & a_avail;
            x_turn = x_go & x_eg_last;
          end
          KDY_PRM_VID, KDY_PRM_IOTA, KDY_PRM_MVSX: begin
            x_go = ((x_kind_q != KDY_PRM_IOTA) | a_valid) & v0_ok & w_free;
            push = x_go;
            push_data = (x_kind_q == KDY_PRM_MVSX) ? {64'd0, x_scalar_q} : count_data;
            if (x_kind_q == KDY_PRM_MVSX) push_be = elem0_be;
            pop_a  = x_go & (x_kind_q == KDY_PRM_IOTA) & iota_mask_end;
            x_turn = x_go & x_eg_last;
          end
          KDY_PRM_MLOGIC, KDY_PRM_MSET, KDY_PRM_CPOP, KDY_PRM_FIRST: begin
            x_go = a_valid & (~x_need_b_q | b_valid) &
                   ((x_kind_q != KDY_PRM_MLOGIC && x_kind_q != KDY_PRM_MSET) | c_valid) & v0_ok &
                   (((x_kind_q != KDY_PRM_MLOGIC && x_kind_q != KDY_PRM_MSET) & ~x_eg_last) | w_free);
            pop_a = x_go;
            pop_b = x_go & x_need_b_q;
            pop_c = x_go & ((x_kind_q == KDY_PRM_MLOGIC) | (x_kind_q == KDY_PRM_MSET));
            push_data = mask_data;
            push_be = mask_be;
            if (x_kind_q == KDY_PRM_MLOGIC || x_kind_q == KDY_PRM_MSET) begin
              push = x_go;
            end else begin
              push = x_go & x_eg_last;
              push_write = 1'b0;
              push_scalar = (x_kind_q == KDY_PRM_CPOP) ? {55'd0, cpop_total} : first_value;
            end
            x_turn = x_go & x_eg_last;
          end
          KDY_PRM_MVXS: begin
            x_go = a_valid & w_free;
            push = x_go;
            push_write = 1'b0;
            push_last = 1'b1;
            push_scalar = mvxs_value;
            pop_a = x_go;
            x_turn = x_go;
          end
          KDY_PRM_RED: begin
            if (x_first_q) begin
              x_go = b_valid;
              pop_b = x_go;
              red_init_r = x_go;
            end else begin
              x_go = a_valid & v0_ok;
              pop_a = x_go;
              red_step_r = x_go;
              if (x_go && x_src_q == x_a_last_q) x_phase_next = PH_FOLD;
            end
          end
          KDY_PRM_FRED: begin
            if (x_first_q) begin
              x_go  = b_valid;
              pop_b = x_go;
            end else begin
              x_go  = a_valid & v0_ok;
              pop_a = x_go & ((x_slot_elem == x_epe_mask) | x_elem_last);
              if (x_go && gather_active) x_phase_next = PH_FREQ;
              else if (x_go && x_elem_last) x_phase_next = PH_FLUSH;
            end
          end
          KDY_PRM_COMPRESS: begin
            x_go = a_valid & b_valid & (~compress_fill | w_free);
            push = x_go & compress_fill;
            push_data = compress_data;
            push_be = compress_be;
            pop_a = x_go & ((x_slot_elem == x_epe_mask) | x_elem_last);
            pop_b = x_go & ((x_elem_q[6:0] == 7'h7f) | x_elem_last);
            if (x_go && x_elem_last) x_phase_next = PH_FLUSH;
          end
          default: begin
            // Gather steps run in the element stage above
            x_go   = gather_go;
            pop_b  = gather_go & gather_vv & (gather_idx_end | x_elem_last);
            x_turn = g1_go & g1_last_q;
          end
        endcase
      end
      PH_FOLD: begin
        if (!red_busy) begin
          x_go = 1'b1;
          red_fold_r = 1'b1;
          if (x_fold_q == red_folds) x_phase_next = PH_FLUSH;
        end
      end
      PH_FREQ: begin
        fred_req = 1'b1;
        if (fpu_prm_req_ready_i) x_phase_next = PH_FWAIT;
      end
      PH_FWAIT: begin
        if (fpu_prm_rsp_valid_i) begin
          if (fred_widen) x_phase_next = PH_FREQ;
          else if (x_elem_q == x_hi_q) x_phase_next = PH_FLUSH;
          else x_phase_next = PH_RUN;
        end
      end
      PH_FLUSH: begin
        if (x_kind_q == KDY_PRM_COMPRESS) begin
          if (x_d_q > x_d_last_q) begin
            x_turn = 1'b1;
          end else begin
            x_go = w_free;
            push = w_free;
            push_data = asm_data_q;
            push_be = asm_be_q;
            x_turn = w_free & x_eg_last;
          end
        end else begin
          x_go = w_free;
          push = w_free;
          push_data = x_kind_q == KDY_PRM_RED ? red_acc : {64'd0, x_facc_q};
          push_be = elem0_be;
          push_last = 1'b1;
          x_turn = w_free;
        end
      end
      default: ;
    endcase
    if (x_turn) x_phase_next = PH_IDLE;
  end

  assign a_pop = pop_a;
  assign b_pop = pop_b;
  assign c_pop = pop_c;
  assign red_init = red_init_r;
  assign red_step = red_step_r;
  assign red_fold = red_fold_r;

  // FP reduction service requests, one at a time in element order
  assign prm_age_id_o = x_id_q;
  assign prm_fpu_req_valid_o = fred_req;
  assign prm_fpu_req_op_o = fred_widen ? KDY_PRM_FOP_WIDEN : fred_op;
  assign prm_fpu_req_dbl_o = ~fred_widen & fred_dbl_add;
  assign prm_fpu_req_rm_o = x_frm_q;
  assign prm_fpu_req_a_o = fred_widen ? x_felem_q : x_facc_q;
  assign prm_fpu_req_b_o = x_felem_q;

  // Advance the execute stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_phase_q <= PH_IDLE;
      x_slot_q  <= 1'b0;
    end else if (x_load) begin
      if (pq_kind_q[x_slot_q] == KDY_PRM_FRED) x_phase_q <= PH_AGE;
      else if (pq_prime_q[x_slot_q]) x_phase_q <= PH_PRIME;
      else x_phase_q <= PH_RUN;
    end else begin
      x_phase_q <= x_phase_next;
      if (x_turn) x_slot_q <= ~x_slot_q;
    end
  end

  // A funnel moves the window pair down by the slide's byte shift, or by a
  // whole EG for a slide-up and for a copy without a window
  wire slot_up = (pq_kind_q[x_slot_q] == KDY_PRM_SLUP);
  wire [4:0] slot_shift = {1'b0, pq_shift_q[x_slot_q]};
  wire [4:0] slot_slide_bytes = !pq_prime_q[x_slot_q] ? 5'd16 :
                                slot_up ? 5'd16 - slot_shift : slot_shift;

  // Load the instruction controls when the slot is entered
  always @(posedge clk_i) begin
    if (x_load) begin
      x_kind_q <= pq_kind_q[x_slot_q];
      x_red_kind_q <= (pq_kind_q[x_slot_q] == KDY_PRM_RED) | (pq_kind_q[x_slot_q] == KDY_PRM_FRED);
      x_slup_q <= slot_up;
      x_sub_q <= pq_sub_q[x_slot_q];
      x_wide_q <= pq_wide_q[x_slot_q];
      x_vm_q <= pq_vm_q[x_slot_q];
      x_sew_q <= pq_sew_q[x_slot_q];
      x_scalar_q <= pq_scalar_q[x_slot_q];
      x_lo_q <= pq_lo_q[x_slot_q];
      x_hi_q <= pq_hi_q[x_slot_q];
      x_vlmax_q <= pq_vlmax_q[x_slot_q];
      x_zero_from_q <= pq_zero_from_q[x_slot_q];
      x_offset_eg_q <= pq_offset_eg_q[x_slot_q];
      x_slide_bytes_q <= slot_slide_bytes;
      x_prime_zero_q <= pq_prime_zero_q[x_slot_q];
      x_d_last_q <= pq_d_last_q[x_slot_q];
      x_need_a_q <= pq_need_a_q[x_slot_q];
      x_need_b_q <= pq_need_b_q[x_slot_q];
      x_a_last_q <= pq_a_last_q[x_slot_q];
      x_dst_base_q <= pq_dst_base_q[x_slot_q];
      x_s2_base_q <= pq_s2_base_q[x_slot_q];
      x_id_q <= pq_id_q[x_slot_q];
      x_frm_q <= pq_frm_q[x_slot_q];
    end
  end

  // Walk counters and running results
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_d_q         <= {CNT_W{1'b0}};
      x_src_q       <= {CNT_W{1'b0}};
      x_elem_q      <= {VL_W{1'b0}};
      x_first_q     <= 1'b0;
      x_count_q     <= {VL_W{1'b0}};
      x_found_q     <= 1'b0;
      x_first_idx_q <= 8'd0;
      x_fold_q      <= 2'd0;
      x_fstage_q    <= 1'b0;
      x_fflags_q    <= 5'd0;
      asm_be_q      <= {BYTES{1'b0}};
    end else if (x_load) begin
      x_d_q      <= pq_d_first_q[x_slot_q];
      x_src_q    <= pq_a_first_q[x_slot_q];
      x_elem_q   <= (pq_kind_q[x_slot_q] == KDY_PRM_GATHER) ? pq_lo_q[x_slot_q] : {VL_W{1'b0}};
      x_first_q  <= 1'b1;
      x_count_q  <= {VL_W{1'b0}};
      x_found_q  <= 1'b0;
      x_fold_q   <= 2'd0;
      x_fstage_q <= 1'b0;
      x_fflags_q <= 5'd0;
      asm_be_q   <= {BYTES{1'b0}};
    end else begin
      if ((push && !g2_valid_q) || (x_run && x_go && x_mask_kind)) x_d_q <= x_d_q + 1'b1;
      if (pop_a) x_src_q <= x_src_q + 1'b1;
      if (x_go && (x_kind_q == KDY_PRM_RED || x_kind_q == KDY_PRM_FRED)) x_first_q <= 1'b0;
      if ((x_run && x_go && x_kind_q == KDY_PRM_COMPRESS) || (x_run && x_go && x_kind_q == KDY_PRM_FRED && !x_first_q) ||
          gather_go) begin
        x_elem_q <= x_elem_q + 1'b1;
      end
      if (x_run && x_go) begin
        case (x_kind_q)
          KDY_PRM_IOTA: x_count_q <= x_count_q + {4'd0, iota_run};
          KDY_PRM_CPOP: x_count_q <= cpop_total;
          KDY_PRM_COMPRESS: x_count_q <= x_count_q + {8'd0, compress_sel};
          default: ;
        endcase
      end
      if (x_run && x_go && x_mask_kind) begin
        x_found_q <= mask_found;
        if (!x_found_q && mask_found) x_first_idx_q <= {x_d_q[0], mask_first};
      end
      if (red_fold) x_fold_q <= x_fold_q + 1'b1;
      if (x_phase_q == PH_FWAIT && fpu_prm_rsp_valid_i) begin
        x_fstage_q <= fred_widen;
        x_fflags_q <= x_fflags_q | fpu_prm_rsp_flags_i;
      end

      // Collect gathered and compressed elements, and start empty after each write
      if (g2_valid_q) begin
        asm_be_q <= g2_complete_q ? {BYTES{1'b0}} : g2_be;
      end else if (x_run && x_go && x_kind_q == KDY_PRM_COMPRESS && compress_sel) begin
        asm_be_q <= compress_fill ? {BYTES{1'b0}} : compress_be;
      end else if (x_phase_q == PH_FLUSH && push) begin
        asm_be_q <= {BYTES{1'b0}};
      end
    end
  end

  always @(posedge clk_i) begin
    if (x_load) begin
      asm_data_q <= {DATA_W{1'b0}};
    end else if (g2_valid_q) begin
      asm_data_q <= g2_complete_q ? {DATA_W{1'b0}} : g2_data;
    end else if (x_run && x_go && x_kind_q == KDY_PRM_COMPRESS && compress_sel) begin
      asm_data_q <= compress_fill ? {DATA_W{1'b0}} : compress_data;
    end
    if ((x_phase_q == PH_PRIME && x_go) || (x_run && x_go && x_slide)) begin
      x_window_q <= (x_phase_q == PH_PRIME) ? (pop_a ? a_head : {DATA_W{1'b0}}) : slide_hi;
    end
    if (x_run && x_go && x_kind_q == KDY_PRM_FRED) begin
      if (x_first_q) x_facc_q <= b_head[63:0];
      else x_felem_q <= fred_elem;
    end
    if (x_phase_q == PH_FWAIT && fpu_prm_rsp_valid_i) begin
      if (fred_widen) x_felem_q <= fpu_prm_rsp_data_i;
      else x_facc_q <= fpu_prm_rsp_data_i;
    end
  end

  // Load the write stage from the element stage or the execute stage
  wire w_push = push | (g2_valid_q & g2_complete_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_push) begin
      w_valid_q <= 1'b1;
    end else if (w_leave) begin
      w_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (g2_valid_q && g2_complete_q) begin
      w_write_q  <= 1'b1;
      w_eg_q     <= g2_eg_q;
      w_data_q   <= g2_data;
      w_be_q     <= g2_be;
      w_last_q   <= g2_last_q;
      w_prog_q   <= g2_prog_q;
      w_scalar_q <= 64'd0;
      w_fflags_q <= 5'd0;
      w_id_q     <= x_id_q;
    end else if (push) begin
      w_write_q  <= push_write;
      w_eg_q     <= x_dst_base_q + {1'b0, x_d_q};
      w_data_q   <= push_data;
      w_be_q     <= push_be;
      w_last_q   <= push_last;
      w_prog_q   <= x_d_q + 1'b1;
      w_scalar_q <= push_scalar;
      w_fflags_q <= (x_phase_q == PH_FLUSH) ? x_fflags_q : 5'd0;
      w_id_q     <= x_id_q;
    end
  end

  assign prm_chk_valid_o[CHK_W] = w_valid_q & w_write_q;
  assign prm_chk_id_o[CHK_W*ID_W+:ID_W] = w_id_q;
  assign prm_chk_eg_o[CHK_W*EG_W+:EG_W] = w_eg_q;
  assign prm_chk_write_o = 5'b10000;

  assign prm_wr_req_o = w_valid_q & w_write_q & prm_chk_ok_i[CHK_W];
  assign prm_wr_eg_o = w_eg_q;
  assign prm_wr_data_o = w_data_q;
  assign prm_wr_be_o = w_be_q;

  // Done replaces the progress update of the final write
  assign done_fire = w_valid_q & w_last_q & w_leave;
  assign prm_dst_upd_valid_o = w_fire & ~w_last_q;
  assign prm_dst_upd_id_o = w_id_q;
  assign prm_dst_upd_prog_o = w_prog_q;
  assign prm_done_valid_o = done_fire;
  assign prm_done_id_o = w_id_q;
  assign prm_done_fflags_o = w_fflags_q;
  assign prm_done_scalar_o = w_scalar_q;

  // Every source counts as unread until done, because gathers, slides and
  // reductions read their sources out of order
  assign prm_src_upd_valid_o = {KDY_SRCS{1'b0}};
  assign prm_src_upd_id_o = {ID_W{1'b0}};
  assign prm_src_upd_prog_o = {(KDY_SRCS * CNT_W) {1'b0}};

  // Source progress goes unreported, and the wide shift results keep one half
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, fetch_prog_valid, fetch_prog_slot, fetch_prog, slide_all[255:128],
                     gather_src_eg[8:6], gather_d[8:6],
                     x_base_next[8:7]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
