// Sequencer and scoreboard checker

module kdy_seq_sva #(
    parameter int IssW  = 1,
    parameter int Ports = 1,
    parameter int Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dsp_iss_valid_i,
    input logic [IssW-1:0] dsp_iss_bus_i,
    input logic [1:0] dsp_iss_rsp_kind_i,
    input logic [63:0] dsp_iss_rsp_data_i,
    input logic [4:0] dsp_iss_rsp_cause_i,
    input logic [7:0] dsp_iss_rsp_vstart_i,
    input logic [$clog2(Depth):0] seq_iss_id_i,
    input logic seq_alu_valid_i,
    input logic seq_ldu_valid_i,
    input logic seq_stu_valid_i,
    input logic seq_fpu_valid_i,
    input logic seq_prm_valid_i,
    input logic seq_adr_valid_i,
    input logic seq_rq_room_i,
    input logic seq_ift_room_i,
    input logic seq_ift_empty_i,
    input logic seq_idle_i,
    input logic rsp_valid_i,
    input logic rsp_ready_i,
    input logic [1:0] rsp_kind_i,
    input logic [63:0] rsp_scalar_i,
    input logic rsp_vxsat_i,
    input logic [4:0] rsp_fflags_i,
    input logic [4:0] rsp_cause_i,
    input logic [63:0] rsp_tval_i,
    input logic [7:0] rsp_vstart_i,
    input logic [Ports-1:0] chk_valid_i,
    input logic [Ports*($clog2(Depth)+1)-1:0] chk_id_i,
    input logic [Ports*6-1:0] chk_eg_i,
    input logic [Ports-1:0] chk_write_i,
    input logic [Ports-1:0] chk_ok_i,
    input logic [$clog2(Depth):0] fpu_age_id_i,
    input logic fpu_age_ok_i,
    input logic [$clog2(Depth):0] prm_age_id_i,
    input logic prm_age_ok_i,
    input logic alu_dst_upd_valid_i,
    input logic [$clog2(Depth):0] alu_dst_upd_id_i,
    input logic [4:0] alu_dst_upd_prog_i,
    input logic ldu_dst_upd_valid_i,
    input logic [$clog2(Depth):0] ldu_dst_upd_id_i,
    input logic [4:0] ldu_dst_upd_prog_i,
    input logic fpu_dst_upd_valid_i,
    input logic [$clog2(Depth):0] fpu_dst_upd_id_i,
    input logic [4:0] fpu_dst_upd_prog_i,
    input logic prm_dst_upd_valid_i,
    input logic [$clog2(Depth):0] prm_dst_upd_id_i,
    input logic [4:0] prm_dst_upd_prog_i,
    input logic [3:0] alu_src_upd_valid_i,
    input logic [$clog2(Depth):0] alu_src_upd_id_i,
    input logic [19:0] alu_src_upd_prog_i,
    input logic stu_src_upd_valid_i,
    input logic [$clog2(Depth):0] stu_src_upd_id_i,
    input logic [4:0] stu_src_upd_prog_i,
    input logic [3:0] adr_src_upd_valid_i,
    input logic [$clog2(Depth):0] adr_src_upd_id_i,
    input logic [19:0] adr_src_upd_prog_i,
    input logic [3:0] fpu_src_upd_valid_i,
    input logic [$clog2(Depth):0] fpu_src_upd_id_i,
    input logic [19:0] fpu_src_upd_prog_i,
    input logic [3:0] prm_src_upd_valid_i,
    input logic [$clog2(Depth):0] prm_src_upd_id_i,
    input logic [19:0] prm_src_upd_prog_i,
    input logic alu_done_valid_i,
    input logic [$clog2(Depth):0] alu_done_id_i,
    input logic alu_done_vxsat_i,
    input logic ldu_done_valid_i,
    input logic [$clog2(Depth):0] ldu_done_id_i,
    input logic stu_done_valid_i,
    input logic [$clog2(Depth):0] stu_done_id_i,
    input logic fpu_done_valid_i,
    input logic [$clog2(Depth):0] fpu_done_id_i,
    input logic [4:0] fpu_done_fflags_i,
    input logic prm_done_valid_i,
    input logic [$clog2(Depth):0] prm_done_id_i,
    input logic [4:0] prm_done_fflags_i,
    input logic [63:0] prm_done_scalar_i,
    input logic adr_xlt_done_i,
    input logic [$clog2(Depth):0] adr_xlt_id_i,
    input logic adr_xlt_trap_i,
    input logic [4:0] adr_xlt_cause_i,
    input logic [63:0] adr_xlt_tval_i,
    input logic [7:0] adr_xlt_elem_i
);

  // The checker uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int IdxW = $clog2(Depth);
  localparam int IdW = IdxW + 1;
  localparam int RqDepth = KDY_RQ_DEPTH;
  localparam int Groups = 4;

  // Decode the issue
  logic [2:0] iss_pipe;
  logic       iss_vector;
  logic       iss_mem;
  logic       iss_late;
  logic       iss_fp_red;

  assign iss_pipe   = dsp_iss_bus_i[KDY_ISS_PIPE+:KDY_ISS_PIPE_W];
  assign iss_vector = iss_pipe != KDY_PIPE_NONE;
  assign iss_mem    = (iss_pipe == KDY_PIPE_LDU) || (iss_pipe == KDY_PIPE_STU);
  assign iss_late   = dsp_iss_bus_i[KDY_ISS_RSP_LATE] && !iss_mem;
  assign iss_fp_red = iss_pipe == KDY_PIPE_PRM && dsp_iss_bus_i[KDY_ISS_FP_RED];

  // Shadow in-flight table
  logic        ift_valid   [  Depth];
  logic        ift_done    [  Depth];
  logic [IdW-1:0] ift_id  [  Depth];
  logic        ift_mem     [  Depth];
  logic [ 2:0] ift_pipe    [  Depth];
  logic        ift_late    [  Depth];
  logic        ift_fp_red  [  Depth];
  logic [ 4:0] ift_rq      [  Depth];
  logic        ift_dst_v   [  Depth];
  logic [ 5:0] ift_dst_base[  Depth];
  logic [ 4:0] ift_dst_cnt [  Depth];
  logic [ 4:0] ift_dst_prog[  Depth];
  logic [ 4:0] ift_dst_rows[  Depth];
  logic        ift_src_v   [  Depth] [Groups];
  logic [ 5:0] ift_src_base[  Depth] [Groups];
  logic [ 4:0] ift_src_cnt [  Depth] [Groups];
  logic [ 4:0] ift_src_prog[  Depth] [Groups];
  logic [IdW-1:0] ift_alloc;
  logic [IdW-1:0] ift_free;
  int          ift_count;

  // Shadow response queue
  logic        rq_final    [RqDepth];
  logic [ 1:0] rq_kind     [RqDepth];
  logic [63:0] rq_data     [RqDepth];
  logic        rq_vxsat    [RqDepth];
  logic [ 4:0] rq_fflags   [RqDepth];
  logic [ 4:0] rq_cause    [RqDepth];
  logic [ 7:0] rq_vstart   [RqDepth];
  logic [ 4:0] rq_head;
  logic [ 4:0] rq_tail;
  int          rq_count;
  int          rq_traps;

  logic        pop;
  logic        free_now;

  assign pop      = rsp_valid_i && rsp_ready_i;
  assign free_now = ift_valid[ift_free[IdxW-1:0]] && ift_done[ift_free[IdxW-1:0]];

  function automatic logic live(input logic [IdW-1:0] id);
    return ift_valid[id[IdxW-1:0]] && ift_id[id[IdxW-1:0]] == id && !ift_done[id[IdxW-1:0]];
  endfunction

  function automatic logic live_in(input logic [IdW-1:0] id, input logic [2:0] pipe);
    return live(id) && ift_pipe[id[IdxW-1:0]] == pipe;
  endfunction

  function automatic logic live_mem(input logic [IdW-1:0] id);
    return live(id) && ift_mem[id[IdxW-1:0]];
  endfunction

  function automatic logic is_older(input int e, input logic [IdW-1:0] id);
    logic [IdW-1:0] distance;
    distance = id - ift_id[e];
    return ift_valid[e] && distance != 0 && distance < IdW'(Depth);
  endfunction

  function automatic logic covers(input logic [5:0] eg, input logic v, input logic [5:0] base,
                                  input logic [4:0] cnt, input logic [4:0] prog);
    return v && {1'b0, eg} >= {1'b0, base} + 7'(prog) && {1'b0, eg} < {1'b0, base} + 7'(cnt);
  endfunction

  // A segment load's progress counts rows, EG j of every field
  function automatic logic covers_dst(input logic [5:0] eg, input logic v, input logic [5:0] base,
                                      input logic [4:0] cnt, input logic [4:0] prog,
                                      input logic [4:0] rows);
    if (rows == 0) return covers(eg, v, base, cnt, prog);
    return covers(eg, v, base, cnt, 5'd0) && 6'(eg - base) % 6'(rows) >= 6'(prog);
  endfunction

  function automatic logic is_segment(input logic [KDY_ISS_W-1:0] bus);
    return bus[KDY_ISS_PIPE+:KDY_ISS_PIPE_W] == KDY_PIPE_LDU && bus[KDY_ISS_MEM_NF+:3] != 3'd0 &&
        bus[KDY_ISS_MEM_MODE+:3] != KDY_MEM_WHOLE;
  endfunction

  // Rows of a segment load: its group count split over its fields
  function automatic logic [4:0] segment_rows(input logic [KDY_ISS_W-1:0] bus);
    logic [4:0] fields;
    if (!is_segment(bus)) return '0;
    fields = {2'd0, bus[KDY_ISS_MEM_NF+:3]} + 5'd1;
    return bus[KDY_ISS_DST_CNT+:5] / fields;
  endfunction

  // Find the base-two logarithm of a memory access's EMUL
  function automatic int emul_log2(input logic [KDY_ISS_W-1:0] bus);
    logic [2:0] mode;
    int lmul_log2;
    mode = bus[KDY_ISS_MEM_MODE+:3];
    lmul_log2 = bus[KDY_ISS_LMUL+2] ? int'(bus[KDY_ISS_LMUL+:3]) - 8 : int'(bus[KDY_ISS_LMUL+:3]);
    if (mode == KDY_MEM_IDX_UNO || mode == KDY_MEM_IDX_ORD) return lmul_log2;
    return lmul_log2 + int'(bus[KDY_ISS_MEM_EEW+:2]) - int'(bus[KDY_ISS_SEW+:2]);
  endfunction

  // Check the shape of a segment load: fields of EMUL registers, at least one
  // each, within eight registers in all and aligned to a field
  function automatic logic segment_shape_ok(input logic [KDY_ISS_W-1:0] bus);
    int         emul;
    logic [2:0] span_log2;
    logic [7:0] groups;
    if (!is_segment(bus)) return 1'b1;
    if (bus[KDY_ISS_LMUL+:3] == 3'd4) return 1'b0;
    emul = emul_log2(bus);
    if (emul < -3 || emul > 3) return 1'b0;
    span_log2 = emul <= 0 ? 3'd1 : 3'(emul + 1);
    groups = ({5'd0, bus[KDY_ISS_MEM_NF+:3]} + 8'd1) << span_log2;
    return bus[KDY_ISS_DST_V] && groups <= 8'd16 && groups == {3'd0, bus[KDY_ISS_DST_CNT+:5]} &&
        (bus[KDY_ISS_DST_BASE+:6] & ((6'd1 << span_log2) - 6'd1)) == 6'd0;
  endfunction

  // Model the table and the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ift_alloc <= '0;
      ift_free  <= '0;
      ift_count <= 0;
      rq_head   <= '0;
      rq_tail   <= '0;
      rq_count  <= 0;
      rq_traps  <= 0;
      for (int e = 0; e < Depth; e++) begin
        ift_valid[e] <= 1'b0;
        ift_done[e]  <= 1'b0;
      end
      for (int i = 0; i < RqDepth; i++) begin
        rq_final[i] <= 1'b0;
      end
    end else begin
      if (alu_dst_upd_valid_i) ift_dst_prog[alu_dst_upd_id_i[IdxW-1:0]] <= alu_dst_upd_prog_i;
      if (ldu_dst_upd_valid_i) ift_dst_prog[ldu_dst_upd_id_i[IdxW-1:0]] <= ldu_dst_upd_prog_i;
      if (fpu_dst_upd_valid_i) ift_dst_prog[fpu_dst_upd_id_i[IdxW-1:0]] <= fpu_dst_upd_prog_i;
      if (prm_dst_upd_valid_i) ift_dst_prog[prm_dst_upd_id_i[IdxW-1:0]] <= prm_dst_upd_prog_i;
      for (int s = 0; s < Groups; s++) begin
        if (alu_src_upd_valid_i[s]) begin
          ift_src_prog[alu_src_upd_id_i[IdxW-1:0]][s] <= alu_src_upd_prog_i[s*5+:5];
        end
        if (adr_src_upd_valid_i[s]) begin
          ift_src_prog[adr_src_upd_id_i[IdxW-1:0]][s] <= adr_src_upd_prog_i[s*5+:5];
        end
        if (fpu_src_upd_valid_i[s]) begin
          ift_src_prog[fpu_src_upd_id_i[IdxW-1:0]][s] <= fpu_src_upd_prog_i[s*5+:5];
        end
        if (prm_src_upd_valid_i[s]) begin
          ift_src_prog[prm_src_upd_id_i[IdxW-1:0]][s] <= prm_src_upd_prog_i[s*5+:5];
        end
      end
      if (stu_src_upd_valid_i)
        ift_src_prog[stu_src_upd_id_i[IdxW-1:0]][KDY_SRC_S3] <= stu_src_upd_prog_i;
      if (alu_done_valid_i) begin
        ift_done[alu_done_id_i[IdxW-1:0]] <= 1'b1;
        if (ift_late[alu_done_id_i[IdxW-1:0]]) begin
          rq_final[ift_rq[alu_done_id_i[IdxW-1:0]][3:0]] <= 1'b1;
          rq_vxsat[ift_rq[alu_done_id_i[IdxW-1:0]][3:0]] <= alu_done_vxsat_i;
        end
      end
      if (ldu_done_valid_i) ift_done[ldu_done_id_i[IdxW-1:0]] <= 1'b1;
      if (stu_done_valid_i) ift_done[stu_done_id_i[IdxW-1:0]] <= 1'b1;
      if (fpu_done_valid_i) begin
        ift_done[fpu_done_id_i[IdxW-1:0]] <= 1'b1;
        if (ift_late[fpu_done_id_i[IdxW-1:0]]) begin
          rq_final[ift_rq[fpu_done_id_i[IdxW-1:0]][3:0]]  <= 1'b1;
          rq_fflags[ift_rq[fpu_done_id_i[IdxW-1:0]][3:0]] <= fpu_done_fflags_i;
        end
      end
      if (prm_done_valid_i) begin
        ift_done[prm_done_id_i[IdxW-1:0]] <= 1'b1;
        if (ift_late[prm_done_id_i[IdxW-1:0]]) begin
          rq_final[ift_rq[prm_done_id_i[IdxW-1:0]][3:0]]  <= 1'b1;
          rq_fflags[ift_rq[prm_done_id_i[IdxW-1:0]][3:0]] <= prm_done_fflags_i;
          rq_data[ift_rq[prm_done_id_i[IdxW-1:0]][3:0]]   <= prm_done_scalar_i;
        end
      end
      if (adr_xlt_done_i) begin
        rq_final[ift_rq[adr_xlt_id_i[IdxW-1:0]][3:0]]  <= 1'b1;
        rq_kind[ift_rq[adr_xlt_id_i[IdxW-1:0]][3:0]]   <= adr_xlt_trap_i ? KDY_RSP_TRAP : KDY_RSP_DONE;
        rq_data[ift_rq[adr_xlt_id_i[IdxW-1:0]][3:0]]   <= adr_xlt_tval_i;
        rq_cause[ift_rq[adr_xlt_id_i[IdxW-1:0]][3:0]]  <= adr_xlt_cause_i;
        rq_vstart[ift_rq[adr_xlt_id_i[IdxW-1:0]][3:0]] <= adr_xlt_elem_i;
        if (adr_xlt_trap_i) rq_traps <= rq_traps + 1;
      end
      if (free_now) begin
        ift_valid[ift_free[IdxW-1:0]] <= 1'b0;
        ift_free <= ift_free + 1'b1;
      end
      if (dsp_iss_valid_i) begin
        rq_final[rq_tail[3:0]] <= !iss_vector || (!iss_mem && !iss_late);
        rq_kind[rq_tail[3:0]] <= (iss_vector && dsp_iss_rsp_kind_i != KDY_RSP_SCALAR) ?
                                 KDY_RSP_DONE : dsp_iss_rsp_kind_i;
        rq_data[rq_tail[3:0]] <= dsp_iss_rsp_data_i;
        rq_vxsat[rq_tail[3:0]] <= 1'b0;
        rq_fflags[rq_tail[3:0]] <= '0;
        rq_cause[rq_tail[3:0]] <= dsp_iss_rsp_cause_i;
        rq_vstart[rq_tail[3:0]] <= dsp_iss_rsp_vstart_i;
        rq_tail <= rq_tail + 1'b1;
        if (!iss_vector && dsp_iss_rsp_kind_i == KDY_RSP_TRAP) rq_traps <= rq_traps + 1;
        if (iss_vector) begin
          ift_valid[ift_alloc[IdxW-1:0]]                <= 1'b1;
          ift_done[ift_alloc[IdxW-1:0]]                 <= 1'b0;
          ift_id[ift_alloc[IdxW-1:0]]                   <= ift_alloc;
          ift_mem[ift_alloc[IdxW-1:0]]                  <= iss_mem;
          ift_pipe[ift_alloc[IdxW-1:0]]                 <= iss_pipe;
          ift_late[ift_alloc[IdxW-1:0]]                 <= iss_late;
          ift_fp_red[ift_alloc[IdxW-1:0]]               <= iss_fp_red;
          ift_rq[ift_alloc[IdxW-1:0]]                   <= rq_tail;
          ift_dst_v[ift_alloc[IdxW-1:0]]                <= dsp_iss_bus_i[KDY_ISS_DST_V];
          ift_dst_base[ift_alloc[IdxW-1:0]]             <= dsp_iss_bus_i[KDY_ISS_DST_BASE+:6];
          ift_dst_cnt[ift_alloc[IdxW-1:0]]              <= dsp_iss_bus_i[KDY_ISS_DST_CNT+:5];
          ift_dst_prog[ift_alloc[IdxW-1:0]]             <= '0;
          ift_dst_rows[ift_alloc[IdxW-1:0]]             <= segment_rows(dsp_iss_bus_i);
          ift_src_v[ift_alloc[IdxW-1:0]][KDY_SRC_S1]    <= dsp_iss_bus_i[KDY_ISS_S1_V];
          ift_src_base[ift_alloc[IdxW-1:0]][KDY_SRC_S1] <= dsp_iss_bus_i[KDY_ISS_S1_BASE+:6];
          ift_src_cnt[ift_alloc[IdxW-1:0]][KDY_SRC_S1]  <= dsp_iss_bus_i[KDY_ISS_S1_CNT+:5];
          ift_src_v[ift_alloc[IdxW-1:0]][KDY_SRC_S2]    <= dsp_iss_bus_i[KDY_ISS_S2_V];
          ift_src_base[ift_alloc[IdxW-1:0]][KDY_SRC_S2] <= dsp_iss_bus_i[KDY_ISS_S2_BASE+:6];
          ift_src_cnt[ift_alloc[IdxW-1:0]][KDY_SRC_S2]  <= dsp_iss_bus_i[KDY_ISS_S2_CNT+:5];
          ift_src_v[ift_alloc[IdxW-1:0]][KDY_SRC_S3]    <= dsp_iss_bus_i[KDY_ISS_S3_V];
          ift_src_base[ift_alloc[IdxW-1:0]][KDY_SRC_S3] <= dsp_iss_bus_i[KDY_ISS_S3_BASE+:6];
          ift_src_cnt[ift_alloc[IdxW-1:0]][KDY_SRC_S3]  <= dsp_iss_bus_i[KDY_ISS_S3_CNT+:5];
          ift_src_v[ift_alloc[IdxW-1:0]][KDY_SRC_V0]    <= dsp_iss_bus_i[KDY_ISS_V0_V];
          ift_src_base[ift_alloc[IdxW-1:0]][KDY_SRC_V0] <= '0;
          ift_src_cnt[ift_alloc[IdxW-1:0]][KDY_SRC_V0]  <= 5'd2;
          for (int s = 0; s < Groups; s++) ift_src_prog[ift_alloc[IdxW-1:0]][s] <= '0;
          ift_alloc <= ift_alloc + 1'b1;
        end
      end
      if (pop) begin
        rq_final[rq_head[3:0]] <= 1'b0;
        rq_head <= rq_head + 1'b1;
        if (rsp_kind_i == KDY_RSP_TRAP) rq_traps <= rq_traps - 1;
      end
      ift_count <= ift_count + ((dsp_iss_valid_i && iss_vector) ? 1 : 0) - (free_now ? 1 : 0);
      rq_count  <= rq_count + (dsp_iss_valid_i ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // Find check answers that break the scoreboard rules
  logic [Ports-1:0] read_ok;
  logic [Ports-1:0] write_ok;
  logic [Ports-1:0] dst_pending;
  logic [Ports-1:0] src_pending;
  logic [Ports-1:0] chk_live;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      logic [IdW-1:0] id;
      logic [5:0] eg;
      id             = chk_id_i[p*IdW+:IdW];
      eg             = chk_eg_i[p*6+:6];
      chk_live[p]    = live(id);
      read_ok[p]     = chk_valid_i[p] && !chk_write_i[p] && chk_ok_i[p];
      write_ok[p]    = chk_valid_i[p] && chk_write_i[p] && chk_ok_i[p];
      dst_pending[p] = 1'b0;
      src_pending[p] = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        if (is_older(e, id) && !ift_done[e]) begin
          if (covers_dst(
                  eg,
                  ift_dst_v[e],
                  ift_dst_base[e],
                  ift_dst_cnt[e],
                  ift_dst_prog[e],
                  ift_dst_rows[e]
              )) begin
            dst_pending[p] = 1'b1;
          end
          for (int s = 0; s < Groups; s++) begin
            if (covers(
                    eg, ift_src_v[e][s], ift_src_base[e][s], ift_src_cnt[e][s], ift_src_prog[e][s]
                )) begin
              src_pending[p] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Check the scoreboard rules
  a_read_after_write :
  assert property (@(posedge clk_i) !rst_ni || ~|(read_ok & dst_pending))
  else $error("read released before an older write of its group");

  a_write_after_access :
  assert property (@(posedge clk_i) !rst_ni || ~|(write_ok & (dst_pending | src_pending)))
  else $error("write released before an older access of its group");

  // Find older unfinished users of the FP lanes
  logic fpu_age_known;
  logic prm_age_known;
  logic fpu_age_wait;
  logic prm_age_wait;

  always_comb begin
    fpu_age_known = ift_valid[fpu_age_id_i[IdxW-1:0]] && ift_id[fpu_age_id_i[IdxW-1:0]] == fpu_age_id_i;
    prm_age_known = ift_valid[prm_age_id_i[IdxW-1:0]] && ift_id[prm_age_id_i[IdxW-1:0]] == prm_age_id_i;
    fpu_age_wait  = 1'b0;
    prm_age_wait  = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      if (is_older(e, fpu_age_id_i) && !ift_done[e] && ift_fp_red[e]) fpu_age_wait = 1'b1;
      if (is_older(e, prm_age_id_i) && !ift_done[e] && ift_pipe[e] == KDY_PIPE_FPU) begin
        prm_age_wait = 1'b1;
      end
    end
  end

  // Check the FP-lane age rules. An ID that is not in the table, such as the
  // tied-off input of a missing pipe, gets no answer worth checking.
  a_fpu_age :
  assert property (@(posedge clk_i) !rst_ni || !fpu_age_known || fpu_age_ok_i == !fpu_age_wait)
  else $error("FP-pipe age check disagrees with the older FP reductions");

  a_prm_age :
  assert property (@(posedge clk_i) !rst_ni || !prm_age_known || prm_age_ok_i == !prm_age_wait)
  else $error("FP reduction age check disagrees with the older FP-pipe instructions");

  // Read the design's table
  logic [      IdW-1:0] rtl_alloc;
  logic [      IdW-1:0] rtl_free;
  logic [    Depth-1:0] rtl_valid;
  logic [    Depth-1:0] rtl_done;
  logic [    Depth-1:0] rtl_wrap;
  logic [    Depth-1:0] rtl_fpu;
  logic [    Depth-1:0] rtl_fp_red;
  logic [          5:0] rtl_dst_base[Depth];
  logic [          6:0] rtl_dst_next[Depth];
  logic [          6:0] rtl_dst_end [Depth];
  logic [          4:0] rtl_dst_rows[Depth];
  logic [          4:0] rtl_dst_row [Depth];
  logic                 rtl_v0_v    [Depth];
  logic [          1:0] rtl_v0_next [Depth];
  logic [          5:0] rtl_src_base[Depth] [3];
  logic [          6:0] rtl_src_next[Depth] [3];
  logic [          6:0] rtl_src_end [Depth] [3];

  assign rtl_alloc  = u_ift.alloc_ptr_q;
  assign rtl_free   = u_ift.free_ptr_q;
  assign rtl_valid  = u_ift.valid_q;
  assign rtl_done   = u_ift.done_q;
  assign rtl_wrap   = u_ift.wrap_q;
  assign rtl_fpu    = u_ift.fpu_q;
  assign rtl_fp_red = u_ift.fp_red_q;

  for (genvar e = 0; e < Depth; e++) begin : g_rtl_ent
    assign rtl_dst_base[e] = u_ift.g_ent[e].dst_base_q;
    assign rtl_dst_next[e] = u_ift.g_ent[e].dst_next_q;
    assign rtl_dst_end[e]  = u_ift.g_ent[e].dst_end_q;
    assign rtl_dst_rows[e] = u_ift.g_ent[e].dst_rows_q;
    assign rtl_dst_row[e]  = u_ift.g_ent[e].dst_row_q;
    assign rtl_v0_v[e]     = u_ift.g_ent[e].v0_v_q;
    assign rtl_v0_next[e]  = u_ift.g_ent[e].v0_next_q;
    for (genvar s = 0; s < 3; s++) begin : g_rtl_src
      assign rtl_src_base[e][s] = u_ift.g_ent[e].g_src[s].base_q;
      assign rtl_src_next[e][s] = u_ift.g_ent[e].g_src[s].next_q;
      assign rtl_src_end[e][s]  = u_ift.g_ent[e].g_src[s].end_q;
    end
  end

  // Compare the design's table with the shadow, entry by entry
  logic             pointers_ok;
  logic [Depth-1:0] entry_ok;

  always_comb begin
    pointers_ok = rtl_alloc == ift_alloc && rtl_free == ift_free &&
        ift_count == int'(IdW'(ift_alloc - ift_free)) && ift_count <= Depth;
    for (int e = 0; e < Depth; e++) begin
      logic [IdxW-1:0] offset;
      logic [     4:0] rows;
      logic [     5:0] base;
      offset = IdxW'(e) - ift_free[IdxW-1:0];
      rows = ift_dst_rows[e];
      base = ift_dst_base[e];
      entry_ok[e] = rtl_valid[e] == ift_valid[e] && rtl_done[e] == ift_done[e] &&
          ift_valid[e] == (int'(offset) < ift_count);
      if (ift_valid[e]) begin
        entry_ok[e] &= ift_id[e] == ift_free + IdW'(offset) && rtl_wrap[e] == ift_id[e][IdW-1] &&
            rtl_fpu[e] == (ift_pipe[e] == KDY_PIPE_FPU) && rtl_fp_red[e] == ift_fp_red[e] &&
            ift_mem[e] == (ift_pipe[e] == KDY_PIPE_LDU || ift_pipe[e] == KDY_PIPE_STU);
        entry_ok[e] &= rtl_dst_base[e] == base && rtl_dst_row[e] == ift_dst_prog[e] &&
            rtl_dst_end[e] == {1'b0, base} + (ift_dst_v[e] ? 7'(ift_dst_cnt[e]) : 7'd0) &&
            rtl_dst_next[e] == {1'b0, base} + (rows == 5'd0 ? 7'(ift_dst_prog[e]) : 7'd0);
        if (rows == 5'd0) begin
          entry_ok[e] &= rtl_dst_rows[e] == 5'd0;
        end else begin
          entry_ok[e] &= (rows == 5'd2 || rows == 5'd4 || rows == 5'd8 || rows == 5'd16) &&
              rtl_dst_rows[e] == rows - 5'd1 && (base & 6'(rows - 5'd1)) == 6'd0;
        end
        for (int s = 0; s < 3; s++) begin
          entry_ok[e] &= rtl_src_base[e][s] == ift_src_base[e][s] &&
              rtl_src_end[e][s] == {1'b0, ift_src_base[e][s]} +
              (ift_src_v[e][s] ? 7'(ift_src_cnt[e][s]) : 7'd0) &&
              rtl_src_next[e][s] == {1'b0, ift_src_base[e][s]} + 7'(ift_src_prog[e][s]);
        end
        entry_ok[e] &= ift_src_base[e][KDY_SRC_V0] == 6'd0 && ift_src_cnt[e][KDY_SRC_V0] == 5'd2 &&
            rtl_v0_v[e] == ift_src_v[e][KDY_SRC_V0] &&
            rtl_v0_next[e] == (ift_src_prog[e][KDY_SRC_V0] >= 5'd2 ?
                               2'd2 : ift_src_prog[e][KDY_SRC_V0][1:0]);
      end
    end
  end

  // Check that the design's table follows the shadow. The proof needs these
  // to carry the scoreboard rules through induction.
  a_table_pointers :
  assert property (@(posedge clk_i) !rst_ni || pointers_ok)
  else $error("table pointers disagree with the issue and free order");

  a_table_entries :
  assert property (@(posedge clk_i) !rst_ni || &entry_ok)
  else $error("table entry disagrees with its instruction and progress");

  // Judge the targets of updates, dones and translation outcomes
  logic xlt_target_ok;
  logic done_target_ok;
  logic upd_target_ok;

  always_comb begin
    xlt_target_ok  = ift_valid[adr_xlt_id_i[IdxW-1:0]] && ift_id[adr_xlt_id_i[IdxW-1:0]] == adr_xlt_id_i &&
                     ift_mem[adr_xlt_id_i[IdxW-1:0]] && !rq_final[ift_rq[adr_xlt_id_i[IdxW-1:0]][3:0]];
    done_target_ok = (!alu_done_valid_i || live_in(alu_done_id_i, KDY_PIPE_ALU)) &&
        (!ldu_done_valid_i || live_in(ldu_done_id_i, KDY_PIPE_LDU)) &&
        (!stu_done_valid_i || live_in(stu_done_id_i, KDY_PIPE_STU)) &&
        (!fpu_done_valid_i || live_in(fpu_done_id_i, KDY_PIPE_FPU)) &&
        (!prm_done_valid_i || live_in(prm_done_id_i, KDY_PIPE_PRM));
    upd_target_ok = (!alu_dst_upd_valid_i || live_in(alu_dst_upd_id_i, KDY_PIPE_ALU)) &&
        (!ldu_dst_upd_valid_i || live_in(ldu_dst_upd_id_i, KDY_PIPE_LDU)) &&
        (!fpu_dst_upd_valid_i || live_in(fpu_dst_upd_id_i, KDY_PIPE_FPU)) &&
        (!prm_dst_upd_valid_i || live_in(prm_dst_upd_id_i, KDY_PIPE_PRM)) &&
        (!(|fpu_src_upd_valid_i) || live_in(fpu_src_upd_id_i, KDY_PIPE_FPU)) &&
        (!(|prm_src_upd_valid_i) || live_in(prm_src_upd_id_i, KDY_PIPE_PRM)) &&
        (!(|alu_src_upd_valid_i) || live_in(alu_src_upd_id_i, KDY_PIPE_ALU)) &&
        (!stu_src_upd_valid_i || live_in(stu_src_upd_id_i, KDY_PIPE_STU)) &&
        (!(|adr_src_upd_valid_i) || live_mem(adr_src_upd_id_i)) &&
        !adr_src_upd_valid_i[KDY_SRC_S1] && !adr_src_upd_valid_i[KDY_SRC_S3];
  end

`ifdef FORMAL
  // Start the proof in reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // Constrain the neighbours for the proof. The response queue is left free,
  // because no scoreboard answer depends on it.
  m_issue_room :
  assume property (@(posedge clk_i) !rst_ni || !dsp_iss_valid_i || !iss_vector || ift_count < Depth);
  m_segment_shape :
  assume property (@(posedge clk_i) !rst_ni || !dsp_iss_valid_i ||
      segment_shape_ok(dsp_iss_bus_i));
  m_check_live :
  assume property (@(posedge clk_i) !rst_ni || ~|(chk_valid_i & ~chk_live));
  m_done_target :
  assume property (@(posedge clk_i) !rst_ni || done_target_ok);
  m_upd_target :
  assume property (@(posedge clk_i) !rst_ni || upd_target_ok);
`else
  for (genvar p = 0; p < Ports; p++) begin : g_port
    a_read_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok[p] |-> !dst_pending[p])
    else $error("port %0d read ok over a pending write", p);

    a_check_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) chk_valid_i[p] |-> chk_live[p])
    else $error("port %0d checks an ID that is not in flight", p);

    a_ok_needs_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) chk_ok_i[p] |-> chk_valid_i[p])
    else $error("port %0d answers without a request", p);
  end


  // Check the queue and table bounds
  a_rq_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dsp_iss_valid_i |-> seq_rq_room_i && rq_count < RqDepth)
  else $error("response queue overflow");

  a_rq_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rq_count > 0)
  else $error("response queue underflow");

  a_rq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_rq_room_i == (rq_count < RqDepth))
  else $error("response queue room disagrees with its occupancy");

  a_ift_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dsp_iss_valid_i && iss_vector |-> seq_ift_room_i && ift_count < Depth)
  else $error("in-flight table overflow");

  a_ift_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ift_count >= 0 && ift_count <= Depth)
  else $error("in-flight table count out of range");

  a_ift_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_ift_room_i == (ift_count < Depth) && seq_ift_empty_i == (ift_count == 0))
  else $error("in-flight table room or empty disagrees with its occupancy");

  a_ift_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_iss_id_i == ift_alloc)
  else $error("issue ID out of allocation order");

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_idle_i == (rq_count == 0 && ift_count == 0))
  else $error("idle disagrees with the queue and table");

  a_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_alu_valid_i == (dsp_iss_valid_i && iss_pipe == KDY_PIPE_ALU) &&
      seq_ldu_valid_i == (dsp_iss_valid_i && iss_pipe == KDY_PIPE_LDU) &&
      seq_stu_valid_i == (dsp_iss_valid_i && iss_pipe == KDY_PIPE_STU) &&
      seq_fpu_valid_i == (dsp_iss_valid_i && iss_pipe == KDY_PIPE_FPU) &&
      seq_prm_valid_i == (dsp_iss_valid_i && iss_pipe == KDY_PIPE_PRM) &&
      seq_adr_valid_i == (dsp_iss_valid_i && iss_mem))
  else $error("issue routed to the wrong pipe");

  // Check the responses
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && !rsp_ready_i |=> rsp_valid_i && $stable(
      rsp_kind_i
  ) && $stable(
      rsp_scalar_i
  ) && $stable(
      rsp_vxsat_i
  ) && $stable(
      rsp_fflags_i
  ) && (rsp_kind_i != KDY_RSP_TRAP || ($stable(
      rsp_cause_i
  ) && $stable(
      rsp_tval_i
  ) && $stable(
      rsp_vstart_i
  ))))
  else $error("response changed before it was taken");

  a_rsp_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rq_final[rq_head[3:0]])
  else $error("response sent before its outcome was final");

  a_rsp_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rq_count > 0 && rq_final[rq_head[3:0]] |-> rsp_valid_i)
  else $error("final response held back");

  a_rsp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> rsp_kind_i == rq_kind[rq_head[3:0]] && rsp_vxsat_i == rq_vxsat[rq_head[3:0]] &&
      rsp_fflags_i == rq_fflags[rq_head[3:0]] &&
      (rsp_kind_i != KDY_RSP_SCALAR || rsp_scalar_i == rq_data[rq_head[3:0]]) &&
      (rsp_kind_i != KDY_RSP_TRAP || (rsp_tval_i == rq_data[rq_head[3:0]] &&
      rsp_cause_i == rq_cause[rq_head[3:0]] && rsp_vstart_i == rq_vstart[rq_head[3:0]])))
  else $error("response out of program order or with the wrong outcome");

  // Check the neighbours
  a_one_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_traps > 0 |-> !dsp_iss_valid_i)
  else $error("issue behind a queued trap");

  a_xlt_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adr_xlt_done_i |-> xlt_target_ok)
  else $error("translation outcome for an instruction not in translation");

  a_done_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_target_ok)
  else $error("done for an ID that is not in flight in that pipe");

  a_segment_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dsp_iss_valid_i |-> segment_shape_ok(dsp_iss_bus_i))
  else $error("segment load issued with a group count or base that its fields do not fill");

  a_upd_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_target_ok)
  else $error("progress update for an ID or source that the pipe does not own");

`endif

endmodule

bind kdy_seq kdy_seq_sva #(
    .IssW (KDY_ISS_W),
    .Ports(SB_PORTS),
    .Depth(IFT_DEPTH)
) u_kdy_seq_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .dsp_iss_valid_i     (dsp_iss_valid_i),
    .dsp_iss_bus_i       (dsp_iss_bus_i),
    .dsp_iss_rsp_kind_i  (dsp_iss_rsp_kind_i),
    .dsp_iss_rsp_data_i  (dsp_iss_rsp_data_i),
    .dsp_iss_rsp_cause_i (dsp_iss_rsp_cause_i),
    .dsp_iss_rsp_vstart_i(dsp_iss_rsp_vstart_i),
    .seq_iss_id_i        (seq_iss_id_o),
    .seq_alu_valid_i     (seq_alu_valid_o),
    .seq_ldu_valid_i     (seq_ldu_valid_o),
    .seq_stu_valid_i     (seq_stu_valid_o),
    .seq_fpu_valid_i     (seq_fpu_valid_o),
    .seq_prm_valid_i     (seq_prm_valid_o),
    .seq_adr_valid_i     (seq_adr_valid_o),
    .seq_rq_room_i       (seq_rq_room_o),
    .seq_ift_room_i      (seq_ift_room_o),
    .seq_ift_empty_i     (seq_ift_empty_o),
    .seq_idle_i          (seq_idle_o),
    .rsp_valid_i         (rsp_valid_o),
    .rsp_ready_i         (rsp_ready_i),
    .rsp_kind_i          (rsp_kind_o),
    .rsp_scalar_i        (rsp_scalar_o),
    .rsp_vxsat_i         (rsp_vxsat_o),
    .rsp_fflags_i        (rsp_fflags_o),
    .rsp_cause_i         (rsp_cause_o),
    .rsp_tval_i          (rsp_tval_o),
    .rsp_vstart_i        (rsp_vstart_o),
    .chk_valid_i         (chk_valid_i),
    .chk_id_i            (chk_id_i),
    .chk_eg_i            (chk_eg_i),
    .chk_write_i         (chk_write_i),
    .chk_ok_i            (chk_ok_o),
    .fpu_age_id_i        (fpu_age_id_i),
    .fpu_age_ok_i        (fpu_age_ok_o),
    .prm_age_id_i        (prm_age_id_i),
    .prm_age_ok_i        (prm_age_ok_o),
    .alu_dst_upd_valid_i (alu_dst_upd_valid_i),
    .alu_dst_upd_id_i    (alu_dst_upd_id_i),
    .alu_dst_upd_prog_i  (alu_dst_upd_prog_i),
    .ldu_dst_upd_valid_i (ldu_dst_upd_valid_i),
    .ldu_dst_upd_id_i    (ldu_dst_upd_id_i),
    .ldu_dst_upd_prog_i  (ldu_dst_upd_prog_i),
    .fpu_dst_upd_valid_i (fpu_dst_upd_valid_i),
    .fpu_dst_upd_id_i    (fpu_dst_upd_id_i),
    .fpu_dst_upd_prog_i  (fpu_dst_upd_prog_i),
    .prm_dst_upd_valid_i (prm_dst_upd_valid_i),
    .prm_dst_upd_id_i    (prm_dst_upd_id_i),
    .prm_dst_upd_prog_i  (prm_dst_upd_prog_i),
    .alu_src_upd_valid_i (alu_src_upd_valid_i),
    .alu_src_upd_id_i    (alu_src_upd_id_i),
    .alu_src_upd_prog_i  (alu_src_upd_prog_i),
    .stu_src_upd_valid_i (stu_src_upd_valid_i),
    .stu_src_upd_id_i    (stu_src_upd_id_i),
    .stu_src_upd_prog_i  (stu_src_upd_prog_i),
    .adr_src_upd_valid_i (adr_src_upd_valid_i),
    .adr_src_upd_id_i    (adr_src_upd_id_i),
    .adr_src_upd_prog_i  (adr_src_upd_prog_i),
    .fpu_src_upd_valid_i (fpu_src_upd_valid_i),
    .fpu_src_upd_id_i    (fpu_src_upd_id_i),
    .fpu_src_upd_prog_i  (fpu_src_upd_prog_i),
    .prm_src_upd_valid_i (prm_src_upd_valid_i),
    .prm_src_upd_id_i    (prm_src_upd_id_i),
    .prm_src_upd_prog_i  (prm_src_upd_prog_i),
    .alu_done_valid_i    (alu_done_valid_i),
    .alu_done_id_i       (alu_done_id_i),
    .alu_done_vxsat_i    (alu_done_vxsat_i),
    .ldu_done_valid_i    (ldu_done_valid_i),
    .ldu_done_id_i       (ldu_done_id_i),
    .stu_done_valid_i    (stu_done_valid_i),
    .stu_done_id_i       (stu_done_id_i),
    .fpu_done_valid_i    (fpu_done_valid_i),
    .fpu_done_id_i       (fpu_done_id_i),
    .fpu_done_fflags_i   (fpu_done_fflags_i),
    .prm_done_valid_i    (prm_done_valid_i),
    .prm_done_id_i       (prm_done_id_i),
    .prm_done_fflags_i   (prm_done_fflags_i),
    .prm_done_scalar_i   (prm_done_scalar_i),
    .adr_xlt_done_i      (adr_xlt_done_i),
    .adr_xlt_id_i        (adr_xlt_id_i),
    .adr_xlt_trap_i      (adr_xlt_trap_i),
    .adr_xlt_cause_i     (adr_xlt_cause_i),
    .adr_xlt_tval_i      (adr_xlt_tval_i),
    .adr_xlt_elem_i      (adr_xlt_elem_i)
);
