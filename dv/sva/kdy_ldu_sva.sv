// Load unit checker

module kdy_ldu_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_ldu_valid_i,
    input logic         ldu_room_o,
    input logic         ldu_ar_valid_o,
    input logic         axi_ar_ready_i,
    input logic [ 39:0] ldu_ar_addr_o,
    input logic [  2:0] ldu_ar_size_o,
    input logic [  1:0] ldu_ar_len_o,
    input logic [  2:0] ldu_ar_prot_o,
    input logic         ldu_chk_valid_o,
    input logic         ldu_chk_write_o,
    input logic [  3:0] ldu_chk_id_o,
    input logic [  5:0] ldu_chk_eg_o,
    input logic         ldu_wr_req_o,
    input logic [  5:0] ldu_wr_eg_o,
    input logic         ldu_wr_gnt_i,
    input logic         ldu_chk_ok_i,
    input logic [127:0] ldu_wr_data_o,
    input logic [ 15:0] ldu_wr_be_o,
    input logic [  3:0] ldu_dst_upd_id_o,
    input logic [  4:0] ldu_dst_upd_prog_o,
    input logic         ldu_done_valid_o,
    input logic [  3:0] ldu_done_id_o,
    input logic [  3:0] seq_iss_id_i,
    input logic         req_alloc,
    input logic [  4:0] lrq_count,
    input logic         lrq_free,
    input logic [  3:0] lrq_free_idx,
    input logic [  3:0] lrq_head,
    input logic         ar_wait,
    input logic [ 63:0] ar_entry_be,
    input logic         burst_busy,
    input logic         burst_last,
    input logic [ 63:0] burst_left,
    input logic         bq_push,
    input logic         bq_pop,
    input logic         win_push,
    input logic         win_pop,
    input logic [  1:0] win_count,
    input logic         iss_fire,
    input logic [  4:0] iss_first,
    input logic [  4:0] iss_end,
    input logic [  5:0] iss_base,
    input logic         iss_seg,
    input logic [  2:0] iss_nf,
    input logic [  1:0] iss_fshift,
    input logic         req_fire,
    input logic [ 63:0] adr_req_be_i,
    input logic [  2:0] adr_req_pitch_i,
    input logic         adr_req_rev_i,
    input logic         adr_req_last_i,
    input logic         row_own,
    input logic         linear_own,
    input logic [  6:0] win_eg,
    input logic [  3:0] win_row,
    input logic [  4:0] wb_cur,
    input logic         row_merge,
    input logic         row_flush,
    input logic [  2:0] row_slice,
    input logic [ 15:0] row_hi,
    input logic [  1:0] wq_count,
    input logic         wr_fire,
    input logic         wb_push,
    input logic [  5:0] push_eg,
    input logic [  3:0] push_id,
    input logic         pred_valid,
    input logic [  5:0] pred_eg,
    input logic [  3:0] pred_id,
    input logic         req_one,
    input logic [  1:0] req_eew,
    input logic         burst_emit,
    input logic         burst_single
);

  logic [15:0] written_q   [16];
  logic [ 4:0] bq_count;
  logic [15:0] body_q      [16];
  logic [ 5:0] base_q      [16];
  logic [ 4:0] wr_off;
  logic [ 4:0] row_mask;
  logic        req_mid_q;
  logic [ 2:0] req_pitch_q;

  // Offset of the written EG in its group
  assign wr_off   = 5'(ldu_wr_eg_o - base_q[ldu_dst_upd_id_o]);
  assign row_mask = (5'd2 << iss_fshift) - 5'd1;
  logic [63:0] ar_bytes;
  logic [ 5:0] ar_bytes_each;

  // Bytes covered by the burst on AR
  always_comb begin
    ar_bytes      = '0;
    ar_bytes_each = 6'd1 << ldu_ar_size_o;
    for (int t = 0; t < 4; t++) begin
      if (t <= ldu_ar_len_o) begin
        for (int b = 0; b < 16; b++) begin
          if (b < ar_bytes_each) begin
            ar_bytes[ldu_ar_addr_o[5:0]+t*ar_bytes_each+b] = 1'b1;
          end
        end
      end
    end
  end

  // Track bursts, and body and writes per in-flight ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_count <= '0;
      req_mid_q <= 1'b0;
      req_pitch_q <= '0;
      for (int k = 0; k < 16; k++) begin
        written_q[k] <= '0;
        body_q[k]    <= '0;
      end
    end else begin
      bq_count <= bq_count + 5'(bq_push) - 5'(bq_pop);
      if (req_fire) begin
        req_mid_q   <= !adr_req_last_i;
        req_pitch_q <= adr_req_pitch_i;
      end
      if (iss_fire) begin
        written_q[seq_iss_id_i] <= '0;
        base_q[seq_iss_id_i] <= iss_base;
        for (int e = 0; e < 16; e++) begin
          if (iss_seg) begin
            body_q[seq_iss_id_i][e] <= ((5'(e) & row_mask) >= iss_first) && ((5'(e) & row_mask) <= iss_end) &&
                                       ((5'(e) >> (iss_fshift + 2'd1)) <= {2'd0, iss_nf});
          end else begin
            body_q[seq_iss_id_i][e] <= (e >= iss_first) && (e <= iss_end);
          end
        end
      end
      if (ldu_wr_req_o && ldu_wr_gnt_i) begin
        written_q[ldu_dst_upd_id_o][wr_off[3:0]] <= 1'b1;
      end
    end
  end

  // Bytes that form exactly one naturally aligned chunk no wider than EEW
  function automatic logic one_chunk(logic [63:0] bytes, logic [1:0] eew);
    int count;
    int low;
    count = $countones(bytes);
    low   = 0;
    for (int b = 63; b >= 0; b--) begin
      if (bytes[b]) low = b;
    end
    return (count == 1 || count == 2 || count == 4 || count == 8) && count <= (1 << eew) &&
           low % count == 0 && bytes == ((64'd1 << count) - 64'd1) << low;
  endfunction

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  ar_hold :
  assert property (ldu_ar_valid_o && !axi_ar_ready_i |=> ldu_ar_valid_o && $stable(
      {ldu_ar_addr_o, ldu_ar_size_o, ldu_ar_len_o, ldu_ar_prot_o}
  ));
  wr_hold :
  assert property (ldu_wr_req_o && !ldu_wr_gnt_i |=> ldu_wr_req_o && $stable(
      {ldu_dst_upd_id_o, ldu_wr_eg_o, ldu_wr_data_o, ldu_wr_be_o}
  ));
  wr_checked :
  assert property (ldu_wr_req_o && !$past(
      ldu_wr_req_o && !ldu_wr_gnt_i
  ) |-> $past(
      ldu_chk_valid_o && ldu_chk_ok_i && ldu_chk_write_o
  ));
  issue_room :
  assert property (seq_ldu_valid_i |-> ldu_room_o);

  // A write that starts, after an idle cycle or a grant, uses the answer asked in the cycle
  // before for exactly its own instruction and EG; wr_hold keeps both while it waits
  wr_answer_own :
  assert property (ldu_wr_req_o && !$past(
      ldu_wr_req_o && !ldu_wr_gnt_i
  ) |-> $past(
      ldu_chk_valid_o && ldu_chk_ok_i
  ) && $past(
      ldu_chk_id_o
  ) == ldu_dst_upd_id_o && $past(
      ldu_chk_eg_o
  ) == ldu_wr_eg_o);

  // An allowed answer for the second queued write is kept when it becomes the head
  wr_second_kept :
  assert property (wr_fire && wq_count == 2'd2 && ldu_chk_ok_i |=> ldu_wr_req_o);

  // A valid prediction names the instruction and EG of the next push, so its answer is used
  pred_right :
  assert property (wb_push && pred_valid |-> push_id == pred_id && push_eg == pred_eg);

  // The one-burst flag marks exactly the requests that are one chunk, and such a request is one burst
  one_flag_exact :
  assert property (req_alloc |-> req_one == one_chunk(adr_req_be_i, req_eew));
  one_flag_one_burst :
  assert property (burst_emit && burst_single |-> burst_last);

  // Queues
  lrq_no_overflow :
  assert property (req_alloc |-> lrq_count < 5'd16 || lrq_free);
  lrq_in_order :
  assert property (lrq_free |-> lrq_free_idx == lrq_head);
  bq_no_overflow :
  assert property (bq_push && !bq_pop |-> bq_count < 5'd16);
  bq_no_underflow :
  assert property (bq_pop |-> bq_count != 5'd0);
  win_no_overflow :
  assert property (win_push && !win_pop |-> win_count != 2'd2);
  win_no_underflow :
  assert property (win_pop |-> win_count != 2'd0);

  // Reads
  ar_after_hazard :
  assert property (ldu_ar_valid_o |-> !ar_wait);
  ar_active_only :
  assert property (ldu_ar_valid_o |-> (ar_bytes & ~ar_entry_be) == 64'd0);
  burst_last_left :
  assert property (burst_busy |-> burst_last == (burst_left == 64'd0));
  ar_in_line :
  assert property (ldu_ar_valid_o |->
      {1'b0, ldu_ar_addr_o[5:0]} + ({5'd0, ldu_ar_len_o} + 7'd1) * (7'd1 << ldu_ar_size_o) <= 7'd64);

  // Requests
  req_same_pitch :
  assert property (req_fire && req_mid_q |-> adr_req_pitch_i == req_pitch_q);
  req_rev_linear :
  assert property (req_fire && adr_req_rev_i |-> adr_req_pitch_i == 3'd0);
  req_rev_one_beat :
  assert property (req_fire && adr_req_rev_i |-> $onehot0(
      {|adr_req_be_i[63:48], |adr_req_be_i[47:32], |adr_req_be_i[31:16], |adr_req_be_i[15:0]}
  ));

  // Assembly order
  linear_in_order :
  assert property (linear_own |-> win_eg >= {2'd0, wb_cur});
  row_in_order :
  assert property (row_own |-> {1'b0, win_row} >= wb_cur);

  // Row image
  row_merge_idle :
  assert property (row_merge |-> !row_flush);
  row_one_row :
  assert property (row_merge && row_slice == 3'd7 |-> row_hi == 16'd0);

  // Writes
  wr_once :
  assert property (ldu_wr_req_o && ldu_wr_gnt_i |-> !written_q[ldu_dst_upd_id_o][wr_off[3:0]]);
  wr_in_body :
  assert property (ldu_wr_req_o && ldu_wr_gnt_i |-> wr_off[4] == 1'b0 && body_q[ldu_dst_upd_id_o][wr_off[3:0]]);
  wr_all_body :
  assert property (ldu_done_valid_o |-> written_q[ldu_done_id_o] == body_q[ldu_done_id_o]);

endmodule

bind kdy_ldu kdy_ldu_sva u_ldu_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .seq_ldu_valid_i   (seq_ldu_valid_i),
    .ldu_room_o        (ldu_room_o),
    .ldu_ar_valid_o    (ldu_ar_valid_o),
    .axi_ar_ready_i    (axi_ar_ready_i),
    .ldu_ar_addr_o     (ldu_ar_addr_o),
    .ldu_ar_size_o     (ldu_ar_size_o),
    .ldu_ar_len_o      (ldu_ar_len_o),
    .ldu_ar_prot_o     (ldu_ar_prot_o),
    .ldu_chk_valid_o   (ldu_chk_valid_o),
    .ldu_chk_write_o   (ldu_chk_write_o),
    .ldu_chk_id_o      (ldu_chk_id_o),
    .ldu_chk_eg_o      (ldu_chk_eg_o),
    .ldu_wr_req_o      (ldu_wr_req_o),
    .ldu_wr_eg_o       (ldu_wr_eg_o),
    .ldu_wr_gnt_i      (ldu_wr_gnt_i),
    .ldu_chk_ok_i      (ldu_chk_ok_i),
    .ldu_wr_data_o     (ldu_wr_data_o),
    .ldu_wr_be_o       (ldu_wr_be_o),
    .ldu_dst_upd_id_o  (ldu_dst_upd_id_o),
    .ldu_dst_upd_prog_o(ldu_dst_upd_prog_o),
    .ldu_done_valid_o  (ldu_done_valid_o),
    .ldu_done_id_o     (ldu_done_id_o),
    .seq_iss_id_i      (seq_iss_id_i),
    .req_alloc         (req_alloc),
    .lrq_count         (lrq_count_q),
    .lrq_free          (lrq_free_now),
    .lrq_free_idx      (rd_idx),
    .lrq_head          (lrq_head_q),
    .ar_wait           (lrq_st_wait_q[u_burst.ar_idx_q] | lrq_ld_wait_q[u_burst.ar_idx_q]),
    .ar_entry_be       (lrq_be_q[u_burst.ar_idx_q]),
    .burst_busy        (u_burst.gen_busy_q),
    .burst_last        (u_burst.burst_last),
    .burst_left        (u_burst.gen_rem_q & ~u_burst.burst_mask),
    .bq_push           (u_burst.ar_fire),
    .bq_pop            (u_burst.rd_fire & axi_rd_last_i),
    .win_push          (u_burst.rd_fire),
    .win_pop           (wb_take),
    .win_count         (u_burst.win_count_q),
    .iss_fire          (iss_fire),
    .iss_first         (iss_start_byte[8:4]),
    .iss_end           (iss_end_byte[8:4]),
    .iss_base          (dsp_iss_bus_i[KDY_ISS_DST_BASE+:6]),
    .iss_seg           (iss_seg),
    .iss_nf            (iss_nf),
    .iss_fshift        (iss_fshift[1:0]),
    .req_fire          (req_fire),
    .adr_req_be_i      (adr_req_be_i),
    .adr_req_pitch_i   (adr_req_pitch_i),
    .adr_req_rev_i     (adr_req_rev_i),
    .adr_req_last_i    (adr_req_last_i),
    .row_own           (row_head & win_own),
    .linear_own        (~row_head & win_own),
    .win_eg            (win_eg),
    .win_row           (win_row),
    .wb_cur            (wb_cur_q),
    .row_merge         (row_merge),
    .row_flush         (row_flush_q),
    .row_slice         (win_eg[2:0]),
    .row_hi            (win_hi),
    .wq_count          (wq_count_q),
    .wr_fire           (wr_fire),
    .wb_push           (wb_push),
    .push_eg           (wq_push_eg),
    .push_id           (iq_id_q[head]),
    .pred_valid        (pred_valid_q),
    .pred_eg           (pred_eg_q),
    .pred_id           (pred_id_q),
    .req_one           (req_one),
    .req_eew           (iq_eew_q[iq_req_q]),
    .burst_emit        (u_burst.gen_emit),
    .burst_single      (u_burst.gen_single_q)
);
