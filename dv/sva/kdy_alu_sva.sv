// Integer pipe checker

module kdy_alu_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         seq_alu_valid,
    input logic         alu_room,
    input logic [  1:0] pq_valid,
    input logic [  4:0] chk_valid,
    input logic [ 19:0] chk_id,
    input logic [ 29:0] chk_eg,
    input logic [  4:0] chk_ok,
    input logic [  2:0] rd_req,
    input logic         wr_req,
    input logic         w_valid,
    input logic [  3:0] w_id,
    input logic         w_load,
    input logic [  3:0] y_id,
    input logic [  5:0] y_eg,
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
    input logic [  2:0] opq_count_c,
    input logic         x_live,
    input logic         x_first,
    input logic [  3:0] x_idx,
    input logic [  1:0] x_sew,
    input logic [  7:0] x_elem,
    input logic [ 15:0] x_v0_row,
    input logic [  2:0] x_part,
    input logic [  2:0] x_a_part,
    input logic         x_b_half,
    input logic         x_b_part,
    input logic         x_b_widen,
    input logic         x_mul,
    input logic         x_wmul,
    input logic [  1:0] x_src_sew,
    input logic [  3:0] x_slot_first,
    input logic [  5:0] x_dst_eg,
    input logic [  5:0] x_dst_base,
    input logic [  3:0] x_dst_idx,
    input logic [ 55:0] x_ctl,
    input logic [ 55:0] x_slot_ctl,
    input logic         x_push,
    input logic         r_load,
    input logic         r_valid,
    input logic         r_move,
    input logic         y_push,
    input logic         y_write,
    input logic         y_narrow,
    input logic         y_half,
    input logic         x_narrow,
    input logic [  7:0] hold_be,
    input logic         mul_valid,
    input logic         mul_tag_valid,
    input logic         mul_busy,
    input logic         mul_move,
    input logic         div_load,
    input logic         div_ready,
    input logic         div_busy,
    input logic         div_valid,
    input logic         div_move,
    input logic [127:0] div_data,
    input logic         aes_load,
    input logic         aes_hold,
    input logic         aes_busy,
    input logic         aes_valid,
    input logic         aes_move,
    input logic         x_aes,
    input logic         x_keep_a,
    input logic         x_last,
    input logic [  1:0] slot_keep_a,
    input logic [  2:0] fetch_prog_valid,
    input logic [  2:0] src_prog_valid,
    input logic [  2:0] fetch_slot,
    input logic [ 35:0] fetch_slot_base,
    input logic [ 11:0] fetch_idx,
    input logic [ 17:0] fetch_eg,
    input logic         x_go,
    input logic         x_need_b,
    input logic [  6:0] x_op,
    input logic [127:0] x_a,
    input logic [127:0] lane_res
);

  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"

  wire w_fire = wr_req && wr_gnt;

  // Operand queues neither overflow nor underflow
  a_opq_a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[0] |-> opq_count_a < 2'd3);
  a_opq_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[1] |-> opq_count_b < 2'd3);
  a_opq_c_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req[2] |-> opq_count_c < 3'd4);
  a_opq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (opq_pop & ~opq_head_valid) == 3'b000);

  // Execute copies match the pipe queue slot they stand for
  a_x_ctl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live |-> x_ctl == x_slot_ctl);
  a_x_first_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   x_live && x_first |-> x_idx == x_slot_first);
  a_x_elem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   x_live |-> x_elem == ({4'd0, x_idx} << (3'd4 - {1'b0, x_sew})));
  a_x_dst_eg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   x_live |-> x_dst_eg == x_dst_base + {2'd0, x_dst_idx});
  a_x_v0_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live |-> x_v0_row == 16'd1 << x_elem[7:4]);

  // The operand selects repeat the part bits of the step counter
  a_x_a_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live |-> x_a_part == x_part);
  a_x_b_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live |-> x_b_part == (x_idx[0] & x_b_half));
  a_x_b_widen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live |-> x_b_widen == (x_b_half & ~x_mul));
  a_x_src_sew :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live |-> x_src_sew == x_sew - {1'b0, x_wmul});

  // Fetch addresses match the slot base plus the walk index
  for (genvar f = 0; f < 3; f++) begin : g_fetch
    a_fetch_eg :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     chk_valid[f] |-> fetch_eg[6*f+:6] ==
                     fetch_slot_base[12*f+6*fetch_slot[f]+:6] + {2'd0, fetch_idx[4*f+:4]});
  end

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

  // Record the triple behind each answer that the write register keeps
  logic       ok_rec_q;
  logic [3:0] ok_id_q;
  logic [5:0] ok_eg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_rec_q <= 1'b0;
      ok_id_q  <= '0;
      ok_eg_q  <= '0;
    end else if (!wr_req || w_fire) begin
      ok_rec_q <= chk_valid[4] && chk_ok[4];
      ok_id_q  <= chk_id[19:16];
      ok_eg_q  <= chk_eg[29:24];
    end
  end

  // A write uses an answer given for its own ID and EG
  a_wr_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req |-> w_valid && ok_rec_q && ok_id_q == w_id && ok_eg_q == wr_eg);

  // The write port shows the result that loads, as it loads
  a_wr_port_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_load |-> chk_valid[4] && chk_id[19:16] == y_id && chk_eg[29:24] == y_eg);

  // A waiting result holds still
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid && !w_fire |=> w_valid && $stable(
      wr_eg
  ) && $stable(
      wr_data
  ) && $stable(
      wr_be
  ));

  // The rounding stage and the direct path never meet at the write register
  a_one_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(x_push && r_move));
  a_direct_wide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_push |-> !x_narrow);
  a_direct_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_push |-> !r_valid);
  a_direct_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_push |-> !mul_busy && !div_busy);
  a_round_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_load |-> !r_valid || r_move);

  // Every product leaves the multiplier with its tag
  a_mul_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid == mul_tag_valid);

  // Only one result path holds micro-ops at a time, and at most one result
  // enters the write register in a cycle
  a_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0({r_valid, mul_busy, div_busy, aes_busy}));
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0({x_push, r_move, mul_move, div_move, aes_move}));

  // The AES path takes a micro-op only while no other path holds one, and
  // no other path takes one while AES holds a result
  a_aes_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_load |-> !r_valid && !mul_busy && !div_busy && !aes_hold);
  a_aes_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_busy |-> !x_push && !r_load && !div_load && !(x_go && x_mul));
  a_aes_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_load == (x_go && x_aes));
  a_aes_no_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live && x_aes |-> !x_need_b);

  // A kept key stays at the head of its queue until the last micro-op, and
  // its read is reported only with done
  a_keep_a_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   x_go && x_keep_a |-> opq_pop[0] == x_last);
  a_keep_a_prog :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_prog_valid[0] && slot_keep_a[fetch_slot[0]] |-> !src_prog_valid[0]);

  // Cover every change of result path at the write register
  logic [2:0] last_path_q;
  logic [2:0] push_path;

  always_comb begin
    push_path = 3'd0;
    if (r_move) push_path = 3'd1;
    if (mul_move) push_path = 3'd2;
    if (div_move) push_path = 3'd3;
    if (aes_move) push_path = 3'd4;
  end

  wire any_push = x_push || r_move || mul_move || div_move || aes_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_path_q <= 3'd0;
    else if (any_push) last_path_q <= push_path;
  end

  for (genvar from = 0; from < 5; from++) begin : g_path_from
    for (genvar to = 0; to < 5; to++) begin : g_path_to
      if (from != to) begin : g_change
        c_path_change :
        cover property (@(posedge clk_i) disable iff (!rst_ni)
                        any_push && last_path_q == 3'(from) && push_path == 3'(to));
      end
    end
  end

  // The divider takes an EG only when idle and holds its result until taken
  a_div_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_load |-> div_ready && !div_busy);
  a_div_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   div_valid && !div_move |=> div_valid && $stable(
      div_data
  ));
  a_div_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_valid |-> div_busy);

  // A narrowing EG is assembled from its low half, then its high half
  a_narrow_low_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   y_push && y_narrow && !y_write |-> !y_half);
  a_narrow_hold_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   y_push && y_narrow && !y_half |-> hold_be == 8'd0);

  // Require one unbroken run of body bytes on every mask write
  wire [16:0] mask_be_fill = {1'b0, wr_be | (wr_be - 16'd1)};

  a_mask_be_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req && head_mask_dst |-> wr_be != '0);
  a_mask_be_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req && head_mask_dst |-> (mask_be_fill & (mask_be_fill + 17'd1)) == '0);

  // Bit counts stay within SEW and give SEW for a zero element. Rotates and
  // reversals move bits without changing how many are set.
  logic count_op;
  logic ones_op;
  logic count_fault;
  logic ones_fault;
  logic zero_fault;

  always_comb begin
    int bits;
    logic [63:0] source;
    logic [63:0] result;
    logic [63:0] mask;

    count_op = (x_op == KDY_ALU_CLZ) || (x_op == KDY_ALU_CTZ) || (x_op == KDY_ALU_CPOP);
    ones_op = (x_op == KDY_ALU_ROL) || (x_op == KDY_ALU_ROR) || (x_op == KDY_ALU_BREV) ||
              (x_op == KDY_ALU_BREV8) || (x_op == KDY_ALU_REV8) || (x_op == KDY_ALU_CPOP);
    count_fault = 1'b0;
    ones_fault = 1'b0;
    zero_fault = 1'b0;
    source = '0;
    result = '0;
    bits = 8 << x_sew;
    mask = (bits == 64) ? '1 : (64'd1 << bits) - 64'd1;
    for (int elem = 0; elem < 16; elem++) begin
      if (elem < (16 >> x_sew)) begin
        source = 64'(x_a >> (elem * bits)) & mask;
        result = 64'(lane_res >> (elem * bits)) & mask;
        if (result > 64'(bits)) count_fault = 1'b1;
        if (source == '0 && x_op != KDY_ALU_CPOP && result != 64'(bits)) zero_fault = 1'b1;
        if (x_op == KDY_ALU_CPOP ? result != 64'($countones(source)) :
            $countones(result) != $countones(source))
          ones_fault = 1'b1;
      end
    end
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_go && count_op |-> !count_fault);
  a_count_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_go && count_op |-> !zero_fault);
  a_bits_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_go && ones_op |-> !ones_fault);

  // The one-operand forms of VXUNARY0 read no vs1
  a_unary_no_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   x_live && (x_op >= KDY_ALU_BREV8) && (x_op <= KDY_ALU_CPOP) |-> !x_need_b);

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
    .pq_valid(u_queue.pq_valid_q),
    .chk_valid(alu_chk_valid_o),
    .chk_id(alu_chk_id_o),
    .chk_eg(alu_chk_eg_o),
    .chk_ok(alu_chk_ok_i),
    .rd_req(alu_rd_req_o),
    .wr_req(alu_wr_req_o),
    .w_valid(u_wb.w_valid_q),
    .w_id(u_wb.w_id_q),
    .w_load(u_wb.w_load),
    .y_id(u_wb.y_id),
    .y_eg(u_wb.y_eg),
    .wr_eg(alu_wr_eg_o),
    .wr_data(alu_wr_data_o),
    .wr_be(alu_wr_be_o),
    .wr_gnt(alu_wr_gnt_i),
    .w_last(w_last),
    .w_prog(w_prog),
    .head_first(u_queue.pq_need_c_q[u_queue.pq_head_q] ? {3'd0, u_queue.pq_mfirst_q[u_queue.pq_head_q]} :
                u_queue.pq_first_q[u_queue.pq_head_q] >> u_queue.pq_mode_q[u_queue.pq_head_q][KDY_ALU_M_NARROW]),
    .head_last(u_queue.pq_need_c_q[u_queue.pq_head_q] ? {3'd0, u_queue.pq_mlast_q[u_queue.pq_head_q]} :
               u_queue.pq_last_q[u_queue.pq_head_q] >> u_queue.pq_mode_q[u_queue.pq_head_q][KDY_ALU_M_NARROW]),
    .head_id(u_queue.pq_id_q[u_queue.pq_head_q]),
    .head_mask_dst(u_queue.pq_need_c_q[u_queue.pq_head_q]),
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
    .opq_count_c(u_fetch_c.count_q),
    .x_live(x_live),
    .x_first(u_queue.x_first_q),
    .x_idx(u_queue.x_idx_q),
    .x_sew(u_queue.x_sew_q),
    .x_elem(u_queue.x_elem_q),
    .x_v0_row(u_queue.x_v0_row_q),
    .x_part(x_part[2:0]),
    .x_a_part(x_a_part),
    .x_b_half(x_b_half),
    .x_b_part(x_b_part),
    .x_b_widen(x_b_widen),
    .x_mul(x_mul),
    .x_wmul(x_mode[KDY_ALU_M_WMUL]),
    .x_src_sew(x_src_sew),
    .x_slot_first(u_queue.pq_first_q[u_queue.x_slot_q]),
    .x_dst_eg(x_dst_eg),
    .x_dst_base(u_queue.x_dst_base_q),
    .x_dst_idx(x_dst_idx),
    .x_ctl({
      u_queue.x_op_q,
      u_queue.x_mode_q,
      u_queue.x_vxrm_q,
      u_queue.x_vv_q,
      u_queue.x_vm_q,
      u_queue.x_sew_q,
      u_queue.x_ext_log_q,
      u_queue.x_dst_base_q,
      u_queue.x_id_q,
      u_queue.x_end_q,
      u_queue.x_first_low_q,
      u_queue.x_last_low_q,
      u_queue.x_need_a_q,
      u_queue.x_need_b_q,
      u_queue.x_need_c_q,
      u_queue.x_need_v0_q
    }),
    .x_slot_ctl({
      u_queue.pq_op_q[u_queue.x_slot_q],
      u_queue.pq_mode_q[u_queue.x_slot_q],
      u_queue.pq_vxrm_q[u_queue.x_slot_q],
      u_queue.pq_vv_q[u_queue.x_slot_q],
      u_queue.pq_vm_q[u_queue.x_slot_q],
      u_queue.pq_sew_q[u_queue.x_slot_q],
      u_queue.pq_ext_log_q[u_queue.x_slot_q],
      u_queue.pq_dst_base_q[u_queue.x_slot_q],
      u_queue.pq_id_q[u_queue.x_slot_q],
      u_queue.pq_last_q[u_queue.x_slot_q],
      u_queue.pq_first_low_q[u_queue.x_slot_q],
      u_queue.pq_last_low_q[u_queue.x_slot_q],
      u_queue.pq_need_a_q[u_queue.x_slot_q],
      u_queue.pq_need_b_q[u_queue.x_slot_q],
      u_queue.pq_need_c_q[u_queue.x_slot_q],
      u_queue.pq_need_v0_q[u_queue.x_slot_q]
    }),
    .x_push(x_push),
    .r_load(x_go & x_fixp),
    .r_valid(u_wb.r_valid_q),
    .r_move(u_wb.r_move),
    .y_push(u_wb.u_push),
    .y_write(u_wb.u_narrow.write_i),
    .y_narrow(u_wb.u_narrow.narrow_i),
    .y_half(u_wb.u_narrow.half_i),
    .x_narrow(x_narrow),
    .hold_be(u_wb.u_narrow.hold_be_q),
    .mul_valid(u_wb.mul_valid),
    .mul_tag_valid(u_wb.mul_tag_valid_q[KDY_MUL_LAT-1]),
    .mul_busy(u_wb.mul_busy_o),
    .mul_move(u_wb.mul_move),
    .div_load(x_go & x_div),
    .div_ready(u_wb.div_ready),
    .div_busy(u_wb.div_busy_q),
    .div_valid(u_wb.div_valid),
    .div_move(u_wb.div_move),
    .div_data(u_wb.div_data),
    .aes_load(x_go & x_aes),
    .aes_hold(u_wb.aes_hold),
    .aes_busy(u_wb.aes_busy),
    .aes_valid(u_wb.aes_valid),
    .aes_move(u_wb.aes_move),
    .x_aes(x_aes),
    .x_keep_a(x_keep_a),
    .x_last(x_last),
    .slot_keep_a(pq_keep_a),
    .fetch_prog_valid(fetch_prog_valid),
    .src_prog_valid(src_prog_valid),
    .fetch_slot({u_fetch_c.slot_q, u_fetch_b.slot_q, u_fetch_a.slot_q}),
    .fetch_slot_base({c_base, b_base, a_base}),
    .fetch_idx({u_fetch_c.idx, u_fetch_b.idx, u_fetch_a.idx}),
    .fetch_eg({u_fetch_c.eg_q, u_fetch_b.eg_q, u_fetch_a.eg_q}),
    .x_go(x_go),
    .x_need_b(x_need_b),
    .x_op(x_op),
    .x_a(x_a),
    .lane_res(lane_res)
);
