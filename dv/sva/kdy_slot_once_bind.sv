// Pipe queue slots

// Integer pipe, stepped from the first micro-op to the last
bind kdy_alu kdy_slot_once_sva u_alu_slot_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_valid_i(seq_alu_valid_i),
    .fill_slot_i (u_queue.pq_tail_q),
    .slot_valid_i(u_queue.pq_valid_q),
    .exec_slot_i (u_queue.x_slot_q),
    .start_i     (x_go),
    .end_i       (x_go & x_last)
);

// FP pipe, stepped the same way
bind kdy_fpu kdy_slot_once_sva u_fpu_slot_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_valid_i(seq_fpu_valid_i),
    .fill_slot_i (pq_tail_q),
    .slot_valid_i(pq_valid_q),
    .exec_slot_i (x_slot_q),
    .start_i     (x_go),
    .end_i       (x_go & x_last)
);

// Permute pipe, entered once by the execute stage
bind kdy_prm kdy_slot_once_sva u_prm_slot_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_valid_i(seq_prm_valid_i),
    .fill_slot_i (u_opq.pq_tail_q),
    .slot_valid_i(pq_valid),
    .exec_slot_i (x_slot),
    .start_i     (u_exec.x_load),
    .end_i       (u_exec.x_load)
);
