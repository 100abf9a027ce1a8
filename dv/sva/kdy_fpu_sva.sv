// FP pipe checker

module kdy_fpu_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_fpu_valid,
    input logic         fpu_room,
    input logic [  1:0] pq_valid,
    input logic [  3:0] head_id,
    input logic [  2:0] opq_pop,
    input logic [  2:0] opq_head_valid,
    input logic         x_go,
    input logic         x_last,
    input logic [  2:0] x_need,
    input logic         hold,
    input logic         xr_load,
    input logic         xr_valid,
    input logic         xr_dbl,
    input logic         xr_half,
    input logic [  5:1] tag_valid,
    input logic [  1:0] tag_unit,
    input logic         tag_rsp,
    input logic [  1:0] fma_valid,
    input logic         w_valid,
    input logic         w_fire,
    input logic [  1:0] w_count,
    input logic [  5:0] w_eg,
    input logic [127:0] w_data,
    input logic [ 15:0] w_be,
    input logic         wr_req,
    input logic         chk_valid_w,
    input logic [  3:0] chk_id_w,
    input logic [  5:0] chk_eg_w,
    input logic         chk_ok_w,
    input logic [  3:0] w_id,
    input logic         dst_upd_valid,
    input logic [  3:0] dst_upd_id,
    input logic         done_valid,
    input logic [  3:0] done_id,
    input logic         dseq_load,
    input logic         dseq_busy,
    input logic         mask_load,
    input logic         mask_old_valid,
    input logic         mask_take,
    input logic         fdiv_valid,
    input logic         fdiv_ready,
    input logic [ 63:0] fdiv_a,
    input logic [ 63:0] fdiv_b,
    input logic         fdiv_dbl,
    input logic         fdiv_half,
    input logic         gather_push,
    input logic [  1:0] gather_kind,
    input logic         wb_fire,
    input logic         wb_rsp,
    input logic         wb_mask,
    input logic         wb_last,
    input logic [  1:0] gather_part,
    input logic         gather_end,
    input logic [ 15:0] wb_be,
    input logic [  5:0] wb_eg,
    input logic [  3:0] wb_id,
    input logic [ 11:0] gather_be,
    input logic         prm_req_fire,
    input logic         prm_req_half,
    input logic         prm_rsp_valid
);

  `include "kdy_fpu.vh"

  // Issue only into a free pipe queue slot
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_fpu_valid |-> fpu_room);

  // Operand queues pop only a present head
  a_opq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (opq_pop & ~opq_head_valid) == 3'b000);

  // The last micro-op of an instruction pops every operand queue it reads
  a_last_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_go && x_last |-> opq_pop == x_need);

  // Binary16 and binary64 never share a micro-op or a divider element
  a_lane_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xr_valid |-> !(xr_half && xr_dbl));
  a_fdiv_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_valid |-> !(fdiv_half && fdiv_dbl));

  // Nothing enters the operand stage during a write stall
  a_no_load_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> !xr_load);

  // The tags and the FMA lanes agree on every FMA result
  a_fma_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (tag_valid[5] && tag_unit == 2'd0) |-> fma_valid == 2'b11);
  a_fma_no_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid != 2'b00 |-> (tag_valid[5] && tag_unit == 2'd0));

  // A stalled write keeps its EG, data and enables
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid && !w_fire |=> w_valid && $stable(w_eg) && $stable(w_data) &&
                   $stable(w_be));

  // The pipe stalls only with both write entries full
  a_hold_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> w_count == 2'd2);
  a_w_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_count <= 2'd2);

  // Record the triple behind each answer that the write stage keeps
  logic       ok_rec_q;
  logic [3:0] ok_id_q;
  logic [5:0] ok_eg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_rec_q <= 1'b0;
      ok_id_q  <= '0;
      ok_eg_q  <= '0;
    end else if (!wr_req || w_fire) begin
      ok_rec_q <= chk_valid_w && chk_ok_w;
      ok_id_q  <= chk_id_w;
      ok_eg_q  <= chk_eg_w;
    end
  end

  // A write uses an answer given for its own ID and EG
  a_w_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req |-> w_valid && ok_rec_q && ok_id_q == w_id && ok_eg_q == w_eg);

  // Progress and done name the oldest instruction
  a_done_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid |-> pq_valid != 2'b00 && done_id == head_id);
  a_upd_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dst_upd_valid |-> dst_upd_id == head_id);

  // The divide sequencer takes one micro-op at a time
  a_dseq_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dseq_load |-> !dseq_busy);
  a_fdiv_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fdiv_valid && !fdiv_ready |=> fdiv_valid && $stable(fdiv_a) && $stable(fdiv_b));

  // The old mask register is never overwritten before its merge
  a_mask_old :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mask_load |-> !mask_old_valid || mask_take);

  // Reduction steps answer in order, at most one per pipeline stage in flight
  int unsigned prm_outstanding;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prm_outstanding <= 0;
    else prm_outstanding <= prm_outstanding + prm_req_fire - prm_rsp_valid;
  end
  a_prm_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prm_rsp_valid |-> prm_outstanding + prm_req_fire > 0);
  a_prm_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prm_outstanding <= 6);
  a_prm_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prm_rsp_valid |-> tag_valid[5] && tag_rsp);

  // Follow the EG that the write stage is gathering
  wire gather_fire = wb_fire && !wb_rsp && !wb_mask && gather_kind != KDY_FPU_GATHER_NONE;
  wire gather_quarter = (gather_kind == KDY_FPU_GATHER_8);
  wire [3:0] part_first_byte = gather_quarter ? {gather_part, 2'b00} : {gather_part[0], 3'b000};
  wire [15:0] part_bytes = (gather_quarter ? 16'h000f : 16'h00ff) << part_first_byte;
  logic held_q;
  logic [1:0] held_kind_q;
  logic [1:0] held_part_q;
  logic [5:0] held_eg_q;
  logic [3:0] held_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (gather_fire) held_q <= !gather_end;
  end

  always_ff @(posedge clk_i) begin
    if (gather_fire) begin
      held_kind_q <= gather_kind;
      held_part_q <= gather_part;
      held_eg_q   <= wb_eg;
      held_id_q   <= wb_id;
    end
  end

  // A part writes its own bytes only, and nothing at or above it is held yet
  a_gather_own_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gather_fire |-> (wb_be & ~part_bytes) == 16'd0);
  a_gather_below :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gather_fire |-> (gather_be >> part_first_byte) == 12'd0);

  // The held enables clear with the EG and after every last micro-op
  a_gather_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_q |-> gather_be == 12'd0);
  a_gather_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_fire && !wb_rsp && wb_last |=> gather_be == 12'd0);

  // A held EG is completed by the next part of the same instruction and EG
  a_gather_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_fire && !wb_rsp && held_q |-> gather_fire);
  a_gather_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gather_fire && held_q |-> gather_kind == held_kind_q && wb_eg == held_eg_q &&
                   wb_id == held_id_q &&
                   (gather_quarter ? gather_part == held_part_q + 2'd1 : gather_part[0]));

  // Cover a write stall, a divide and a reduction step
  c_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold && tag_valid[5]);
  c_div :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dseq_load);
  c_prm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prm_rsp_valid);

  // Cover binary16 work and the gathers of 16-bit and 8-bit results
  c_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni) xr_valid && xr_half);
  c_prm_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prm_req_fire && prm_req_half);
  c_gather_16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  gather_push && gather_kind == KDY_FPU_GATHER_16);
  c_gather_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  gather_push && gather_kind == KDY_FPU_GATHER_8);

  // Cover a reduction step answered while parts of an EG are held
  c_gather_rsp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_q && wb_fire && wb_rsp);

endmodule

bind kdy_fpu kdy_fpu_sva u_fpu_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_fpu_valid(seq_fpu_valid_i),
    .fpu_room(fpu_room_o),
    .pq_valid(pq_valid_q),
    .head_id(pq_id_q[pq_head_q]),
    .opq_pop({c_pop, b_pop, a_pop}),
    .opq_head_valid({c_head_valid, b_head_valid, a_head_valid}),
    .x_go(x_go),
    .x_last(x_last),
    .x_need({x_need_c_q, x_need_b_q, x_need_a_q}),
    .hold(hold),
    .xr_load(u_exec.xr_load),
    .xr_valid(u_exec.xr_valid_q),
    .xr_dbl(u_exec.xr_dbl_q),
    .xr_half(u_exec.xr_half_q),
    .tag_valid(u_exec.tag_valid_q),
    .tag_unit(u_exec.tag_unit_q[5]),
    .tag_rsp(u_exec.tag_rsp_q[5]),
    .fma_valid(u_exec.fma_valid),
    .w_valid(u_exec.u_wb.w_valid),
    .w_fire(u_exec.u_wb.w_fire),
    .w_count(u_exec.u_wb.w_count_q),
    .w_eg(u_exec.u_wb.w_eg_q),
    .w_data(u_exec.u_wb.w_data_q),
    .w_be(u_exec.u_wb.w_be_q),
    .wr_req(fpu_wr_req_o),
    .chk_valid_w(fpu_chk_valid_o[4]),
    .chk_id_w(fpu_chk_id_o[16+:4]),
    .chk_eg_w(fpu_chk_eg_o[24+:6]),
    .chk_ok_w(fpu_chk_ok_i[4]),
    .w_id(u_exec.u_wb.w_id_q),
    .dst_upd_valid(fpu_dst_upd_valid_o),
    .dst_upd_id(fpu_dst_upd_id_o),
    .done_valid(fpu_done_valid_o),
    .done_id(fpu_done_id_o),
    .dseq_load(u_exec.dseq_load),
    .dseq_busy(u_exec.dseq_busy),
    .mask_load(c_pop & x_mask_dst_q),
    .mask_old_valid(u_exec.u_wb.mask_old_valid_q),
    .mask_take(u_exec.u_wb.mask_take),
    .fdiv_valid(u_exec.fdiv_valid),
    .fdiv_ready(u_exec.fdiv_ready),
    .fdiv_a(u_exec.fdiv_a),
    .fdiv_b(u_exec.fdiv_b),
    .fdiv_dbl(u_exec.fdiv_dbl),
    .fdiv_half(u_exec.fdiv_half),
    .gather_push(u_exec.u_wb.w_push && u_exec.u_wb.gather),
    .gather_kind(u_exec.u_wb.wb_gather_i),
    .wb_fire(u_exec.u_wb.e_fire),
    .wb_rsp(u_exec.u_wb.wb_rsp_i),
    .wb_mask(u_exec.u_wb.wb_mask_i),
    .wb_last(u_exec.u_wb.wb_last_i),
    .gather_part(u_exec.u_wb.wb_part_i),
    .gather_end(u_exec.u_wb.gather_end),
    .wb_be(u_exec.u_wb.wb_be_i),
    .wb_eg(u_exec.u_wb.wb_eg_i),
    .wb_id(u_exec.u_wb.wb_id_i),
    .gather_be(u_exec.u_wb.gather_be_q),
    .prm_req_fire(u_exec.prm_fire),
    .prm_req_half(prm_fpu_req_half_i),
    .prm_rsp_valid(fpu_prm_rsp_valid_o)
);
