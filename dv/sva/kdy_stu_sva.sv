// Store unit checker

module kdy_stu_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_stu_valid_i,
    input logic         stu_room_o,
    input logic         stu_aw_valid_o,
    input logic         axi_aw_ready_i,
    input logic [ 39:0] stu_aw_addr_o,
    input logic [  1:0] stu_aw_len_o,
    input logic [  2:0] stu_aw_prot_o,
    input logic         stu_w_valid_o,
    input logic         axi_w_ready_i,
    input logic [127:0] stu_w_data_o,
    input logic [ 15:0] stu_w_strb_o,
    input logic         stu_w_last_o,
    input logic         stu_chk_valid_o,
    input logic [  3:0] stu_chk_id_o,
    input logic [  5:0] stu_chk_eg_o,
    input logic         stu_chk_write_o,
    input logic         stu_chk_ok_i,
    input logic         stu_rd_req_o,
    input logic         stu_rd_gnt_i,
    input logic [  5:0] stu_rd_eg_o,
    input logic         axi_b_done_i,
    input logic         req_alloc,
    input logic [ 63:0] req_be,
    input logic [ 10:0] req_first_pos,
    input logic [ 10:0] req_final_pos,
    input logic [  2:0] req_pitch,
    input logic         req_rev,
    input logic         gat_valid,
    input logic         gat_row,
    input logic         gat_read_done,
    input logic         gat_fill,
    input logic         gat_built,
    input logic         gat_load,
    input logic [  4:0] gat_pend,
    input logic         gat_move,
    input logic         emt_busy,
    input logic         emt_sent,
    input logic [  4:0] stt_count,
    input logic         head_valid,
    input logic         head_sent,
    input logic         w_wait,
    input logic [ 15:0] w_entry_strb,
    input logic [ 63:0] w_entry_be,
    input logic [  1:0] w_first,
    input logic [  1:0] w_final
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  aw_hold :
  assert property (stu_aw_valid_o && !axi_aw_ready_i |=> stu_aw_valid_o && $stable(
      {stu_aw_addr_o, stu_aw_len_o, stu_aw_prot_o}
  ));
  w_hold :
  assert property (stu_w_valid_o && !axi_w_ready_i |=> stu_w_valid_o && $stable(
      {stu_w_data_o, stu_w_strb_o, stu_w_last_o}
  ));
  rd_hold :
  assert property (stu_rd_req_o && !stu_rd_gnt_i |=> stu_rd_req_o && $stable(stu_rd_eg_o));
  rd_checked :
  assert property (stu_rd_req_o && !$past(
      stu_rd_req_o && !stu_rd_gnt_i
  ) |-> $past(
      stu_chk_valid_o && stu_chk_ok_i && !stu_chk_write_o
  ));
  issue_room :
  assert property (seq_stu_valid_i |-> stu_room_o);

  // Store table
  stt_no_overflow :
  assert property (req_alloc |-> stt_count < 5'd16);
  stt_b_in_order :
  assert property (axi_b_done_i |-> head_valid && head_sent);
  gather_pending :
  assert property (gat_load |-> gat_pend != 5'd0 && gat_pend <= stt_count);
  emit_free :
  assert property (gat_move |-> !emt_busy || emt_sent);

  // Line requests
  rev_one_beat :
  assert property (req_alloc && req_rev |-> req_pitch == 3'd0 && $onehot(
      {|req_be[48+:16], |req_be[32+:16], |req_be[16+:16], |req_be[0+:16]}
  ));
  row_one_row :
  assert property (req_alloc && req_pitch != 3'd0 |-> req_first_pos[10:7] == req_final_pos[10:7]);

  // Row image
  fill_after_reads :
  assert property (gat_fill |-> gat_valid && gat_row && gat_read_done && !gat_built);
  built_after_fill :
  assert property (gat_built |-> gat_valid && gat_row && !gat_fill);
  no_read_while_filling :
  assert property (gat_fill || gat_built |-> !stu_rd_req_o);

  // Writes
  w_after_hazard :
  assert property (stu_w_valid_o |-> !w_wait);
  aw_after_hazard :
  assert property (stu_aw_valid_o |-> !w_wait);
  w_active_only :
  assert property (stu_w_valid_o |-> (stu_w_strb_o & ~w_entry_strb) == 16'd0);
  aw_covers_line :
  assert property (stu_aw_valid_o |->
      w_entry_be[{w_first, 4'd0}+:16] != 16'd0 && w_entry_be[{w_final, 4'd0}+:16] != 16'd0 &&
      stu_aw_addr_o[5:4] == w_first && stu_aw_len_o == w_final - w_first);

endmodule

bind kdy_stu kdy_stu_sva u_stu_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .seq_stu_valid_i(seq_stu_valid_i),
    .stu_room_o     (stu_room_o),
    .stu_aw_valid_o (stu_aw_valid_o),
    .axi_aw_ready_i (axi_aw_ready_i),
    .stu_aw_addr_o  (stu_aw_addr_o),
    .stu_aw_len_o   (stu_aw_len_o),
    .stu_aw_prot_o  (stu_aw_prot_o),
    .stu_w_valid_o  (stu_w_valid_o),
    .axi_w_ready_i  (axi_w_ready_i),
    .stu_w_data_o   (stu_w_data_o),
    .stu_w_strb_o   (stu_w_strb_o),
    .stu_w_last_o   (stu_w_last_o),
    .stu_chk_valid_o(stu_chk_valid_o),
    .stu_chk_id_o   (stu_chk_id_o),
    .stu_chk_eg_o   (stu_chk_eg_o),
    .stu_chk_write_o(stu_chk_write_o),
    .stu_chk_ok_i   (stu_chk_ok_i),
    .stu_rd_req_o   (stu_rd_req_o),
    .stu_rd_gnt_i   (stu_rd_gnt_i),
    .stu_rd_eg_o    (stu_rd_eg_o),
    .axi_b_done_i   (axi_b_done_i),
    .req_alloc      (req_alloc),
    .req_be         (adr_req_be_i),
    .req_first_pos  (adr_req_dst_off_i + {5'd0, req_first}),
    .req_final_pos  (adr_req_dst_off_i + {5'd0, req_final}),
    .req_pitch      (adr_req_pitch_i),
    .req_rev        (adr_req_rev_i),
    .gat_valid      (gat_valid_q),
    .gat_row        (gat_row_q),
    .gat_read_done  (gat_read_done_q),
    .gat_fill       (gat_fill_q),
    .gat_built      (gat_built_q),
    .gat_load       (gat_load),
    .gat_pend       (gat_pend_q),
    .gat_move       (gat_move),
    .emt_busy       (emt_valid_q),
    .emt_sent       (emt_sent),
    .stt_count      (stt_count_q),
    .head_valid     (stt_valid_q[stt_head_q]),
    .head_sent      (stt_sent_q[stt_head_q]),
    .w_wait         (stt_wait_q[emt_idx_q]),
    .w_entry_strb   (stt_be_q[emt_idx_q][{emt_beat_q, 4'd0}+:16]),
    .w_entry_be     (stt_be_q[emt_idx_q]),
    .w_first        (emt_first_q),
    .w_final        (emt_final_q)
);
