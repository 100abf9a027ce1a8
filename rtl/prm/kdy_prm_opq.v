// Permute pipe queue and operand fetch

module kdy_prm_opq (
    clk_i,
    rst_ni,
    iss_valid_i,
    iss_id_i,
    iss_bus_i,
    done_i,
    room_o,
    idle_o,
    valid_o,
    head_id_o,
    x_slot_i,
    slot_id_o,
    slot_kind_o,
    slot_sub_o,
    slot_wide_o,
    slot_vm_o,
    slot_sew_o,
    slot_scalar_o,
    slot_lo_o,
    slot_hi_o,
    slot_vlmax_o,
    slot_zero_from_o,
    slot_shift_o,
    slot_offset_eg_o,
    slot_prime_o,
    slot_prime_zero_o,
    slot_d_first_o,
    slot_d_last_o,
    slot_need_a_o,
    slot_need_b_o,
    slot_a_first_o,
    slot_a_last_o,
    slot_dst_base_o,
    slot_s2_base_o,
    slot_frm_o,
    a_hold_i,
    b_hold_i,
    chk_valid_o,
    chk_id_o,
    chk_eg_o,
    chk_ok_i,
    rd_req_o,
    rd_eg_o,
    rd_gnt_i,
    rd_data_i,
    a_valid_o,
    a_head_o,
    a_pop_i,
    b_valid_o,
    b_head_o,
    b_pop_i,
    c_valid_o,
    c_head_o,
    c_pop_i
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  `include "kdy_prm.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ID_W = KDY_IFT_ID_W;
  localparam EG_W = KDY_EG_W;
  localparam CNT_W = KDY_EGCNT_W;
  localparam VL_W = KDY_VL_W;
  localparam DATA_W = KDY_DLEN;
  localparam KIND_W = KDY_PRM_KIND_W;

  input wire clk_i;
  input wire rst_ni;
  input wire iss_valid_i;
  input wire [ID_W-1:0] iss_id_i;
  input wire [KDY_ISS_W-1:0] iss_bus_i;
  input wire done_i;
  output wire room_o;
  output wire idle_o;
  output wire [1:0] valid_o;
  output wire [ID_W-1:0] head_id_o;
  input wire x_slot_i;
  output wire [ID_W-1:0] slot_id_o;
  output wire [KIND_W-1:0] slot_kind_o;
  output wire [2:0] slot_sub_o;
  output wire slot_wide_o;
  output wire slot_vm_o;
  output wire [1:0] slot_sew_o;
  output wire [63:0] slot_scalar_o;
  output wire [VL_W-1:0] slot_lo_o;
  output wire [VL_W-1:0] slot_hi_o;
  output wire [VL_W-1:0] slot_vlmax_o;
  output wire [VL_W-1:0] slot_zero_from_o;
  output wire [3:0] slot_shift_o;
  output wire [CNT_W-1:0] slot_offset_eg_o;
  output wire slot_prime_o;
  output wire slot_prime_zero_o;
  output wire [CNT_W-1:0] slot_d_first_o;
  output wire [CNT_W-1:0] slot_d_last_o;
  output wire slot_need_a_o;
  output wire slot_need_b_o;
  output wire [CNT_W-1:0] slot_a_first_o;
  output wire [CNT_W-1:0] slot_a_last_o;
  output wire [EG_W-1:0] slot_dst_base_o;
  output wire [EG_W-1:0] slot_s2_base_o;
  output wire [2:0] slot_frm_o;
  input wire a_hold_i;
  input wire b_hold_i;
  output wire [2:0] chk_valid_o;
  output wire [3*ID_W-1:0] chk_id_o;
  output wire [3*EG_W-1:0] chk_eg_o;
  input wire [2:0] chk_ok_i;
  output wire [2:0] rd_req_o;
  output wire [3*EG_W-1:0] rd_eg_o;
  input wire [2:0] rd_gnt_i;
  input wire [3*DATA_W-1:0] rd_data_i;
  output wire a_valid_o;
  output wire [DATA_W-1:0] a_head_o;
  input wire a_pop_i;
  output wire b_valid_o;
  output wire [DATA_W-1:0] b_head_o;
  input wire b_pop_i;
  output wire c_valid_o;
  output wire [DATA_W-1:0] c_head_o;
  input wire c_pop_i;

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
      .dec_bus_i       (iss_bus_i),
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

  wire [EG_W-1:0] iss_dst_base = iss_bus_i[KDY_ISS_DST_BASE+:EG_W];
  wire [EG_W-1:0] iss_s1_base = iss_bus_i[KDY_ISS_S1_BASE+:EG_W];
  wire [EG_W-1:0] iss_s2_base = iss_bus_i[KDY_ISS_S2_BASE+:EG_W];
  wire [2:0] iss_frm = iss_bus_i[KDY_ISS_FRM+:3];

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

  assign room_o = ~(pq_valid_q[0] & pq_valid_q[1]);
  assign idle_o = ~(pq_valid_q[0] | pq_valid_q[1]);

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
      if (done_i) begin
        pq_valid_q[pq_head_q] <= 1'b0;
        pq_head_q             <= ~pq_head_q;
      end
      if (iss_valid_i) begin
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
    if (iss_valid_i) begin
      pq_id_q[pq_tail_q]         <= iss_id_i;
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
      .enq_valid_i (iss_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s2_base),
      .enq_first_i (iss_a_first[3:0]),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_a_q),
      .slot_base_i ({pq_s2_base_q[1], pq_s2_base_q[0]}),
      .slot_first_i({pq_a_first_q[1][3:0], pq_a_first_q[0][3:0]}),
      .slot_last_i ({pq_a_last_q[1][3:0], pq_a_last_q[0][3:0]}),
      .slot_id_i   (slot_id),
      .chk_valid_o (chk_valid_o[0]),
      .chk_id_o    (chk_id_o[0+:ID_W]),
      .chk_eg_o    (chk_eg_o[0+:EG_W]),
      .chk_ok_i    (chk_ok_i[0] & ~a_hold_i),
      .rd_req_o    (rd_req_o[0]),
      .rd_eg_o     (rd_eg_o[0+:EG_W]),
      .rd_gnt_i    (rd_gnt_i[0] & ~a_hold_i),
      .rd_data_i   (rd_data_i[0+:DATA_W]),
      .head_valid_o(a_valid_o),
      .head_data_o (a_head_o),
      .pop_i       (a_pop_i),
      .prog_valid_o(fetch_prog_valid[0]),
      .prog_slot_o (fetch_prog_slot[0]),
      .prog_o      (fetch_prog[0+:CNT_W])
  );

  // Index and mask fetch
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
      .enq_valid_i (iss_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_s1_base),
      .enq_first_i (iss_b_first[3:0]),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_b_q),
      .slot_base_i ({pq_s1_base_q[1], pq_s1_base_q[0]}),
      .slot_first_i({pq_b_first_q[1][3:0], pq_b_first_q[0][3:0]}),
      .slot_last_i ({pq_b_last_q[1][3:0], pq_b_last_q[0][3:0]}),
      .slot_id_i   (slot_id),
      .chk_valid_o (chk_valid_o[1]),
      .chk_id_o    (chk_id_o[1*ID_W+:ID_W]),
      .chk_eg_o    (chk_eg_o[1*EG_W+:EG_W]),
      .chk_ok_i    (chk_ok_i[1] & ~b_hold_i),
      .rd_req_o    (rd_req_o[1]),
      .rd_eg_o     (rd_eg_o[1*EG_W+:EG_W]),
      .rd_gnt_i    (rd_gnt_i[1]),
      .rd_data_i   (rd_data_i[1*DATA_W+:DATA_W]),
      .head_valid_o(b_valid_o),
      .head_data_o (b_head_o),
      .pop_i       (b_pop_i),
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
      .enq_valid_i (iss_valid_i),
      .enq_slot_i  (pq_tail_q),
      .enq_base_i  (iss_dst_base),
      .enq_first_i (iss_d_first[3:0]),
      .slot_valid_i(pq_valid_q),
      .slot_need_i (pq_need_c_q),
      .slot_base_i ({pq_dst_base_q[1], pq_dst_base_q[0]}),
      .slot_first_i({pq_c_first_q[1][3:0], pq_c_first_q[0][3:0]}),
      .slot_last_i ({pq_d_last_q[1][3:0], pq_d_last_q[0][3:0]}),
      .slot_id_i   (slot_id),
      .chk_valid_o (chk_valid_o[2]),
      .chk_id_o    (chk_id_o[2*ID_W+:ID_W]),
      .chk_eg_o    (chk_eg_o[2*EG_W+:EG_W]),
      .chk_ok_i    (chk_ok_i[2]),
      .rd_req_o    (rd_req_o[2]),
      .rd_eg_o     (rd_eg_o[2*EG_W+:EG_W]),
      .rd_gnt_i    (rd_gnt_i[2]),
      .rd_data_i   (rd_data_i[2*DATA_W+:DATA_W]),
      .head_valid_o(c_valid_o),
      .head_data_o (c_head_o),
      .pop_i       (c_pop_i),
      .prog_valid_o(fetch_prog_valid[2]),
      .prog_slot_o (fetch_prog_slot[2]),
      .prog_o      (fetch_prog[2*CNT_W+:CNT_W])
  );

  assign valid_o = pq_valid_q;
  assign head_id_o = pq_id_q[pq_head_q];

  // Present the entry the execute stage works on
  assign slot_id_o = pq_id_q[x_slot_i];
  assign slot_kind_o = pq_kind_q[x_slot_i];
  assign slot_sub_o = pq_sub_q[x_slot_i];
  assign slot_wide_o = pq_wide_q[x_slot_i];
  assign slot_vm_o = pq_vm_q[x_slot_i];
  assign slot_sew_o = pq_sew_q[x_slot_i];
  assign slot_scalar_o = pq_scalar_q[x_slot_i];
  assign slot_lo_o = pq_lo_q[x_slot_i];
  assign slot_hi_o = pq_hi_q[x_slot_i];
  assign slot_vlmax_o = pq_vlmax_q[x_slot_i];
  assign slot_zero_from_o = pq_zero_from_q[x_slot_i];
  assign slot_shift_o = pq_shift_q[x_slot_i];
  assign slot_offset_eg_o = pq_offset_eg_q[x_slot_i];
  assign slot_prime_o = pq_prime_q[x_slot_i];
  assign slot_prime_zero_o = pq_prime_zero_q[x_slot_i];
  assign slot_d_first_o = pq_d_first_q[x_slot_i];
  assign slot_d_last_o = pq_d_last_q[x_slot_i];
  assign slot_need_a_o = pq_need_a_q[x_slot_i];
  assign slot_need_b_o = pq_need_b_q[x_slot_i];
  assign slot_a_first_o = pq_a_first_q[x_slot_i];
  assign slot_a_last_o = pq_a_last_q[x_slot_i];
  assign slot_dst_base_o = pq_dst_base_q[x_slot_i];
  assign slot_s2_base_o = pq_s2_base_q[x_slot_i];
  assign slot_frm_o = pq_frm_q[x_slot_i];

  // Source progress goes unreported
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, fetch_prog_valid, fetch_prog_slot, fetch_prog};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
