// Integer pipe checker

module kdy_alu_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_alu_valid,
    input logic         alu_room,
    input logic [  1:0] pq_valid,
    input logic [  4:0] chk_valid,
    input logic [  4:0] chk_ok,
    input logic [  2:0] rd_req,
    input logic         wr_req,
    input logic [  5:0] wr_eg,
    input logic [127:0] wr_data,
    input logic [ 15:0] wr_be,
    input logic         wr_gnt,
    input logic         w_last,
    input logic [  4:0] w_prog,
    input logic [  3:0] head_first,
    input logic [  3:0] head_last,
    input logic [  3:0] head_id,
    input logic         head_mask_dst,
    input logic         dst_upd_valid,
    input logic [  3:0] dst_upd_id,
    input logic         done_valid,
    input logic [  3:0] done_id,
    input logic [  3:0] src_upd_valid,
    input logic [  3:0] src_upd_id,
    input logic [  2:0] opq_pop,
    input logic [  2:0] opq_head_valid,
    input logic [  1:0] opq_count_a,
    input logic [  1:0] opq_count_b,
    input logic         opq_count_c
);

  wire w_fire = wr_req && wr_gnt;

  // Operand queues neither overflow nor underflow
  a_opq_a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[0] |-> opq_count_a < 2'd3);
  a_opq_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[1] |-> opq_count_b < 2'd3);
  a_opq_c_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[2] |-> !opq_count_c);
  a_opq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (opq_pop & ~opq_head_valid) == 3'b000);

  // Pipe queue neither overflows nor underflows
  a_enq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_alu_valid |-> alu_room);
  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> |pq_valid);
  a_done_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> done_id == head_id);

  // Reads and writes only after the scoreboard allows them
  for (genvar p = 0; p < 3; p++) begin : g_rd
    a_rd_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[p] |-> chk_valid[p] && chk_ok[p]);
  end
  a_v0_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_valid[3] && !chk_ok[3] |=> chk_valid[3]);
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

  // Require one unbroken run of body bytes on every mask write
  wire [16:0] mask_be_fill = {1'b0, wr_be | (wr_be - 16'd1)};

  a_mask_be_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req && head_mask_dst |-> wr_be != '0);
  a_mask_be_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req && head_mask_dst |-> (mask_be_fill & (mask_be_fill + 17'd1)) == '0);

  // Progress, done and source updates never share a cycle for one entry
  a_upd_or_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dst_upd_valid && done_valid));
  a_src_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid && (|src_upd_valid) |-> src_upd_id != done_id);
  a_upd_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_upd_valid |-> dst_upd_id == head_id);

  // Each body EG of the head instruction is written once, in order
  logic       started_q;
  logic [4:0] next_prog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      next_prog_q <= '0;
    end else if (w_fire) begin
      started_q   <= !w_last;
      next_prog_q <= w_prog + 5'd1;
    end
  end

  a_first_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_fire && !started_q |-> w_prog == {1'b0, head_first} + 5'd1);
  a_next_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_fire && started_q |-> w_prog == next_prog_q);
  a_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_fire && w_last |-> w_prog == {1'b0, head_last} + 5'd1);

endmodule


bind kdy_alu kdy_alu_sva u_alu_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_alu_valid(seq_alu_valid_i),
    .alu_room(alu_room_o),
    .pq_valid(pq_valid_q),
    .chk_valid(alu_chk_valid_o),
    .chk_ok(alu_chk_ok_i),
    .rd_req(alu_rd_req_o),
    .wr_req(alu_wr_req_o),
    .wr_eg(alu_wr_eg_o),
    .wr_data(alu_wr_data_o),
    .wr_be(alu_wr_be_o),
    .wr_gnt(alu_wr_gnt_i),
    .w_last(w_last_q),
    .w_prog(w_prog_q),
    .head_first(pq_need_c_q[pq_head_q] ? {3'd0, pq_mfirst_q[pq_head_q]} : pq_first_q[pq_head_q]),
    .head_last(pq_need_c_q[pq_head_q] ? {3'd0, pq_mlast_q[pq_head_q]} : pq_last_q[pq_head_q]),
    .head_id(pq_id_q[pq_head_q]),
    .head_mask_dst(pq_need_c_q[pq_head_q]),
    .dst_upd_valid(alu_dst_upd_valid_o),
    .dst_upd_id(alu_dst_upd_id_o),
    .done_valid(alu_done_valid_o),
    .done_id(alu_done_id_o),
    .src_upd_valid(alu_src_upd_valid_o),
    .src_upd_id(alu_src_upd_id_o),
    .opq_pop({c_pop, b_pop, a_pop}),
    .opq_head_valid({c_head_valid, b_head_valid, a_head_valid}),
    .opq_count_a(u_fetch_a.count_q),
    .opq_count_b(u_fetch_b.count_q),
    .opq_count_c(u_fetch_c.count_q)
);
