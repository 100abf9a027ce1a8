// Integer pipe

module kdy_alu (
    clk_i,
    rst_ni,
    seq_alu_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    alu_room_o,
    alu_chk_valid_o,
    alu_chk_id_o,
    alu_chk_eg_o,
    alu_chk_write_o,
    alu_chk_ok_i,
    alu_rd_req_o,
    alu_rd_eg_o,
    alu_rd_gnt_i,
    alu_rd_data_i,
    alu_wr_req_o,
    alu_wr_eg_o,
    alu_wr_data_o,
    alu_wr_be_o,
    alu_wr_gnt_i,
    vrf_v0_i,
    alu_dst_upd_valid_o,
    alu_dst_upd_id_o,
    alu_dst_upd_prog_o,
    alu_src_upd_valid_o,
    alu_src_upd_id_o,
    alu_src_upd_prog_o,
    alu_done_valid_o,
    alu_done_id_o,
    alu_done_vxsat_o,
    alu_idle_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire seq_alu_valid_i;
  input wire [KDY_IFT_ID_W-1:0] seq_iss_id_i;
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  output wire alu_room_o;
  output wire [4:0] alu_chk_valid_o;
  output wire [5*KDY_IFT_ID_W-1:0] alu_chk_id_o;
  output wire [5*KDY_EG_W-1:0] alu_chk_eg_o;
  output wire [4:0] alu_chk_write_o;
  input wire [4:0] alu_chk_ok_i;
  output wire [2:0] alu_rd_req_o;
  output wire [3*KDY_EG_W-1:0] alu_rd_eg_o;
  input wire [2:0] alu_rd_gnt_i;
  input wire [3*KDY_DLEN-1:0] alu_rd_data_i;
  output wire alu_wr_req_o;
  output wire [KDY_EG_W-1:0] alu_wr_eg_o;
  output wire [KDY_DLEN-1:0] alu_wr_data_o;
  output wire [KDY_EG_BYTES-1:0] alu_wr_be_o;
  input wire alu_wr_gnt_i;
  input wire [KDY_VLEN-1:0] vrf_v0_i;
  output wire alu_dst_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] alu_dst_upd_id_o;
  output wire [KDY_EGCNT_W-1:0] alu_dst_upd_prog_o;
  output wire [KDY_SRCS-1:0] alu_src_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] alu_src_upd_id_o;
  output wire [KDY_SRCS*KDY_EGCNT_W-1:0] alu_src_upd_prog_o;
  output wire alu_done_valid_o;
  output wire [KDY_IFT_ID_W-1:0] alu_done_id_o;
  output wire alu_done_vxsat_o;
  output wire alu_idle_o;

  localparam IDX_W = 4;
  localparam PROG_W = KDY_EGCNT_W;
  localparam ID_W = KDY_IFT_ID_W;
  localparam EG_W = KDY_EG_W;
  localparam DATA_W = KDY_DLEN;
  localparam OPQ_DEPTH = 3;

  // Decode the issued instruction
  wire [6:0] iss_op = dsp_iss_bus_i[KDY_ISS_OP+:KDY_ISS_OP_W];
  wire [1:0] iss_opsrc = dsp_iss_bus_i[KDY_ISS_OPSRC+:KDY_ISS_OPSRC_W];
  wire iss_vm = dsp_iss_bus_i[KDY_ISS_VM];
  wire [1:0] iss_sew = dsp_iss_bus_i[KDY_ISS_SEW+:2];
  wire [7:0] iss_vl = dsp_iss_bus_i[KDY_ISS_VL+:8];
  wire [KDY_VSTART_W-1:0] iss_vstart = dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
  wire [1:0] iss_vxrm = dsp_iss_bus_i[KDY_ISS_VXRM+:2];
  wire [63:0] iss_scalar = dsp_iss_bus_i[KDY_ISS_SCALAR+:64];
  wire [EG_W-1:0] iss_dst_base = dsp_iss_bus_i[KDY_ISS_DST_BASE+:EG_W];
  wire [EG_W-1:0] iss_s1_base = dsp_iss_bus_i[KDY_ISS_S1_BASE+:EG_W];
  wire [EG_W-1:0] iss_s2_base = dsp_iss_bus_i[KDY_ISS_S2_BASE+:EG_W];

  wire [6:0] iss_lop;
  wire [KDY_ALU_MODE_W-1:0] iss_mode;
  wire [1:0] iss_lsew;
  wire [1:0] iss_ext_log;
  wire iss_b_half;
  wire iss_csrc;
  wire iss_mask_dst;
  wire iss_vv;
  wire iss_need_a;
  wire iss_need_b;
  wire [IDX_W-1:0] iss_first;
  wire [IDX_W-1:0] iss_last;
  wire [3:0] iss_first_low;
  wire [3:0] iss_last_low;
  wire iss_mlast;

  kdy_alu_dec u_dec (
      .op_i       (iss_op),
      .opsrc_i    (iss_opsrc),
      .vm_i       (iss_vm),
      .sew_i      (iss_sew),
      .vl_i       (iss_vl),
      .vstart_i   (iss_vstart),
      .lop_o      (iss_lop),
      .mode_o     (iss_mode),
      .lsew_o     (iss_lsew),
      .ext_log_o  (iss_ext_log),
      .b_half_o   (iss_b_half),
      .csrc_o     (iss_csrc),
      .mask_dst_o (iss_mask_dst),
      .vv_o       (iss_vv),
      .need_a_o   (iss_need_a),
      .need_b_o   (iss_need_b),
      .first_o    (iss_first),
      .last_o     (iss_last),
      .first_low_o(iss_first_low),
      .last_low_o (iss_last_low),
      .mlast_o    (iss_mlast)
  );

  // Pipe queue
  reg  [               1:0] pq_valid_q;
  reg                       pq_head_q;
  reg                       pq_tail_q;
  reg  [          ID_W-1:0] pq_id_q       [0:1];
  reg  [               6:0] pq_op_q       [0:1];
  reg  [KDY_ALU_MODE_W-1:0] pq_mode_q     [0:1];
  reg  [               1:0] pq_vxrm_q     [0:1];
  reg                       pq_vv_q       [0:1];
  reg                       pq_vm_q       [0:1];
  reg  [               1:0] pq_sew_q      [0:1];
  reg  [               1:0] pq_ext_log_q  [0:1];
  reg  [              63:0] pq_scalar_q   [0:1];
  reg  [          EG_W-1:0] pq_dst_base_q [0:1];
  reg  [          EG_W-1:0] pq_s1_base_q  [0:1];
  reg  [          EG_W-1:0] pq_s2_base_q  [0:1];
  reg  [         IDX_W-1:0] pq_first_q    [0:1];
  reg  [         IDX_W-1:0] pq_last_q     [0:1];
  reg  [               3:0] pq_first_low_q[0:1];
  reg  [               3:0] pq_last_low_q [0:1];
  reg                       pq_mfirst_q   [0:1];
  reg                       pq_mlast_q    [0:1];
  reg  [               1:0] pq_need_a_q;
  reg  [               1:0] pq_need_b_q;
  reg  [               1:0] pq_need_c_q;
  reg  [               1:0] pq_need_cf_q;
  reg  [               1:0] pq_need_v0_q;

  wire                      done_fire;

  assign alu_room_o = ~(pq_valid_q[0] & pq_valid_q[1]);
  assign alu_idle_o = ~(pq_valid_q[0] | pq_valid_q[1]);

  // Track occupancy
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_valid_q   <= 2'b00;
      pq_head_q    <= 1'b0;
      pq_tail_q    <= 1'b0;
      pq_need_a_q  <= 2'b00;
      pq_need_b_q  <= 2'b00;
      pq_need_c_q  <= 2'b00;
      pq_need_cf_q <= 2'b00;
      pq_need_v0_q <= 2'b00;
    end else begin
      if (done_fire) begin
        pq_valid_q[pq_head_q] <= 1'b0;
        pq_head_q             <= ~pq_head_q;
      end
      if (seq_alu_valid_i) begin
        pq_valid_q[pq_tail_q]   <= 1'b1;
        pq_tail_q               <= ~pq_tail_q;
        pq_need_a_q[pq_tail_q]  <= iss_need_a;
        pq_need_b_q[pq_tail_q]  <= iss_need_b;
        pq_need_c_q[pq_tail_q]  <= iss_mask_dst;
        pq_need_cf_q[pq_tail_q] <= iss_mask_dst | iss_csrc;
        pq_need_v0_q[pq_tail_q] <= ~iss_vm;
      end
    end
  end

  // Hold the instruction fields
  always @(posedge clk_i) begin
    if (seq_alu_valid_i) begin
      pq_id_q[pq_tail_q]        <= seq_iss_id_i;
      pq_op_q[pq_tail_q]        <= iss_lop;
      pq_mode_q[pq_tail_q]      <= iss_mode;
      pq_vxrm_q[pq_tail_q]      <= iss_vxrm;
      pq_vv_q[pq_tail_q]        <= iss_vv;
      pq_vm_q[pq_tail_q]        <= iss_vm;
      pq_sew_q[pq_tail_q]       <= iss_lsew;
      pq_ext_log_q[pq_tail_q]   <= iss_ext_log;
      pq_scalar_q[pq_tail_q]    <= iss_scalar;
      pq_dst_base_q[pq_tail_q]  <= iss_dst_base;
      pq_s1_base_q[pq_tail_q]   <= iss_s1_base;
      pq_s2_base_q[pq_tail_q]   <= iss_s2_base;
      pq_first_q[pq_tail_q]     <= iss_first;
      pq_last_q[pq_tail_q]      <= iss_last;
      pq_first_low_q[pq_tail_q] <= iss_first_low;
      pq_last_low_q[pq_tail_q]  <= iss_last_low;
      pq_mfirst_q[pq_tail_q]    <= iss_vstart[7];
      pq_mlast_q[pq_tail_q]     <= iss_mlast;
    end
  end

  // Fetch
  wire [2*EG_W-1:0] a_base = {pq_s2_base_q[1], pq_s2_base_q[0]};
  wire [2*EG_W-1:0] b_base = {pq_s1_base_q[1], pq_s1_base_q[0]};
  wire [2*EG_W-1:0] c_base = {pq_dst_base_q[1], pq_dst_base_q[0]};
  wire [2*IDX_W-1:0] a_first = {pq_first_q[1] >> pq_ext_log_q[1], pq_first_q[0] >> pq_ext_log_q[0]};
  wire [2*IDX_W-1:0] a_last = {pq_last_q[1] >> pq_ext_log_q[1], pq_last_q[0] >> pq_ext_log_q[0]};
  wire [2*IDX_W-1:0] b_first = {
    pq_first_q[1] >> pq_mode_q[1][KDY_ALU_M_B_HALF], pq_first_q[0] >> pq_mode_q[0][KDY_ALU_M_B_HALF]
  };
  wire [2*IDX_W-1:0] b_last = {
    pq_last_q[1] >> pq_mode_q[1][KDY_ALU_M_B_HALF], pq_last_q[0] >> pq_mode_q[0][KDY_ALU_M_B_HALF]
  };
  wire [2*IDX_W-1:0] c_first = {
    pq_need_c_q[1] ? {3'd0, pq_mfirst_q[1]} : pq_first_q[1],
    pq_need_c_q[0] ? {3'd0, pq_mfirst_q[0]} : pq_first_q[0]
  };
  wire [2*IDX_W-1:0] c_last = {
    pq_need_c_q[1] ? {3'd0, pq_mlast_q[1]} : pq_last_q[1],
    pq_need_c_q[0] ? {3'd0, pq_mlast_q[0]} : pq_last_q[0]
  };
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
      .DEPTH (OPQ_DEPTH),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (IDX_W),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_alu_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s2_base),
      .enq_first_i (iss_first >> iss_ext_log),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_a_q),
      .slot_base_i (a_base),
      .slot_first_i(a_first),
      .slot_last_i (a_last),
      .slot_id_i   (slot_id),
      .chk_valid_o (alu_chk_valid_o[KDY_SB_ALU_A]),
      .chk_id_o    (alu_chk_id_o[KDY_SB_ALU_A*ID_W+:ID_W]),
      .chk_eg_o    (alu_chk_eg_o[KDY_SB_ALU_A*EG_W+:EG_W]),
      .chk_ok_i    (alu_chk_ok_i[KDY_SB_ALU_A]),
      .rd_req_o    (alu_rd_req_o[KDY_VRF_RD_ALU_A]),
      .rd_eg_o     (alu_rd_eg_o[KDY_VRF_RD_ALU_A*EG_W+:EG_W]),
      .rd_gnt_i    (alu_rd_gnt_i[KDY_VRF_RD_ALU_A]),
      .rd_data_i   (alu_rd_data_i[KDY_VRF_RD_ALU_A*DATA_W+:DATA_W]),
      .head_valid_o(a_head_valid),
      .head_data_o (a_head),
      .pop_i       (a_pop),
      .prog_valid_o(fetch_prog_valid[0]),
      .prog_slot_o (fetch_prog_slot[0]),
      .prog_o      (fetch_prog[0*PROG_W+:PROG_W])
  );

  kdy_alu_fetch #(
      .DEPTH (OPQ_DEPTH),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (IDX_W),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_alu_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s1_base),
      .enq_first_i (iss_first >> iss_b_half),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_b_q),
      .slot_base_i (b_base),
      .slot_first_i(b_first),
      .slot_last_i (b_last),
      .slot_id_i   (slot_id),
      .chk_valid_o (alu_chk_valid_o[KDY_SB_ALU_B]),
      .chk_id_o    (alu_chk_id_o[KDY_SB_ALU_B*ID_W+:ID_W]),
      .chk_eg_o    (alu_chk_eg_o[KDY_SB_ALU_B*EG_W+:EG_W]),
      .chk_ok_i    (alu_chk_ok_i[KDY_SB_ALU_B]),
      .rd_req_o    (alu_rd_req_o[KDY_VRF_RD_ALU_B]),
      .rd_eg_o     (alu_rd_eg_o[KDY_VRF_RD_ALU_B*EG_W+:EG_W]),
      .rd_gnt_i    (alu_rd_gnt_i[KDY_VRF_RD_ALU_B]),
      .rd_data_i   (alu_rd_data_i[KDY_VRF_RD_ALU_B*DATA_W+:DATA_W]),
      .head_valid_o(b_head_valid),
      .head_data_o (b_head),
      .pop_i       (b_pop),
      .prog_valid_o(fetch_prog_valid[1]),
      .prog_slot_o (fetch_prog_slot[1]),
      .prog_o      (fetch_prog[1*PROG_W+:PROG_W])
  );

  // Old destination of mask results and multiply-adds
  kdy_alu_fetch #(
      .DEPTH (OPQ_DEPTH),
      .PTR_W (2),
      .CNT_W (2),
      .IDX_W (IDX_W),
      .EG_W  (EG_W),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_fetch_c (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (seq_alu_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_dst_base),
      .enq_first_i (iss_mask_dst ? {3'd0, iss_vstart[7]} : iss_first),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_cf_q),
      .slot_base_i (c_base),
      .slot_first_i(c_first),
      .slot_last_i (c_last),
      .slot_id_i   (slot_id),
      .chk_valid_o (alu_chk_valid_o[KDY_SB_ALU_C]),
      .chk_id_o    (alu_chk_id_o[KDY_SB_ALU_C*ID_W+:ID_W]),
      .chk_eg_o    (alu_chk_eg_o[KDY_SB_ALU_C*EG_W+:EG_W]),
      .chk_ok_i    (alu_chk_ok_i[KDY_SB_ALU_C]),
      .rd_req_o    (alu_rd_req_o[KDY_VRF_RD_ALU_C]),
      .rd_eg_o     (alu_rd_eg_o[KDY_VRF_RD_ALU_C*EG_W+:EG_W]),
      .rd_gnt_i    (alu_rd_gnt_i[KDY_VRF_RD_ALU_C]),
      .rd_data_i   (alu_rd_data_i[KDY_VRF_RD_ALU_C*DATA_W+:DATA_W]),
      .head_valid_o(c_head_valid),
      .head_data_o (c_head),
      .pop_i       (c_pop),
      .prog_valid_o(fetch_prog_valid[2]),
      .prog_slot_o (fetch_prog_slot[2]),
      .prog_o      (fetch_prog[2*PROG_W+:PROG_W])
  );

  // Execute stage position
  reg x_slot_q;
  reg [IDX_W-1:0] x_idx_q;
  reg [7:0] x_elem_q;
  reg x_first_q;

  // One-hot copy of x_elem_q[7:4]. It selects the v0 row and keeps the
  // encoded select off the whole mask word.
  reg [15:0] x_v0_row_q;

  // Control fields of the execute slot. They are loaded when the slot is
  // entered or filled, which keeps the slot select out of the lane paths.
  reg x_need_a_q;
  reg x_need_b_q;
  reg x_need_c_q;
  reg x_need_v0_q;
  reg [6:0] x_op_q;
  reg [KDY_ALU_MODE_W-1:0] x_mode_q;
  reg [1:0] x_vxrm_q;
  reg x_vv_q;
  reg x_vm_q;
  reg [1:0] x_sew_q;
  reg [1:0] x_ext_log_q;
  reg [DATA_W-1:0] x_brep_q;
  reg [EG_W-1:0] x_dst_base_q;
  reg [ID_W-1:0] x_id_q;
  reg [IDX_W-1:0] x_end_q;
  reg [3:0] x_first_low_q;
  reg [3:0] x_last_low_q;
  reg [1:0] x_src_sew_q;

  // Operand part selects of the micro-op, equal to the part bits of
  // x_idx_q. They are kept in registers of their own so that the wide
  // operand muxes do not load the step counter.
  reg [2:0] x_a_part_q;
  reg x_b_part_q;

  // A slot is stepped again only after its last write retired it, because
  // every micro-op waits for the write register to free
  wire x_live = pq_valid_q[x_slot_q];
  wire [6:0] x_op = x_op_q;
  wire x_b_half = x_mode_q[KDY_ALU_M_B_HALF];
  wire x_narrow = x_mode_q[KDY_ALU_M_NARROW];
  wire x_fixp = x_mode_q[KDY_ALU_M_FIXP];
  wire x_mul = x_mode_q[KDY_ALU_M_MUL];
  wire x_div = x_mode_q[KDY_ALU_M_DIV];
  wire x_csrc = x_mode_q[KDY_ALU_M_CSRC];
  wire [1:0] x_src_sew = x_src_sew_q;
  wire [1:0] x_sew = x_sew_q;
  wire x_vm = x_vm_q;
  wire [1:0] x_ext_log = x_ext_log_q;
  wire x_need_a = x_need_a_q;
  wire x_need_b = x_need_b_q;
  wire x_need_c = x_need_c_q;
  wire x_need_v0 = x_need_v0_q;
  wire [IDX_W-1:0] x_idx = x_idx_q;
  wire x_first = x_first_q;
  wire x_last = (x_idx_q == x_end_q);
  wire [7:0] x_elem = x_elem_q;
  wire [3:0] x_ext_mask = 4'hf >> (3'd4 - {1'b0, x_ext_log});
  wire [3:0] x_part = x_idx & x_ext_mask;
  wire x_mask_end = x_need_c & (x_last | ((x_sew == 2'd0) & (x_idx[2:0] == 3'b111)));
  wire             x_carry_op = (x_op == KDY_ALU_ADC) | (x_op == KDY_ALU_SBC) |
                                (x_op == KDY_ALU_MADC) | (x_op == KDY_ALU_MSBC) |
                                (x_op == KDY_ALU_MERGE);

  // Fixed-point micro-ops pass the rounding stage, and products and quotients
  // their own units. A micro-op enters its path only when no other path holds
  // a result, so writes leave in micro-op order.
  wire w_free;
  wire r_busy;
  wire mul_busy;
  wire mul_ready;
  wire div_busy;
  wire div_ready;
  reg x_out_free;

  always @* begin
    if (x_fixp) begin
      x_out_free = (~r_busy | w_free) & ~mul_busy & ~div_busy;
    end else if (x_mul) begin
      x_out_free = mul_ready & ~r_busy & ~div_busy;
    end else if (x_div) begin
      x_out_free = div_ready & ~div_busy & ~r_busy & ~mul_busy;
    end else begin
      x_out_free = w_free & ~r_busy & ~mul_busy & ~div_busy;
    end
  end

  wire             x_go = x_live &
                          (~x_need_a | a_head_valid) &
                          (~x_need_b | b_head_valid) &
                          (~x_need_v0 | alu_chk_ok_i[KDY_SB_ALU_V0]) &
                          (~x_mask_end | c_head_valid) &
                          (~x_csrc | c_head_valid) &
                          x_out_free;

  assign a_pop = x_go & x_need_a & (x_last | (x_part == x_ext_mask));
  assign b_pop = x_go & x_need_b & (~x_b_half | x_last | x_idx[0]);
  assign c_pop = x_go & (x_mask_end | x_csrc);

  // Check v0 before reading its mask bits
  assign alu_chk_valid_o[KDY_SB_ALU_V0] = x_live & x_need_v0;
  assign alu_chk_id_o[KDY_SB_ALU_V0*ID_W+:ID_W] = x_id_q;
  assign alu_chk_eg_o[KDY_SB_ALU_V0*EG_W+:EG_W] = {{(EG_W - 1) {1'b0}}, x_elem[7]};

  // Detect a fill or a turn of the execute slot
  wire x_turn = x_go & x_last;
  wire x_other = ~x_slot_q;
  wire x_fill_same = seq_alu_valid_i & (pq_tail_q == x_slot_q);
  wire x_fill_other = seq_alu_valid_i & (pq_tail_q == x_other);

  // Compute the element numbers of a new slot and of the next micro-op
  wire [2:0] iss_epe_log = 3'd4 - {1'b0, iss_lsew};
  wire [2:0] other_epe_log = 3'd4 - {1'b0, pq_sew_q[x_other]};
  wire [2:0] x_epe_log = 3'd4 - {1'b0, x_sew};
  wire [7:0] iss_elem = {4'd0, iss_first} << iss_epe_log;
  wire [7:0] other_elem = {4'd0, pq_first_q[x_other]} << other_epe_log;
  wire [7:0] x_elem_step = x_elem_q + (8'd1 << x_epe_log);

  // Load the control fields from the issue bus or the other slot
  wire x_load = x_turn | x_fill_same;
  wire x_from_iss = x_turn ? x_fill_other : 1'b1;

  // Compute the part selects of the next micro-op
  wire [IDX_W-1:0] load_first = x_from_iss ? iss_first : pq_first_q[x_other];
  wire [1:0] load_ext_log = x_from_iss ? iss_ext_log : pq_ext_log_q[x_other];
  wire [KDY_ALU_MODE_W-1:0] load_mode = x_from_iss ? iss_mode : pq_mode_q[x_other];
  wire [IDX_W-1:0] x_idx_next = x_load ? load_first : x_idx_q + 1'b1;
  wire [1:0] x_ext_log_next = x_load ? load_ext_log : x_ext_log_q;
  wire x_b_half_next = x_load ? load_mode[KDY_ALU_M_B_HALF] : x_b_half;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_a_part_q <= 3'd0;
      x_b_part_q <= 1'b0;
    end else if (x_load | x_go) begin
      x_a_part_q <= x_idx_next[2:0] & (3'b111 >> (2'd3 - x_ext_log_next));
      x_b_part_q <= x_idx_next[0] & x_b_half_next;
    end
  end

  // Step through the micro-ops of each instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_slot_q    <= 1'b0;
      x_idx_q     <= {IDX_W{1'b0}};
      x_elem_q    <= 8'd0;
      x_v0_row_q  <= 16'd1;
      x_first_q   <= 1'b1;
      x_need_a_q  <= 1'b0;
      x_need_b_q  <= 1'b0;
      x_need_c_q  <= 1'b0;
      x_need_v0_q <= 1'b0;
    end else begin
      if (x_turn) begin
        x_slot_q    <= x_other;
        x_idx_q     <= x_idx_next;
        x_elem_q    <= x_fill_other ? iss_elem : other_elem;
        x_v0_row_q  <= 16'd1 << (x_fill_other ? iss_elem[7:4] : other_elem[7:4]);
        x_first_q   <= 1'b1;
        x_need_a_q  <= x_fill_other ? iss_need_a : pq_need_a_q[x_other];
        x_need_b_q  <= x_fill_other ? iss_need_b : pq_need_b_q[x_other];
        x_need_c_q  <= x_fill_other ? iss_mask_dst : pq_need_c_q[x_other];
        x_need_v0_q <= x_fill_other ? ~iss_vm : pq_need_v0_q[x_other];
      end else if (x_fill_same) begin
        x_idx_q     <= x_idx_next;
        x_elem_q    <= iss_elem;
        x_v0_row_q  <= 16'd1 << iss_elem[7:4];
        x_first_q   <= 1'b1;
        x_need_a_q  <= iss_need_a;
        x_need_b_q  <= iss_need_b;
        x_need_c_q  <= iss_mask_dst;
        x_need_v0_q <= ~iss_vm;
      end else if (x_go) begin
        x_idx_q <= x_idx_next;
        x_elem_q <= x_elem_step;
        x_v0_row_q <= 16'd1 << x_elem_step[7:4];
        x_first_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (x_load) begin
      if (x_from_iss) begin
        x_op_q        <= iss_lop;
        x_mode_q      <= iss_mode;
        x_vxrm_q      <= iss_vxrm;
        x_vv_q        <= iss_vv;
        x_vm_q        <= iss_vm;
        x_sew_q       <= iss_lsew;
        x_ext_log_q   <= iss_ext_log;
        x_dst_base_q  <= iss_dst_base;
        x_id_q        <= seq_iss_id_i;
        x_end_q       <= iss_last;
        x_first_low_q <= iss_first_low;
        x_last_low_q  <= iss_last_low;
      end else begin
        x_op_q        <= pq_op_q[x_other];
        x_mode_q      <= pq_mode_q[x_other];
        x_vxrm_q      <= pq_vxrm_q[x_other];
        x_vv_q        <= pq_vv_q[x_other];
        x_vm_q        <= pq_vm_q[x_other];
        x_sew_q       <= pq_sew_q[x_other];
        x_ext_log_q   <= pq_ext_log_q[x_other];
        x_dst_base_q  <= pq_dst_base_q[x_other];
        x_id_q        <= pq_id_q[x_other];
        x_end_q       <= pq_last_q[x_other];
        x_first_low_q <= pq_first_low_q[x_other];
        x_last_low_q  <= pq_last_low_q[x_other];
      end
    end
  end

  // Repeat the scalar operand when the slot is entered, which keeps the
  // repeat out of the execute stage
  wire [63:0] load_scalar = x_from_iss ? iss_scalar : pq_scalar_q[x_other];
  wire [1:0] load_sew = x_from_iss ? iss_lsew : pq_sew_q[x_other];
  wire [1:0] load_src_sew = load_sew - {1'b0, load_mode[KDY_ALU_M_WMUL]};
  wire load_mul = load_mode[KDY_ALU_M_MUL];
  wire [DATA_W-1:0] load_brep;

  kdy_alu_repeat u_repeat (
      .scalar_i(load_scalar),
      .sew_i   (load_src_sew),
      .extend_i(load_mode[KDY_ALU_M_B_HALF] & ~load_mul),
      .signed_i(load_mode[KDY_ALU_M_B_SIGNED]),
      .data_o  (load_brep)
  );

  always @(posedge clk_i) begin
    if (x_load) begin
      x_brep_q    <= load_brep;
      x_src_sew_q <= load_src_sew;
    end
  end

  // Pick the operands
  wire [127:0] x_a;
  wire [127:0] x_b;

  kdy_alu_widen u_widen (
      .a_i       (a_head),
      .b_i       (b_head),
      .scalar_i  (x_brep_q),
      .vv_i      (x_vv_q),
      .sew_i     (x_src_sew),
      .a_log_i   (x_ext_log),
      .a_signed_i(x_mode_q[KDY_ALU_M_A_SIGNED]),
      .a_part_i  (x_a_part_q),
      .b_half_i  (x_b_half & ~x_mul),
      .b_signed_i(x_mode_q[KDY_ALU_M_B_SIGNED]),
      .b_part_i  (x_b_part_q),
      .a_o       (x_a),
      .b_o       (x_b)
  );

  // Take the mask bits of this micro-op
  reg [15:0] v0_chunk;
  integer row;

  always @* begin
    v0_chunk = 16'd0;
    for (row = 0; row < 16; row = row + 1) begin
      v0_chunk = v0_chunk | ({16{x_v0_row_q[row]}} & vrf_v0_i[16*row+:16]);
    end
  end

  wire [15:0] v0_bits = v0_chunk >> x_elem[3:0];
  integer elem;
  reg [15:0] x_active;
  reg [15:0] x_body;
  reg [15:0] x_span;
  always @* begin
    for (elem = 0; elem < 16; elem = elem + 1) begin
      x_span[elem] = (elem[4:0] < (5'd16 >> x_sew));
      x_body[elem] = x_span[elem] &
                     ~(x_first & (elem[3:0] < x_first_low_q)) &
                     ~(x_last & (elem[3:0] > x_last_low_q));
      x_active[elem] = x_body[elem] & (x_vm | x_carry_op | v0_bits[elem]);
    end
  end

  // Repeat each mask bit over the bytes of its element
  reg [15:0] byte_v0;
  reg [3:0] byte_elem;
  integer byte_idx;

  always @* begin
    for (byte_idx = 0; byte_idx < 16; byte_idx = byte_idx + 1) begin
      byte_elem = byte_idx[3:0] >> x_sew;
      byte_v0[byte_idx] = v0_bits[byte_elem];
    end
  end

  // Lanes
  wire [127:0] lane_res;
  wire [ 15:0] lane_flag;
  wire [ 15:0] lane_inc;
  wire [ 15:0] lane_sat_hi;
  wire [ 15:0] lane_sat_lo;

  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < 2; lane_gen = lane_gen + 1) begin : g_lane
      kdy_alu_lane u_lane (
          .op_i     (x_op),
          .sew_i    (x_sew),
          .vm_i     (x_vm),
          .vxrm_i   (x_vxrm_q),
          .a_i      (x_a[64*lane_gen+:64]),
          .b_i      (x_b[64*lane_gen+:64]),
          .v0_byte_i(byte_v0[8*lane_gen+:8]),
          .res_o    (lane_res[64*lane_gen+:64]),
          .flag_o   (lane_flag[8*lane_gen+:8]),
          .inc_o    (lane_inc[8*lane_gen+:8]),
          .sat_hi_o (lane_sat_hi[8*lane_gen+:8]),
          .sat_lo_o (lane_sat_lo[8*lane_gen+:8])
      );
    end
  endgenerate

  // Gather mask bits in element order
  reg [15:0] x_flags;

  always @* begin
    case (x_sew)
      2'd0: x_flags = lane_flag;
      2'd1: x_flags = {8'd0, lane_flag[11:8], lane_flag[3:0]};
      2'd2: x_flags = {12'd0, lane_flag[9:8], lane_flag[1:0]};
      default: x_flags = {14'd0, lane_flag[8], lane_flag[0]};
    endcase
  end

  // Collect mask results
  wire [127:0] mask_data;
  wire [ 15:0] mask_be;

  kdy_alu_mask u_mask (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .upd_i   (x_go & x_need_c),
      .push_i  (x_mask_end),
      .offset_i(x_elem[6:0]),
      .bits_i  (x_flags),
      .active_i(x_active),
      .body_i  (x_body),
      .old_i   (c_head),
      .data_o  (mask_data),
      .be_o    (mask_be)
  );

  // Byte enables of element results, in lane and in narrow layout
  reg  [15:0] elem_be;
  reg  [ 7:0] narrow_be;
  wire [ 1:0] x_narrow_sew = x_sew - 2'd1;

  always @* begin
    for (byte_idx = 0; byte_idx < 16; byte_idx = byte_idx + 1) begin
      elem_be[byte_idx] = x_active[byte_idx[3:0]>>x_sew];
    end
    for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin
      narrow_be[byte_idx] = x_active[byte_idx[3:0]>>x_narrow_sew];
    end
  end

  // Describe the micro-op leaving execute
  wire [IDX_W-1:0] x_dst_idx = x_need_c ? {3'd0, x_elem[7]} : x_narrow ? (x_idx >> 1) : x_idx;
  wire x_write = ~x_narrow | x_idx[0] | x_last;
  wire [15:0] x_be = x_need_c ? mask_be : x_narrow ? {8'd0, narrow_be} : elem_be;
  wire [DATA_W-1:0] x_data = x_need_c ? mask_data : lane_res;

  localparam TAG_W = 3 + 2 + 16 + EG_W + ID_W + PROG_W;
  wire [TAG_W-1:0] x_tag = {
    x_narrow,
    x_idx[0],
    x_write,
    x_sew,
    x_be,
    x_dst_base_q + {{(EG_W - IDX_W) {1'b0}}, x_dst_idx},
    x_id_q,
    {1'b0, x_dst_idx} + 1'b1
  };

  // Result paths and write stage
  wire x_direct = ~x_fixp & ~x_mul & ~x_div;
  wire x_push = x_go & x_direct & (~x_need_c | x_mask_end);
  wire w_valid;
  wire [ID_W-1:0] w_id;
  wire w_last;
  wire [PROG_W-1:0] w_prog;
  wire w_vxsat;
  wire w_fire;

  kdy_alu_wb #(
      .TAG_W(TAG_W)
  ) u_wb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_tag_i     (x_tag),
      .x_last_i    (x_last),
      .x_push_i    (x_push),
      .x_data_i    (x_data),
      .r_load_i    (x_go & x_fixp),
      .r_val_i     (lane_res),
      .r_inc_i     (lane_inc),
      .r_sat_hi_i  (lane_sat_hi),
      .r_sat_lo_i  (lane_sat_lo),
      .r_act_i     (elem_be),
      .r_sew_i     (x_sew),
      .r_signed_i  (x_mode_q[KDY_ALU_M_RSIGNED]),
      .r_clip_i    (x_mode_q[KDY_ALU_M_CLIP]),
      .mul_load_i  (x_go & x_mul),
      .mul_op_i    (x_op[KDY_MUL_OP_W-1:0]),
      .mul_sew_i   (x_src_sew),
      .mul_vxrm_i  (x_vxrm_q),
      .mul_half_i  (x_idx[0]),
      .mul_a_i     (a_head),
      .mul_b_i     (x_b),
      .mul_c_i     (c_head),
      .div_load_i  (x_go & x_div),
      .div_sew_i   (x_sew),
      .div_signed_i(x_mode_q[KDY_ALU_M_DSIGNED]),
      .div_rem_i   (x_mode_q[KDY_ALU_M_REM]),
      .div_active_i(elem_be),
      .div_a_i     (a_head),
      .div_b_i     (x_b),
      .w_free_o    (w_free),
      .r_busy_o    (r_busy),
      .mul_busy_o  (mul_busy),
      .mul_ready_o (mul_ready),
      .div_busy_o  (div_busy),
      .div_ready_o (div_ready),
      .chk_ok_i    (alu_chk_ok_i[KDY_SB_ALU_W]),
      .wr_req_o    (alu_wr_req_o),
      .wr_eg_o     (alu_wr_eg_o),
      .wr_data_o   (alu_wr_data_o),
      .wr_be_o     (alu_wr_be_o),
      .wr_gnt_i    (alu_wr_gnt_i),
      .w_valid_o   (w_valid),
      .w_id_o      (w_id),
      .w_last_o    (w_last),
      .w_prog_o    (w_prog),
      .w_vxsat_o   (w_vxsat),
      .w_fire_o    (w_fire)
  );

  assign done_fire                             = w_fire & w_last;

  assign alu_chk_valid_o[KDY_SB_ALU_W]         = w_valid;
  assign alu_chk_id_o[KDY_SB_ALU_W*ID_W+:ID_W] = w_id;
  assign alu_chk_eg_o[KDY_SB_ALU_W*EG_W+:EG_W] = alu_wr_eg_o;
  assign alu_chk_write_o                       = 5'b10000;

  // Done replaces the progress update of the final write
  assign alu_dst_upd_valid_o                   = w_fire & ~w_last;
  assign alu_dst_upd_id_o                      = w_id;
  assign alu_dst_upd_prog_o                    = w_prog;
  assign alu_done_valid_o                      = done_fire;
  assign alu_done_id_o                         = w_id;
  assign alu_done_vxsat_o                      = w_vxsat;

  // Source progress. Only e8 finishes with v0 EG 0 before its last micro-op.
  wire [PROG_W-1:0] v0_prog = {{(PROG_W - 1) {1'b0}}, (x_sew == 2'd0) & (x_idx >= 4'd7)};
  wire v0_prog_set = x_go & x_need_v0 & ~x_last & (v0_prog != {PROG_W{1'b0}});

  kdy_alu_srcprog u_srcprog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_valid_i(fetch_prog_valid),
      .fetch_slot_i (fetch_prog_slot),
      .fetch_prog_i (fetch_prog),
      .v0_set_i     (v0_prog_set),
      .v0_slot_i    (x_slot_q),
      .v0_prog_i    (v0_prog),
      .head_i       (pq_head_q),
      .tail_i       (pq_tail_q),
      .enq_i        (seq_alu_valid_i),
      .done_i       (done_fire),
      .slot_id_i    (slot_id),
      .upd_valid_o  (alu_src_upd_valid_o),
      .upd_id_o     (alu_src_upd_id_o),
      .upd_prog_o   (alu_src_upd_prog_o)
  );

endmodule
