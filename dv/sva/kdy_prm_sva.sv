// Permute pipe checker

module kdy_prm_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_prm_valid,
    input logic         prm_room,
    input logic         prm_idle,
    input logic [  1:0] pq_valid,
    input logic [  3:0] head_id,
    input logic [  4:0] chk_valid,
    input logic [  4:0] chk_ok,
    input logic [  2:0] rd_req,
    input logic [ 17:0] rd_eg,
    input logic         g1_valid,
    input logic         wr_req,
    input logic [  5:0] wr_eg,
    input logic [127:0] wr_data,
    input logic [ 15:0] wr_be,
    input logic         wr_gnt,
    input logic [  2:0] opq_pop,
    input logic [  2:0] opq_head_valid,
    input logic         done_valid,
    input logic [  3:0] done_id,
    input logic         dst_upd_valid,
    input logic [  3:0] src_upd_valid,
    input logic         w_valid,
    input logic         g2_push,
    input logic         g2_valid,
    input logic         g2_complete,
    input logic         g2_hold,
    input logic         g1_go,
    input logic [127:0] asm_data,
    input logic [ 15:0] asm_be,
    input logic [  5:0] g2_eg,
    input logic         x_push,
    input logic         x_turn,
    input logic [  2:0] x_phase,
    input logic         fpu_req_valid,
    input logic         fpu_req_ready,
    input logic [  1:0] fpu_req_op,
    input logic         fpu_req_dbl,
    input logic         fpu_req_half,
    input logic [ 63:0] fpu_req_a,
    input logic [ 63:0] fpu_req_b,
    input logic         fpu_rsp_valid,
    input logic         red_init,
    input logic         red_mask,
    input logic         red_mask_valid,
    input logic         red_step,
    input logic         red_fold,
    input logic         red_busy
);

  localparam logic [2:0] PH_AGE = 3'd1;
  localparam logic [2:0] PH_FWAIT = 3'd6;

  wire w_fire = wr_req && wr_gnt;

  // Pipe queue neither overflows nor underflows
  a_enq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_prm_valid |-> prm_room);
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prm_idle == (pq_valid == 2'b00));
  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> |pq_valid);
  a_done_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> done_id == head_id);

  // Operand queues are popped only with data at their head
  a_opq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (opq_pop & ~opq_head_valid) == 3'b000);

  // Reads and writes only after the scoreboard allows them
  for (genvar p = 0; p < 3; p++) begin : g_rd
    a_rd_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[p] |-> chk_valid[p] && chk_ok[p]);
  end
  a_wr_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req |-> chk_valid[4] && chk_ok[4]);

  // A waiting result holds still
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_valid[4] && !w_fire |=> chk_valid[4] && $stable(
      wr_eg
  ) && $stable(
      wr_data
  ) && $stable(
      wr_be
  ));

  // The gather element stage always finds the write register free
  a_g2_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g2_push |-> !w_valid || w_fire || !chk_valid[4]);
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(g2_push && x_push));

  // A complete gather EG is written at once or waits in the assembly register
  a_g2_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g2_valid && g2_complete && !g2_push |=> g2_hold);
  a_g2_hold_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   g2_hold && !g2_push |=> g2_hold && $stable(
      asm_data
  ) && $stable(
      asm_be
  ) && $stable(
      g2_eg
  ));

  // Nothing else enters the element stage or the write register while an EG waits
  a_g2_hold_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g2_hold |-> !g2_valid && !g1_go && !x_push);
  c_g2_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) g2_hold && g2_push);

  // The index fetch never takes the bank of a waiting gather read while indices are queued
  a_b_off_gather_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req[1] && g1_valid && chk_valid[0] && opq_head_valid[1] |-> rd_eg[7:6] != rd_eg[1:0]);

  // Sources are never released before done
  a_no_src_upd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_upd_valid == 4'd0);
  a_upd_or_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dst_upd_valid && done_valid));

  // FP requests hold until taken, one at a time, after the age check
  a_fpu_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fpu_req_valid && !fpu_req_ready |=> fpu_req_valid && $stable(
      fpu_req_op
  ) && $stable(
      fpu_req_dbl
  ) && $stable(
      fpu_req_half
  ) && $stable(
      fpu_req_a
  ) && $stable(
      fpu_req_b
  ));
  a_fpu_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_rsp_valid |-> x_phase == PH_FWAIT);
  a_fpu_after_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_req_valid |-> x_phase != PH_AGE);

  // A request names one format
  a_fpu_req_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_req_valid |-> !(fpu_req_dbl && fpu_req_half));

  // Each integer reduction step consumes exactly the mask taken ahead of it
  a_red_mask_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) red_mask |-> !red_mask_valid || red_step);
  a_red_step_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) red_step |-> red_mask_valid);
  a_red_init_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) red_init |-> !red_busy);
  a_red_fold_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) red_fold |-> !red_mask_valid && !red_busy);

  a_turn_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_turn |-> x_phase != 3'd0);

endmodule

bind kdy_prm kdy_prm_sva u_prm_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .seq_prm_valid (seq_prm_valid_i),
    .prm_room      (prm_room_o),
    .prm_idle      (prm_idle_o),
    .pq_valid      (pq_valid),
    .head_id       (pq_head_id),
    .chk_valid     (prm_chk_valid_o),
    .chk_ok        (prm_chk_ok_i),
    .rd_req        (prm_rd_req_o),
    .rd_eg         (prm_rd_eg_o),
    .g1_valid      (g1_valid),
    .wr_req        (prm_wr_req_o),
    .wr_eg         (prm_wr_eg_o),
    .wr_data       (prm_wr_data_o),
    .wr_be         (prm_wr_be_o),
    .wr_gnt        (prm_wr_gnt_i),
    .opq_pop       ({c_pop, b_pop, a_pop}),
    .opq_head_valid({c_valid, b_valid, a_valid}),
    .done_valid    (prm_done_valid_o),
    .done_id       (prm_done_id_o),
    .dst_upd_valid (prm_dst_upd_valid_o),
    .src_upd_valid (prm_src_upd_valid_o),
    .w_valid       (w_valid),
    .g2_push       (g2_push),
    .g2_valid      (u_exec.u_elem.g2_valid_q),
    .g2_complete   (u_exec.u_elem.g2_complete_q),
    .g2_hold       (u_exec.u_elem.g2_hold_q),
    .g1_go         (u_exec.u_elem.g1_go),
    .asm_data      (u_exec.u_step.asm_data_q),
    .asm_be        (u_exec.u_step.asm_be_q),
    .g2_eg         (u_exec.u_elem.g2_eg_q),
    .x_push        (push),
    .x_turn        (u_exec.u_step.x_turn),
    .x_phase       (u_exec.u_step.x_phase_q),
    .fpu_req_valid (prm_fpu_req_valid_o),
    .fpu_req_ready (fpu_prm_req_ready_i),
    .fpu_req_op    (prm_fpu_req_op_o),
    .fpu_req_dbl   (prm_fpu_req_dbl_o),
    .fpu_req_half  (prm_fpu_req_half_o),
    .fpu_req_a     (prm_fpu_req_a_o),
    .fpu_req_b     (prm_fpu_req_b_o),
    .fpu_rsp_valid (fpu_prm_rsp_valid_i),
    .red_init      (u_exec.red_init),
    .red_mask      (u_exec.red_mask),
    .red_mask_valid(u_exec.red_mask_valid),
    .red_step      (u_exec.red_step),
    .red_fold      (u_exec.red_fold),
    .red_busy      (u_exec.red_busy)
);
