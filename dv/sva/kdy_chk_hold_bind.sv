// Registered check answers

// Integer pipe write (check port 4)
bind kdy_vpu kdy_chk_hold_sva u_alu_wr_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (alu_wr_req),
    .use_id_i        (u_alu.u_wb.w_id_q),
    .use_eg_i        (alu_wr_eg),
    .use_write_i     (1'b1),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);

// Load unit write (check port 5)
bind kdy_vpu kdy_chk_hold_sva u_ldu_wr_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (ldu_wr_req),
    .use_id_i        (u_ldu.wr_id_q),
    .use_eg_i        (ldu_wr_eg),
    .use_write_i     (1'b1),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);

// Store unit data read (check port 6)
bind kdy_vpu kdy_chk_hold_sva u_stu_rd_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (stu_rd_req),
    .use_id_i        (u_stu.gat_id_q),
    .use_eg_i        (stu_rd_eg),
    .use_write_i     (1'b0),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);

// Address check v0 low and high EG (check ports 7 and 8)
bind kdy_vpu kdy_chk_hold_sva u_adr_v0_low_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (u_adr.v0_ready && u_adr.masked_q && u_adr.state_q != 2'd0),
    .use_id_i        (u_adr.id_q),
    .use_eg_i        (6'd0),
    .use_write_i     (1'b0),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);

bind kdy_vpu kdy_chk_hold_sva u_adr_v0_high_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (u_adr.v0_ready && u_adr.masked_q && u_adr.state_q != 2'd0),
    .use_id_i        (u_adr.id_q),
    .use_eg_i        (6'd1),
    .use_write_i     (1'b0),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);

// Address check index EG (check port 9)
bind kdy_vpu kdy_chk_hold_sva u_adr_idx_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (u_adr.adr_rd_req_o),
    .use_id_i        (u_adr.id_q),
    .use_eg_i        (u_adr.adr_rd_eg_o),
    .use_write_i     (1'b0),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);

// FP pipe write (check port 14)
bind kdy_vpu kdy_chk_hold_sva u_fpu_wr_hold_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .use_valid_i     (fpu_wr_req),
    .use_id_i        (u_fpu.u_exec.u_wb.w_id_q),
    .use_eg_i        (fpu_wr_eg),
    .use_write_i     (1'b1),
    .entry_live_i    (u_seq.entry_live),
    .entry_wrap_i    (u_seq.entry_wrap),
    .entry_dst_next_i(u_seq.entry_dst_next),
    .entry_dst_end_i (u_seq.entry_dst_end),
    .entry_dst_rows_i(u_seq.entry_dst_rows),
    .entry_dst_row_i (u_seq.entry_dst_row),
    .entry_src_next_i(u_seq.entry_src_next),
    .entry_src_end_i (u_seq.entry_src_end)
);
