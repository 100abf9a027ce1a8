// Stride prefetcher assertions

module kdy_pfu_sva #(
    parameter int ISS_W  = 304,
    parameter int DATA_W = 56
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              seq_adr_valid_i,
    input logic [ ISS_W-1:0] dsp_iss_bus_i,
    input logic              adr_xlt_done_i,
    input logic              adr_xlt_trap_i,
    input logic              adr_xlt_trim_i,
    input logic [       7:0] adr_xlt_elem_i,
    input logic              dsp_pf_en_i,
    input logic              dsp_pf_flush_i,
    input logic              pfu_pfq_valid_o,
    input logic [      57:0] pfu_pfq_va_o,
    input logic [       1:0] pfu_pfq_priv_o,
    input logic              pfu_pfq_sum_o,
    input logic              pfu_pfq_mxr_o,
    input logic [      15:0] pfu_pfq_asid_o,
    input logic              pfu_pfq_xlate_o,
    input logic              adr_pfq_take_i,
    input logic              pfu_idle_o,
    input logic              cap_valid,
    input logic              evt,
    input logic              dec,
    input logic              gen_busy,
    input logic              gen_push,
    input logic [DATA_W-1:0] push_data,
    input logic [DATA_W-1:0] head_data,
    input logic [       3:0] queue_count,
    input logic [       2:0] queue_wr_ptr,
    input logic [       2:0] queue_rd_ptr,
    input logic [       3:0] table_valid,
    input logic [       3:0] table_hits
);

  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"

  // Record the load in translation from the issue bus
  logic [2:0] iss_mode;
  logic       iss_eligible;
  logic       load_eligible;
  logic [8:0] load_evl;
  logic [7:0] load_vstart;

  assign iss_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  assign iss_eligible = !dsp_iss_bus_i[KDY_ISS_MEM_ST] &&
                        (iss_mode == KDY_MEM_UNIT || iss_mode == KDY_MEM_FF ||
                         iss_mode == KDY_MEM_WHOLE || iss_mode == KDY_MEM_MASK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_eligible <= 1'b0;
      load_evl <= '0;
      load_vstart <= '0;
    end else if (seq_adr_valid_i) begin
      load_eligible <= iss_eligible;
      load_evl <= dsp_iss_bus_i[KDY_ISS_MEM_EVL+:9];
      load_vstart <= dsp_iss_bus_i[KDY_ISS_VSTART+:8];
    end else if (adr_xlt_done_i) begin
      load_eligible <= 1'b0;
    end
  end

  logic [8:0] done_evl;
  logic       expect_train;
  assign done_evl = adr_xlt_trim_i ? {1'b0, adr_xlt_elem_i} : load_evl;
  assign expect_train = adr_xlt_done_i && !adr_xlt_trap_i && load_eligible && dsp_pf_en_i &&
                        !dsp_pf_flush_i && ({1'b0, load_vstart} < done_evl);

  // Model the line queue in order
  logic [DATA_W-1:0] model_q[KDY_PF_QUEUE];
  int model_wr;
  int model_rd;
  int model_count;
  logic push_taken;
  assign push_taken = gen_push && (model_count < KDY_PF_QUEUE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_wr <= 0;
      model_rd <= 0;
      model_count <= 0;
    end else if (dsp_pf_flush_i) begin
      model_wr <= 0;
      model_rd <= 0;
      model_count <= 0;
    end else begin
      if (push_taken) begin
        model_q[model_wr] <= push_data;
        model_wr <= (model_wr + 1) % KDY_PF_QUEUE;
      end
      if (adr_pfq_take_i) model_rd <= (model_rd + 1) % KDY_PF_QUEUE;
      model_count <= model_count + (push_taken ? 1 : 0) - (adr_pfq_take_i ? 1 : 0);
    end
  end

  // Reset
  // Sample at the clock, because the outputs follow the asynchronous reset
  // of their flops one delta after rst_ni falls.
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !pfu_pfq_valid_o && pfu_idle_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pfu_pfq_valid_o, pfu_idle_o, evt, dec, gen_busy, gen_push}
  ));
  a_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pfu_pfq_valid_o |-> !$isunknown(
      {pfu_pfq_va_o, pfu_pfq_priv_o, pfu_pfq_sum_o, pfu_pfq_mxr_o, pfu_pfq_asid_o, pfu_pfq_xlate_o}
  ));

  // Queue handshake, bounds and order
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adr_pfq_take_i |-> pfu_pfq_valid_o);
  a_head_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pfu_pfq_valid_o && !adr_pfq_take_i && !dsp_pf_flush_i |=>
                   pfu_pfq_valid_o && $stable(
      head_data
  ));
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   model_count <= KDY_PF_QUEUE && int'(queue_count) == model_count &&
                   pfu_pfq_valid_o == (model_count != 0));
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pfu_pfq_valid_o |-> head_data == model_q[model_rd]);
  a_one_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dsp_pf_flush_i |=> queue_count <= $past(
      queue_count
  ) + 1);

  // Flush empties every stage and the table in the next cycle
  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dsp_pf_flush_i |=>
                   !cap_valid && !evt && !dec && !gen_busy && !pfu_pfq_valid_o &&
                   table_valid == '0 && pfu_idle_o);

  // No work while the prefetcher is disabled
  a_no_line_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !dsp_pf_en_i |-> !gen_push && !pfu_pfq_valid_o && !evt && !dec);

  // Train exactly on an eligible load that clears translation with a body
  a_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt == $past(expect_train));

  // Translation outcomes are at least two cycles apart, which the table update order needs
  a_done_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adr_xlt_done_i |=> !adr_xlt_done_i);

  // At most one entry per instruction word
  a_table_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      table_hits
  ) && (table_hits & ~table_valid) == '0);

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pfu_idle_o |-> !pfu_pfq_valid_o && !gen_busy && !evt && !dec);

  // Cover training, lines and a full queue
  c_train :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt);
  c_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gen_push);
  c_full_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gen_push && model_count == KDY_PF_QUEUE);

  // The line queue's pointers lie exactly its count apart, and it holds at most eight lines
  queue_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_count <= KDY_PF_QUEUE &&
                   3'(queue_wr_ptr - queue_rd_ptr) == queue_count[2:0]);

endmodule

bind kdy_pfu kdy_pfu_sva #(
    .ISS_W (KDY_ISS_W),
    .DATA_W(CTX_W + 1 + KDY_LINE_W)
) u_pfu_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .seq_adr_valid_i(seq_adr_valid_i),
    .dsp_iss_bus_i  (dsp_iss_bus_i),
    .adr_xlt_done_i (adr_xlt_done_i),
    .adr_xlt_trap_i (adr_xlt_trap_i),
    .adr_xlt_trim_i (adr_xlt_trim_i),
    .adr_xlt_elem_i (adr_xlt_elem_i),
    .dsp_pf_en_i    (dsp_pf_en_i),
    .dsp_pf_flush_i (dsp_pf_flush_i),
    .pfu_pfq_valid_o(pfu_pfq_valid_o),
    .pfu_pfq_va_o   (pfu_pfq_va_o),
    .pfu_pfq_priv_o (pfu_pfq_priv_o),
    .pfu_pfq_sum_o  (pfu_pfq_sum_o),
    .pfu_pfq_mxr_o  (pfu_pfq_mxr_o),
    .pfu_pfq_asid_o (pfu_pfq_asid_o),
    .pfu_pfq_xlate_o(pfu_pfq_xlate_o),
    .adr_pfq_take_i (adr_pfq_take_i),
    .pfu_idle_o     (pfu_idle_o),
    .cap_valid      (cap_valid_q),
    .evt            (evt_q),
    .dec            (dec_q),
    .gen_busy       (gen_busy),
    .gen_push       (gen_push),
    .push_data      ({line_ctx_q, gen_push_ok, gen_push_va}),
    .head_data      ({head_ctx, head_ok, head_va}),
    .queue_count    (u_queue.count_q),
    .queue_wr_ptr   (u_queue.wr_ptr_q),
    .queue_rd_ptr   (u_queue.rd_ptr_q),
    .table_valid    (ent_valid_q),
    .table_hits     (look_hit)
);
