// Registered check answers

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
