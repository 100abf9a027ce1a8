// Load unit proof properties

module kdy_ldu_props (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        seq_ldu_valid_i,
    input logic        ldu_room_o,
    input logic [11:0] iss_start_byte,
    input logic [11:0] iss_end_byte,
    input logic        adr_req_valid_i,
    input logic        adr_req_store_i,
    input logic        ldu_req_ready_o,
    input logic [63:0] adr_req_be_i,
    input logic [10:0] adr_req_dst_off_i,
    input logic [ 2:0] adr_req_pitch_i,
    input logic        adr_req_rev_i,
    input logic        adr_req_last_i,
    input logic [ 4:0] req_first,
    input logic [ 4:0] req_end,
    input logic [ 1:0] req_eew,
    input logic        ldu_ar_valid_o,
    input logic        axi_ar_ready_i,
    input logic [ 1:0] ldu_ar_len_o,
    input logic        axi_rd_valid_i,
    input logic        axi_rd_last_i,
    input logic        ldu_rd_ready_o,
    input logic        ldu_chk_valid_o,
    input logic [ 3:0] ldu_chk_id_o,
    input logic [ 5:0] ldu_chk_eg_o,
    input logic        ldu_chk_ok_i,
    input logic        ldu_wr_req_o,
    input logic        ldu_wr_gnt_i,
    input logic [ 5:0] ldu_wr_eg_o,
    input logic [ 3:0] ldu_dst_upd_id_o,
    input logic [ 3:0] iq_valid,
    input logic [ 3:0] iq_last,
    input logic [ 3:0] iq_row,
    input logic [ 1:0] iq_head,
    input logic [ 1:0] iq_tail,
    input logic [ 1:0] iq_req,
    input logic        wb_started,
    input logic        row_flush,
    input logic        row_start,
    input logic        wb_finish,
    input logic        wb_push,
    input logic        push_head,
    input logic        push_expected,
    input logic [ 5:0] push_eg,
    input logic [ 5:0] push_now_eg,
    input logic [ 3:0] push_id,
    input logic        pred_valid,
    input logic [ 5:0] pred_eg,
    input logic [ 3:0] pred_id,
    input logic        wr_ok,
    input logic        wr_valid,
    input logic        wr_fire,
    input logic [ 1:0] wq_count,
    input logic        wq_head,
    input logic        wq_tail
);

  // Start the proof in reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // Issue only into a free slot, and only with a body of one to 16 EGs
  m_issue_room :
  assume property (@(posedge clk_i) !rst_ni || !seq_ldu_valid_i || ldu_room_o);

  m_issue_body :
  assume property (@(posedge clk_i) !rst_ni || !seq_ldu_valid_i ||
      (iss_start_byte <= iss_end_byte && iss_end_byte < 12'd256));

  // Find the lowest and highest destination position of a request. Positions
  // wrap at 2048, so bytes that wrap hold the lowest positions.
  logic [63:0] req_image;
  logic [ 3:0] rev_flip;
  logic [ 6:0] wrap_from;
  logic [63:0] wrap_mask;
  logic [63:0] wrap_set;
  logic [63:0] flat_set;
  logic [ 5:0] low_byte;
  logic [ 5:0] high_byte;
  logic [10:0] req_low;
  logic [10:0] req_high;
  logic        req_any;
  logic        req_in_body;

  always_comb begin
    case (req_eew)
      2'd0: rev_flip = 4'd15;
      2'd1: rev_flip = 4'd14;
      2'd2: rev_flip = 4'd12;
      default: rev_flip = 4'd8;
    endcase
    for (int x = 0; x < 64; x++) begin
      req_image[x] = adr_req_rev_i ? adr_req_be_i[6'(x)^{2'd0, rev_flip}] : adr_req_be_i[x];
    end
  end

  assign wrap_from = 7'd64 - {1'b0, adr_req_dst_off_i[5:0]};
  assign wrap_mask = (&adr_req_dst_off_i[10:6]) ? ~64'd0 << wrap_from : 64'd0;
  assign wrap_set  = req_image & wrap_mask;
  assign flat_set  = req_image & ~wrap_mask;

  always_comb begin
    low_byte  = 6'd0;
    high_byte = 6'd0;
    for (int x = 63; x >= 0; x--) begin
      if ((|wrap_set) ? wrap_set[x] : flat_set[x]) low_byte = 6'(x);
    end
    for (int x = 0; x < 64; x++) begin
      if ((|flat_set) ? flat_set[x] : wrap_set[x]) high_byte = 6'(x);
    end
  end

  assign req_low = adr_req_dst_off_i + {5'd0, low_byte};
  assign req_high = adr_req_dst_off_i + {5'd0, high_byte};
  assign req_any = |adr_req_be_i;

  // Compare the EG of a linear layout, or the row of a pitched one, with the body
  always_comb begin
    if (adr_req_pitch_i == 3'd0) begin
      req_in_body = req_low[10:4] >= {2'd0, req_first} && req_high[10:4] <= {2'd0, req_end};
    end else begin
      req_in_body = {1'b0, req_low[10:7]} >= req_first && {1'b0, req_high[10:7]} <= req_end;
    end
  end

  // Track the requests of the instruction at the address check
  logic        req_fire;
  logic        req_mid_q;
  logic [ 2:0] req_pitch_q;
  logic        req_seen_q;
  logic [10:0] req_top_q;

  assign req_fire = adr_req_valid_i && !adr_req_store_i && ldu_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_mid_q   <= 1'b0;
      req_pitch_q <= 3'd0;
      req_seen_q  <= 1'b0;
      req_top_q   <= 11'd0;
    end else if (req_fire) begin
      req_mid_q   <= !adr_req_last_i;
      req_pitch_q <= adr_req_pitch_i;
      if (adr_req_last_i) begin
        req_seen_q <= 1'b0;
      end else if (req_any) begin
        req_seen_q <= 1'b1;
        req_top_q  <= req_high;
      end
    end
  end

  // Keep one pitch for every request of an instruction
  m_req_same_pitch :
  assume property (@(posedge clk_i) !rst_ni || !req_fire || !req_mid_q ||
      adr_req_pitch_i == req_pitch_q);

  // Place every active byte in the body, above every byte placed before
  m_req_in_body :
  assume property (@(posedge clk_i) !rst_ni || !req_fire || !req_any || req_in_body);

  // Keep a reversed request linear and inside one 16-byte beat
  logic [3:0] req_beats;

  assign req_beats = {|adr_req_be_i[63:48], |adr_req_be_i[47:32], |adr_req_be_i[31:16],
                      |adr_req_be_i[15:0]};

  m_req_reversed :
  assume property (@(posedge clk_i) !rst_ni || !req_fire || !adr_req_rev_i ||
      (adr_req_pitch_i == 3'd0 && (req_beats & (req_beats - 4'd1)) == 4'd0));

  m_req_ascending :
  assume property (@(posedge clk_i) !rst_ni || !req_fire || !req_any || !req_seen_q ||
      req_low > req_top_q);

  // Track the bursts open between the load unit and the AXI master
  logic [31:0] open_len_q;
  logic [ 3:0] open_wr_q;
  logic [ 3:0] open_rd_q;
  logic [ 4:0] open_count_q;
  logic [ 1:0] open_beat_q;
  logic        ar_fire;
  logic        rd_fire;

  assign ar_fire = ldu_ar_valid_o && axi_ar_ready_i;
  assign rd_fire = axi_rd_valid_i && ldu_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_wr_q    <= 4'd0;
      open_rd_q    <= 4'd0;
      open_count_q <= 5'd0;
      open_beat_q  <= 2'd0;
    end else begin
      if (ar_fire) open_wr_q <= open_wr_q + 4'd1;
      if (rd_fire && axi_rd_last_i) open_rd_q <= open_rd_q + 4'd1;
      if (rd_fire) open_beat_q <= axi_rd_last_i ? 2'd0 : open_beat_q + 2'd1;
      open_count_q <= open_count_q + 5'(ar_fire) - 5'(rd_fire && axi_rd_last_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) open_len_q[open_wr_q*2+:2] <= ldu_ar_len_o;
  end

  // Accept a burst only while fewer than 16 are open
  m_ar_room :
  assume property (@(posedge clk_i) !rst_ni || !axi_ar_ready_i || open_count_q != 5'd16);

  // Release only owed transfers, with last on the final one of each burst
  m_rd_owed :
  assume property (@(posedge clk_i) !rst_ni || !axi_rd_valid_i || open_count_q != 5'd0);

  m_rd_last :
  assume property (@(posedge clk_i) !rst_ni || !axi_rd_valid_i ||
      axi_rd_last_i == (open_beat_q == open_len_q[open_rd_q*2+:2]));

  // Sample the cycle before for the write check
  logic       past_live_q;
  logic       past_wait_q;
  logic       past_ask_q;
  logic [3:0] past_id_q;
  logic [5:0] past_eg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) past_live_q <= 1'b0;
    else past_live_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    past_wait_q <= ldu_wr_req_o && !ldu_wr_gnt_i;
    past_ask_q  <= ldu_chk_valid_o && ldu_chk_ok_i;
    past_id_q   <= ldu_chk_id_o;
    past_eg_q   <= ldu_chk_eg_o;
  end

  // Check the write queue count and pointers
  a_wq_pointers :
  assert property (@(posedge clk_i) !rst_ni ||
      (wq_count != 2'd3 && wq_tail == (wq_head ^ wq_count[0]) && (!wr_ok || wr_valid)));

  // Check that a write starts on the answer asked for its own ID and EG
  a_wr_answer_own :
  assert property (@(posedge clk_i) !rst_ni || !past_live_q || !ldu_wr_req_o || past_wait_q ||
      (past_ask_q && past_id_q == ldu_dst_upd_id_o && past_eg_q == ldu_wr_eg_o));

`ifdef LDU_PRED
  // Count the queued instructions and those with their last request
  logic [2:0] iq_count;
  logic [2:0] iq_done;
  logic       head_asked;
  logic       iq_shape;

  always_comb begin
    iq_count = 3'd0;
    iq_done  = 3'd0;
    for (int s = 0; s < 4; s++) begin
      iq_count = iq_count + 3'(iq_valid[s]);
      iq_done  = iq_done + 3'(iq_valid[s] & iq_last[s]);
    end
    iq_shape = iq_tail == iq_head + 2'(iq_count) && iq_req == iq_head + 2'(iq_done) &&
               (!req_mid_q || iq_done < iq_count);
    for (int s = 0; s < 4; s++) begin
      logic [1:0] rank;
      rank = 2'(s) - iq_head;
      if (iq_valid[s] != (3'(rank) < iq_count)) iq_shape = 1'b0;
      if (iq_valid[s] && iq_last[s] != (3'(rank) < iq_done)) iq_shape = 1'b0;
    end
  end

  // Note whether the head instruction has had a request
  assign head_asked = iq_last[iq_head] || (req_mid_q && iq_req == iq_head);

  // Check the queue shape and the write-out state for the induction
  a_iq_shape :
  assert property (@(posedge clk_i) !rst_ni ||
      (iq_shape && (!wb_started || iq_valid[iq_head])));

  a_req_row :
  assert property (@(posedge clk_i) !rst_ni || !req_mid_q ||
      iq_row[iq_req] == (req_pitch_q != 3'd0));

  a_row_flush :
  assert property (@(posedge clk_i) !rst_ni || !row_flush ||
      (iq_row[iq_head] && wb_started && head_asked));

  a_pred_state :
  assert property (@(posedge clk_i) !rst_ni || !pred_valid ||
      (wb_started && pred_id == push_id && pred_eg == push_now_eg));

  // Start a row write-out only after the first request of its instruction, and
  // end a write-out only after the last one. The cond task assumes these two,
  // because they rest on the read side returning only data of the current
  // instruction inside its body, which no invariant here covers.
`ifdef LDU_LEMMAS_ASSUMED
  m_row_start_asked :
  assume property (@(posedge clk_i) !rst_ni || !row_start || head_asked);

  m_finish_last :
  assume property (@(posedge clk_i) !rst_ni || !wb_finish || iq_last[iq_head]);
`else
  a_row_start_asked :
  assert property (@(posedge clk_i) !rst_ni || !row_start || head_asked);

  a_finish_last :
  assert property (@(posedge clk_i) !rst_ni || !wb_finish || iq_last[iq_head]);
`endif

  // Shadow the answer register with the planted fault
  logic fault_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_ok_q <= 1'b0;
    else if (push_head) fault_ok_q <= pred_valid && ldu_chk_ok_i;
    else if (wr_fire) fault_ok_q <= (wq_count == 2'd2) && ldu_chk_ok_i;
    else if (!wr_ok) fault_ok_q <= wr_valid && ldu_chk_ok_i;
  end

  // Check that a valid prediction names the instruction and EG of the push
  a_pred_right :
  assert property (@(posedge clk_i) !rst_ni || !(wb_push && pred_valid) ||
      (push_id == pred_id && push_eg == pred_eg));

  // Check the planted fault against the design on every push to the head
  a_fault_branch :
  assert property (@(posedge clk_i) !rst_ni || !push_head || push_expected == pred_valid);

  a_fault_same :
  assert property (@(posedge clk_i) !rst_ni || fault_ok_q == wr_ok);

`ifdef LDU_COVER
  // Reach a push in each write-out mode, with and without a prediction
  c_push_linear :
  cover property (@(posedge clk_i) rst_ni && push_head && pred_valid && !row_flush && ldu_chk_ok_i);

  c_push_row :
  cover property (@(posedge clk_i) rst_ni && wb_push && pred_valid && row_flush && !row_start);

  c_push_cold :
  cover property (@(posedge clk_i) rst_ni && push_head && !pred_valid);

  c_write_start :
  cover property (@(posedge clk_i) rst_ni && past_live_q && ldu_wr_req_o && !past_wait_q);

  c_switch :
  cover property (@(posedge clk_i) rst_ni && wb_finish && pred_valid && wb_push && iq_count == 3'd2);
`endif
`endif

endmodule

bind kdy_ldu kdy_ldu_props u_ldu_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .seq_ldu_valid_i  (seq_ldu_valid_i),
    .ldu_room_o       (ldu_room_o),
    .iss_start_byte   (iss_start_byte),
    .iss_end_byte     (iss_end_byte),
    .adr_req_valid_i  (adr_req_valid_i),
    .adr_req_store_i  (adr_req_store_i),
    .ldu_req_ready_o  (ldu_req_ready_o),
    .adr_req_be_i     (adr_req_be_i),
    .adr_req_dst_off_i(adr_req_dst_off_i),
    .adr_req_pitch_i  (adr_req_pitch_i),
    .adr_req_rev_i    (adr_req_rev_i),
    .adr_req_last_i   (adr_req_last_i),
    .req_first        (iq_first_q[iq_req_q]),
    .req_end          (iq_end_q[iq_req_q]),
    .req_eew          (iq_eew_q[iq_req_q]),
    .ldu_ar_valid_o   (ldu_ar_valid_o),
    .axi_ar_ready_i   (axi_ar_ready_i),
    .ldu_ar_len_o     (ldu_ar_len_o),
    .axi_rd_valid_i   (axi_rd_valid_i),
    .axi_rd_last_i    (axi_rd_last_i),
    .ldu_rd_ready_o   (ldu_rd_ready_o),
    .ldu_chk_valid_o  (ldu_chk_valid_o),
    .ldu_chk_id_o     (ldu_chk_id_o),
    .ldu_chk_eg_o     (ldu_chk_eg_o),
    .ldu_chk_ok_i     (ldu_chk_ok_i),
    .ldu_wr_req_o     (ldu_wr_req_o),
    .ldu_wr_gnt_i     (ldu_wr_gnt_i),
    .ldu_wr_eg_o      (ldu_wr_eg_o),
    .ldu_dst_upd_id_o (ldu_dst_upd_id_o),
    .iq_valid         (iq_valid_q),
    .iq_last          (iq_last_q),
    .iq_row           (iq_row_q),
    .iq_head          (iq_head_q),
    .iq_tail          (iq_tail_q),
    .iq_req           (iq_req_q),
    .wb_started       (wb_started_q),
    .row_flush        (row_flush_q),
    .row_start        (row_start),
    .wb_finish        (wb_finish),
    .wb_push          (wb_push),
    .push_head        (wq_push_head),
    .push_expected    (push_expected),
    .push_eg          (wq_push_eg),
    .push_now_eg      (push_now_eg),
    .push_id          (iq_id_q[head]),
    .pred_valid       (pred_valid_q),
    .pred_eg          (pred_eg_q),
    .pred_id          (pred_id_q),
    .wr_ok            (wr_ok_q),
    .wr_valid         (wr_valid),
    .wr_fire          (wr_fire),
    .wq_count         (wq_count_q),
    .wq_head          (wq_head_q),
    .wq_tail          (wq_tail_q)
);
