// Dispatch unit assertions

module kdy_dsp_sva #(
    parameter int ISS_W = 304
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             dsp_valid_i,
    input logic             dsp_ready_o,
    input logic [     31:0] dsp_insn_i,
    input logic             kill_i,
    input logic             dsp_iss_valid_o,
    input logic [ISS_W-1:0] dsp_iss_bus_o,
    input logic [      1:0] dsp_iss_rsp_kind_o,
    input logic [     63:0] dsp_iss_rsp_data_o,
    input logic             seq_rq_room_i,
    input logic             seq_ift_room_i,
    input logic             seq_ift_empty_i,
    input logic             alu_room_i,
    input logic             ldu_room_i,
    input logic             stu_room_i,
    input logic             stu_stt_empty_i,
    input logic             adr_xlt_done_i,
    input logic             adr_xlt_trap_i,
    input logic             dsp_sfence_o,
    input logic             dsp_pend_ld_o,
    input logic             dsp_pend_st_o,
    input logic             dsp_idle_o,
    input logic             dsp_pf_en_o,
    input logic [      1:0] dsp_pf_dist_o,
    input logic [      5:0] dsp_pf_size_o,
    input logic [     27:0] dsp_pf_base_o,
    input logic             dsp_pf_flush_o,
    input logic             dq_empty,
    input logic             dq_full,
    input logic             dq_pop,
    input logic [     31:0] dq_head_insn
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"

  wire [2:0] pipe = dsp_iss_bus_o[KDY_ISS_PIPE+:KDY_ISS_PIPE_W];
  wire [31:0] insn = dsp_iss_bus_o[KDY_ISS_INSN+:32];
  wire is_csr = (insn[6:0] == KDY_OPC_SYSTEM) && (insn[14:12] != KDY_F3_PRIV);
  wire push = dsp_valid_i && dsp_ready_o && !kill_i;

  // Model the queue contents in order
  logic [31:0] model_q[KDY_DQ_DEPTH];
  int model_wr;
  int model_rd;
  int model_count;
  logic trap_seen;
  logic xlt_seen;
  logic xlt_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_wr <= 0;
      model_rd <= 0;
      model_count <= 0;
      trap_seen <= 1'b0;
      xlt_seen <= 1'b0;
      xlt_load <= 1'b0;
    end else begin
      if (kill_i) begin
        model_wr <= 0;
        model_rd <= 0;
        model_count <= 0;
      end else begin
        if (push) begin
          model_q[model_wr] <= dsp_insn_i;
          model_wr <= (model_wr + 1) % KDY_DQ_DEPTH;
        end
        if (dq_pop) model_rd <= (model_rd + 1) % KDY_DQ_DEPTH;
        model_count <= model_count + (push ? 1 : 0) - (dq_pop ? 1 : 0);
      end

      if (kill_i) trap_seen <= 1'b0;
      else if ((dsp_iss_valid_o && dsp_iss_rsp_kind_o == KDY_RSP_TRAP) ||
               (adr_xlt_done_i && adr_xlt_trap_i))
        trap_seen <= 1'b1;

      if (dsp_iss_valid_o && (pipe == KDY_PIPE_LDU || pipe == KDY_PIPE_STU)) begin
        xlt_seen <= 1'b1;
        xlt_load <= (pipe == KDY_PIPE_LDU);
      end else if (adr_xlt_done_i) begin
        xlt_seen <= 1'b0;
      end
    end
  end

  // Reset
  // Sample at the clock, because the outputs follow the asynchronous reset
  // of their flops one delta after rst_ni falls.
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !dsp_ready_o && !dsp_iss_valid_o && !dsp_sfence_o);

  // Queue
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !dq_full);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dq_pop |-> !dq_empty);
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   model_count <= KDY_DQ_DEPTH && (dq_empty == (model_count == 0)) &&
                   (dq_full == (model_count == KDY_DQ_DEPTH)));
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dq_pop |-> dq_head_insn == model_q[model_rd]);
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dsp_ready_o == !dq_full);

  // Issue gate
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dsp_iss_valid_o |-> seq_rq_room_i);
  a_pipe_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe != KDY_PIPE_NONE |->
                   seq_ift_room_i && (pipe != KDY_PIPE_ALU || alu_room_i) &&
                   (pipe != KDY_PIPE_LDU || ldu_room_i) && (pipe != KDY_PIPE_STU || stu_room_i));
  a_no_issue_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_seen |-> !dsp_iss_valid_o);
  a_no_issue_xlt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xlt_seen |-> !dsp_iss_valid_o);
  a_no_issue_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |-> !dsp_iss_valid_o);
  a_csr_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && is_csr && dsp_iss_rsp_kind_o != KDY_RSP_TRAP |-> seq_ift_empty_i);
  a_sfence_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_sfence_o |-> dsp_iss_valid_o && seq_ift_empty_i && stu_stt_empty_i);
  a_trap_no_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && dsp_iss_rsp_kind_o == KDY_RSP_TRAP |-> pipe == KDY_PIPE_NONE);
  a_scalar_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && dsp_iss_rsp_kind_o == KDY_RSP_SCALAR |->
                   pipe == KDY_PIPE_NONE || pipe == KDY_PIPE_PRM);

  // Pending memory and idle
  a_pend_xlt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   xlt_seen |-> (xlt_load ? dsp_pend_ld_o : dsp_pend_st_o));
  a_pend_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dsp_valid_i && dsp_ready_o && insn_is_mem(
      dsp_insn_i
  ) |-> (dsp_insn_i[5] ? dsp_pend_st_o : dsp_pend_ld_o));
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_idle_o |-> dq_empty && !xlt_seen && model_count == 0);

  // FP instructions issue at SEW 16 to 64, the six integer conversions of
  // Zvfh also at SEW 8, and the bfloat16 conversions at SEW 16 only
  wire [1:0] iss_sew = dsp_iss_bus_o[KDY_ISS_SEW+:2];
  wire iss_fp = (insn[6:0] == KDY_OPC_OP_V) &&
                (insn[14:12] == KDY_F3_OPFVV || insn[14:12] == KDY_F3_OPFVF);
  wire iss_unary0 = (insn[14:12] == KDY_F3_OPFVV) && (insn[31:26] == 6'b010010);
  wire iss_bf16 = iss_unary0 && (insn[18:15] == 4'b1101);
  wire iss_int8 = iss_unary0 && (insn[19:15] == 5'b01010 || insn[19:15] == 5'b01011 ||
                                 insn[19:15] == 5'b10000 || insn[19:15] == 5'b10001 ||
                                 insn[19:15] == 5'b10110 || insn[19:15] == 5'b10111);

  a_fp_sew :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe != KDY_PIPE_NONE && iss_fp |->
                   (iss_bf16 ? iss_sew == KDY_SEW_16[1:0] : (iss_sew != KDY_SEW_8[1:0] || iss_int8)));

  // vwsll issues at SEW 8 to 32 only, a masked single-width bit operation
  // never writes v0, and vror.vi carries bit 26 as its sixth amount bit
  wire [6:0] iss_op = dsp_iss_bus_o[KDY_ISS_OP+:KDY_ISS_OP_W];
  wire [1:0] iss_opsrc = dsp_iss_bus_o[KDY_ISS_OPSRC+:KDY_ISS_OPSRC_W];
  wire [63:0] iss_scalar = dsp_iss_bus_o[KDY_ISS_SCALAR+:64];
  wire iss_bitop = (iss_op >= KDY_ALU_ANDN) && (iss_op <= KDY_ALU_CPOP);

  a_wsll_sew :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe == KDY_PIPE_ALU && iss_op == KDY_ALU_WSLL |->
                   iss_sew != KDY_SEW_64[1:0]);
  a_bitop_v0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe == KDY_PIPE_ALU && iss_bitop && !insn[25] |->
                   insn[11:7] != 5'd0);
  a_ror_imm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe == KDY_PIPE_ALU && iss_op == KDY_ALU_ROR &&
                   iss_opsrc == KDY_OPSRC_VI |-> iss_scalar == {58'd0, insn[26], insn[19:15]});

  // AES instructions reach the integer pipe only in whole element groups at
  // SEW 32, unmasked, and a .vs form reads one key EG
  wire iss_aes = (insn[6:0] == KDY_OPC_OP_VE);
  wire [KDY_VL_W-1:0] iss_vl = dsp_iss_bus_o[KDY_ISS_VL+:KDY_VL_W];
  wire [KDY_VSTART_W-1:0] iss_vstart = dsp_iss_bus_o[KDY_ISS_VSTART+:KDY_VSTART_W];

  a_aes_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe != KDY_PIPE_NONE && iss_aes |->
                   pipe == KDY_PIPE_ALU && iss_sew == KDY_SEW_32[1:0] && insn[25] &&
                   iss_vl[1:0] == 2'b00 && iss_vstart[1:0] == 2'b00 &&
                   iss_op >= KDY_ALU_AESEF && iss_op <= KDY_ALU_AESKF2);
  a_aes_vs_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && pipe != KDY_PIPE_NONE && iss_aes &&
                   insn[31:26] == KDY_F6_VAES_VS |->
                   dsp_iss_bus_o[KDY_ISS_S2_CNT+:KDY_EGCNT_W] == 1 &&
                   iss_opsrc == KDY_OPSRC_VX);

  function automatic logic insn_is_mem(input logic [31:0] word);
    return (word[6:0] == KDY_OPC_LOAD_FP || word[6:0] == KDY_OPC_STORE_FP) &&
           (word[14:12] == KDY_W_E8 || word[14:12] >= KDY_W_E16);
  endfunction

  // Known control outputs out of reset
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        dsp_ready_o,
        dsp_iss_valid_o,
        dsp_sfence_o,
        dsp_pend_ld_o,
        dsp_pend_st_o,
        dsp_idle_o,
        dsp_pf_en_o,
        dsp_pf_dist_o,
        dsp_pf_size_o,
        dsp_pf_base_o,
        dsp_pf_flush_o
      }
  ));

  // Legalize a kdypf value: size clamped to 12..40, base bits below the size and
  // every unnamed bit cleared
  function automatic logic [63:0] pf_legal(input logic [63:0] value);
    logic [ 5:0] size;
    logic [63:0] legal;
    size = value[8:3];
    if (size < 6'd12) size = 6'd12;
    if (size > 6'd40) size = 6'd40;
    legal = '0;
    legal[2:0] = value[2:0];
    legal[8:3] = size;
    for (int b = 12; b < 40; b++) legal[b] = (b >= size) ? value[b] : 1'b0;
    return legal;
  endfunction

  // Model kdypf from the accesses that issue
  wire pf_access = dsp_iss_valid_o && is_csr && insn[31:20] == KDY_CSR_KDYPF &&
                   dsp_iss_rsp_kind_o != KDY_RSP_TRAP;
  wire pf_writes = !insn[13] || insn[19:15] != 5'd0;
  wire [63:0] pf_operand = insn[14] ? {59'd0, insn[19:15]} : iss_scalar;
  logic [63:0] pf_model;
  logic [63:0] pf_next;

  always_comb begin
    case (insn[13:12])
      2'b01:   pf_next = pf_legal(pf_operand);
      2'b10:   pf_next = pf_legal(pf_model | pf_operand);
      default: pf_next = pf_legal(pf_model & ~pf_operand);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pf_model <= pf_legal(64'd0);
    else if (pf_access && pf_writes) pf_model <= pf_next;
  end

  a_pf_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !dsp_pf_en_o && !dsp_pf_flush_o);
  a_pf_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   {dsp_pf_base_o, dsp_pf_size_o, dsp_pf_dist_o, dsp_pf_en_o} ==
                   {pf_model[39:12], pf_model[8:0]});
  a_pf_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pf_access |-> dsp_iss_rsp_kind_o == KDY_RSP_SCALAR && dsp_iss_rsp_data_o == pf_model);
  a_pf_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_pf_flush_o == ((pf_access && pf_writes) || dsp_sfence_o));

  // The core checks the privilege of kdypf, so no access to it traps for privilege
  a_pf_no_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dsp_iss_valid_o && is_csr && insn[31:20] == KDY_CSR_KDYPF &&
                   insn[14:12] != 3'd4 |-> dsp_iss_rsp_kind_o != KDY_RSP_TRAP);

  c_pf_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pf_access && pf_writes);

endmodule

bind kdy_dsp kdy_dsp_sva #(
    .ISS_W(KDY_ISS_W)
) u_dsp_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dsp_valid_i       (dsp_valid_i),
    .dsp_ready_o       (dsp_ready_o),
    .dsp_insn_i        (dsp_insn_i),
    .kill_i            (kill_i),
    .dsp_iss_valid_o   (dsp_iss_valid_o),
    .dsp_iss_bus_o     (dsp_iss_bus_o),
    .dsp_iss_rsp_kind_o(dsp_iss_rsp_kind_o),
    .dsp_iss_rsp_data_o(dsp_iss_rsp_data_o),
    .seq_rq_room_i     (seq_rq_room_i),
    .seq_ift_room_i    (seq_ift_room_i),
    .seq_ift_empty_i   (seq_ift_empty_i),
    .alu_room_i        (alu_room_i),
    .ldu_room_i        (ldu_room_i),
    .stu_room_i        (stu_room_i),
    .stu_stt_empty_i   (stu_stt_empty_i),
    .adr_xlt_done_i    (adr_xlt_done_i),
    .adr_xlt_trap_i    (adr_xlt_trap_i),
    .dsp_sfence_o      (dsp_sfence_o),
    .dsp_pend_ld_o     (dsp_pend_ld_o),
    .dsp_pend_st_o     (dsp_pend_st_o),
    .dsp_idle_o        (dsp_idle_o),
    .dsp_pf_en_o       (dsp_pf_en_o),
    .dsp_pf_dist_o     (dsp_pf_dist_o),
    .dsp_pf_size_o     (dsp_pf_size_o),
    .dsp_pf_base_o     (dsp_pf_base_o),
    .dsp_pf_flush_o    (dsp_pf_flush_o),
    .dq_empty          (dq_empty),
    .dq_full           (dq_full),
    .dq_pop            (iss_load),
    .dq_head_insn      (head_insn)
);

// Dispatch queue head copy

module kdy_dsp_queue_sva #(
    parameter int WIDTH = 184
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             dq_empty_o,
    input logic [WIDTH-1:0] dq_head_data_o,
    input logic [WIDTH-1:0] stored_head
);

  // Check the copy against the stored entry whenever the queue holds one
  a_head_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dq_empty_o |-> dq_head_data_o == stored_head);

endmodule

bind kdy_dsp_queue kdy_dsp_queue_sva #(
    .WIDTH(WIDTH)
) u_queue_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dq_empty_o    (dq_empty_o),
    .dq_head_data_o(dq_head_data_o),
    .stored_head   (entry_q[rd_ptr_q])
);
