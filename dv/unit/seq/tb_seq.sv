// Sequencer and scoreboard testbench

module tb_seq;

  // The testbench uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Depth = KDY_IFT_DEPTH;
  localparam int RqDepth = KDY_RQ_DEPTH;
  localparam int Ports = KDY_SB_PORTS;
  localparam int Groups = 4;
  localparam int Cycles = 60000;
  localparam int Dones = 5;
  localparam int DoneFpu = 3;
  localparam int DonePrm = 4;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // Design ports
  logic                 dsp_iss_valid_i;
  logic [KDY_ISS_W-1:0] dsp_iss_bus_i;
  logic [          1:0] dsp_iss_rsp_kind_i;
  logic [         63:0] dsp_iss_rsp_data_i;
  logic [          4:0] dsp_iss_rsp_cause_i;
  logic [          7:0] dsp_iss_rsp_vstart_i;
  logic [          3:0] seq_iss_id_o;
  logic                 seq_alu_valid_o;
  logic                 seq_ldu_valid_o;
  logic                 seq_stu_valid_o;
  logic                 seq_adr_valid_o;
  logic                 seq_rq_room_o;
  logic                 seq_ift_room_o;
  logic                 seq_ift_empty_o;
  logic                 seq_idle_o;
  logic                 seq_vxsat_set_o;
  logic                 rsp_valid_o;
  logic                 rsp_ready_i;
  logic [          1:0] rsp_kind_o;
  logic [         63:0] rsp_scalar_o;
  logic [          4:0] rsp_fflags_o;
  logic                 rsp_vxsat_o;
  logic [          4:0] rsp_cause_o;
  logic [         63:0] rsp_tval_o;
  logic [          7:0] rsp_vstart_o;
  logic [    Ports-1:0] chk_valid_i;
  logic [  Ports*4-1:0] chk_id_i;
  logic [  Ports*6-1:0] chk_eg_i;
  logic [    Ports-1:0] chk_write_i;
  logic [    Ports-1:0] chk_ok_o;
  logic [          3:0] fpu_age_id_i;
  logic                 fpu_age_ok_o;
  logic [          3:0] prm_age_id_i;
  logic                 prm_age_ok_o;
  logic                 alu_dst_upd_valid_i;
  logic [          3:0] alu_dst_upd_id_i;
  logic [          4:0] alu_dst_upd_prog_i;
  logic                 ldu_dst_upd_valid_i;
  logic [          3:0] ldu_dst_upd_id_i;
  logic [          4:0] ldu_dst_upd_prog_i;
  logic [          3:0] alu_src_upd_valid_i;
  logic [          3:0] alu_src_upd_id_i;
  logic [         19:0] alu_src_upd_prog_i;
  logic                 stu_src_upd_valid_i;
  logic [          3:0] stu_src_upd_id_i;
  logic [          4:0] stu_src_upd_prog_i;
  logic [          3:0] adr_src_upd_valid_i;
  logic [          3:0] adr_src_upd_id_i;
  logic [         19:0] adr_src_upd_prog_i;
  logic                 alu_done_valid_i;
  logic [          3:0] alu_done_id_i;
  logic                 alu_done_vxsat_i;
  logic                 ldu_done_valid_i;
  logic [          3:0] ldu_done_id_i;
  logic                 stu_done_valid_i;
  logic [          3:0] stu_done_id_i;
  logic                 fpu_done_valid_i;
  logic [          3:0] fpu_done_id_i;
  logic                 prm_done_valid_i;
  logic [          3:0] prm_done_id_i;
  logic                 seq_fpu_valid_o;
  logic                 seq_prm_valid_o;
  logic [          4:0] fpu_done_fflags_i = '0;
  logic [          4:0] prm_done_fflags_i = '0;
  logic [         63:0] prm_done_scalar_i = '0;
  logic                 adr_xlt_done_i;
  logic [          3:0] adr_xlt_id_i;
  logic                 adr_xlt_trap_i;
  logic [          4:0] adr_xlt_cause_i;
  logic [         63:0] adr_xlt_tval_i;
  logic [          7:0] adr_xlt_elem_i;
  logic                 adr_xlt_trim_i;

  kdy_seq dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dsp_iss_valid_i     (dsp_iss_valid_i),
      .dsp_iss_bus_i       (dsp_iss_bus_i),
      .dsp_iss_rsp_kind_i  (dsp_iss_rsp_kind_i),
      .dsp_iss_rsp_data_i  (dsp_iss_rsp_data_i),
      .dsp_iss_rsp_cause_i (dsp_iss_rsp_cause_i),
      .dsp_iss_rsp_vstart_i(dsp_iss_rsp_vstart_i),
      .seq_iss_id_o        (seq_iss_id_o),
      .seq_alu_valid_o     (seq_alu_valid_o),
      .seq_ldu_valid_o     (seq_ldu_valid_o),
      .seq_stu_valid_o     (seq_stu_valid_o),
      .seq_fpu_valid_o     (seq_fpu_valid_o),
      .seq_prm_valid_o     (seq_prm_valid_o),
      .seq_adr_valid_o     (seq_adr_valid_o),
      .seq_rq_room_o       (seq_rq_room_o),
      .seq_ift_room_o      (seq_ift_room_o),
      .seq_ift_empty_o     (seq_ift_empty_o),
      .seq_idle_o          (seq_idle_o),
      .seq_vxsat_set_o     (seq_vxsat_set_o),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_ready_i         (rsp_ready_i),
      .rsp_kind_o          (rsp_kind_o),
      .rsp_scalar_o        (rsp_scalar_o),
      .rsp_fflags_o        (rsp_fflags_o),
      .rsp_vxsat_o         (rsp_vxsat_o),
      .rsp_cause_o         (rsp_cause_o),
      .rsp_tval_o          (rsp_tval_o),
      .rsp_vstart_o        (rsp_vstart_o),
      .chk_valid_i         (chk_valid_i),
      .chk_id_i            (chk_id_i),
      .chk_eg_i            (chk_eg_i),
      .chk_write_i         (chk_write_i),
      .chk_ok_o            (chk_ok_o),
      .fpu_age_id_i        (fpu_age_id_i),
      .fpu_age_ok_o        (fpu_age_ok_o),
      .prm_age_id_i        (prm_age_id_i),
      .prm_age_ok_o        (prm_age_ok_o),
      .alu_dst_upd_valid_i (alu_dst_upd_valid_i),
      .alu_dst_upd_id_i    (alu_dst_upd_id_i),
      .alu_dst_upd_prog_i  (alu_dst_upd_prog_i),
      .ldu_dst_upd_valid_i (ldu_dst_upd_valid_i),
      .ldu_dst_upd_id_i    (ldu_dst_upd_id_i),
      .ldu_dst_upd_prog_i  (ldu_dst_upd_prog_i),
      .fpu_dst_upd_valid_i (1'b0),
      .fpu_dst_upd_id_i    (4'd0),
      .fpu_dst_upd_prog_i  (5'd0),
      .prm_dst_upd_valid_i (1'b0),
      .prm_dst_upd_id_i    (4'd0),
      .prm_dst_upd_prog_i  (5'd0),
      .alu_src_upd_valid_i (alu_src_upd_valid_i),
      .alu_src_upd_id_i    (alu_src_upd_id_i),
      .alu_src_upd_prog_i  (alu_src_upd_prog_i),
      .stu_src_upd_valid_i (stu_src_upd_valid_i),
      .stu_src_upd_id_i    (stu_src_upd_id_i),
      .stu_src_upd_prog_i  (stu_src_upd_prog_i),
      .adr_src_upd_valid_i (adr_src_upd_valid_i),
      .adr_src_upd_id_i    (adr_src_upd_id_i),
      .adr_src_upd_prog_i  (adr_src_upd_prog_i),
      .fpu_src_upd_valid_i (4'd0),
      .fpu_src_upd_id_i    (4'd0),
      .fpu_src_upd_prog_i  (20'd0),
      .prm_src_upd_valid_i (4'd0),
      .prm_src_upd_id_i    (4'd0),
      .prm_src_upd_prog_i  (20'd0),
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
      .adr_xlt_elem_i      (adr_xlt_elem_i),
      .adr_xlt_trim_i      (adr_xlt_trim_i)
  );

  // Random numbers on a fixed seed
  logic [31:0] rng_state = 32'h5eed_c0de;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int pick(input int n);
    return int'(rnd() % n);
  endfunction

  function automatic bit chance(input int percent);
    return pick(100) < percent;
  endfunction

  // Reference in-flight table, indexed by the low ID bits
  typedef struct {
    bit       valid;
    bit       done;
    bit [3:0] id;
    longint   age;
    bit [2:0] pipe;
    bit       fp_red;
    bit       late;
    bit       xlt;
    longint   tag;
    bit       grp_v[Groups+1];
    int       grp_base[Groups+1];
    int       grp_cnt[Groups+1];
    int       grp_prog[Groups+1];
  } entry_t;

  // Group 0 is the destination, 1 to 4 the sources S1, S2, S3 and v0
  localparam int GrpDst = 0;

  entry_t entry[Depth];

  // Reference response queue
  typedef struct {
    longint    tag;
    bit        final_out;
    bit [1:0]  kind;
    bit [63:0] data;
    bit [4:0]  cause;
    bit [63:0] tval;
    bit [7:0]  vstart;
    bit        vxsat;
  } rsp_t;

  rsp_t                   rspq             [       $];

  // Reference counters and dispatch state
  longint                 next_age;
  longint                 next_tag;
  int                     alloc_ptr;
  int                     free_ptr;
  bit                     in_xlt;
  int                     xlt_idx;
  bit                     trap_block;
  int                     kill_wait;

  // Knobs, set per phase
  int                     p_issue;
  int                     p_ready;
  int                     p_done;
  int                     p_xlt;
  int                     p_upd;
  int                     p_none;
  int                     p_mem;
  int                     p_fp;
  int                     p_late;
  int                     p_trap;
  bit                     narrow_regs;

  // Coverage counts
  int                     n_issue;
  int                     n_rsp;
  int                     n_wrap;
  int                     n_full_cycles;
  int                     n_rq_full_cycles;
  int                     n_b2b;
  int                     n_block_read;
  int                     n_block_write;
  int                     n_ok;
  int                     n_ooo_done;
  int                     n_late_mem_wait;
  int                     n_xlt_trap;
  int                     n_late;
  int                     n_resets;
  int                     n_fp_done;
  int                     n_fpu_age_wait;
  int                     n_prm_age_wait;
  int                     n_fpu_age_past_prm;
  int                     n_prm_age_past_young;
  int                     n_age_wrap_wait;
  int                     errors;
  bit                     keep_going;
  int unsigned            seed;
  bit                     last_issue;

  // Stimulus for the current cycle
  bit                     s_issue;
  bit          [     2:0] s_pipe;
  bit                     s_fp_red;
  bit                     s_late;
  bit          [     1:0] s_kind;
  bit          [    63:0] s_data;
  bit          [     4:0] s_cause;
  bit          [     7:0] s_vstart;
  bit                     s_grp_v          [Groups+1];
  int                     s_grp_base       [Groups+1];
  int                     s_grp_cnt        [Groups+1];
  int                     s_done_idx       [   Dones];
  bit                     s_done           [   Dones];
  bit                     s_vxsat;
  int                     s_upd_idx        [       5];
  bit                     s_upd            [       5];
  int                     s_upd_prog       [       5] [Groups+1];
  bit          [Groups:0] s_upd_grp        [       5];
  int                     s_fpu_asker;
  int                     s_prm_asker;

  // Print the reference table for a failure report
  task automatic dump();
    for (int e = 0; e < Depth; e++) begin
      $display("  entry %0d valid %0b done %0b id %0h age %0d pipe %0d fp_red %0b late %0b", e,
               entry[e].valid, entry[e].done, entry[e].id, entry[e].age, entry[e].pipe,
               entry[e].fp_red, entry[e].late);
      for (int g = 0; g <= Groups; g++) begin
        $display("    group %0d v %0b base %0d cnt %0d prog %0d", g, entry[e].grp_v[g],
                 entry[e].grp_base[g], entry[e].grp_cnt[g], entry[e].grp_prog[g]);
      end
    end
  endtask

  task automatic fail(input string what);
    $display("[%0t] MISMATCH %s", $time, what);
    errors++;
    if (!keep_going) begin
      dump();
      $fatal(1, "tb_seq: %s", what);
    end
  endtask

  // Reset the reference
  task automatic model_reset();
    for (int e = 0; e < Depth; e++) begin
      entry[e].valid = 0;
      entry[e].done  = 0;
    end
    rspq.delete();
    alloc_ptr  = 0;
    free_ptr   = 0;
    in_xlt     = 0;
    trap_block = 0;
    kill_wait  = 0;
    last_issue = 0;
  endtask

  function automatic int live_count();
    int n = 0;
    for (int e = 0; e < Depth; e++) if (entry[e].valid) n++;
    return n;
  endfunction

  function automatic bit is_live(input int e);
    return entry[e].valid && !entry[e].done;
  endfunction

  // Answer a check from the rules, with age taken from issue order
  function automatic bit expect_ok(input bit valid, input int idx, input int eg, input bit write);
    if (!valid) return 0;
    for (int e = 0; e < Depth; e++) begin
      if (!is_live(e) || entry[e].age >= entry[idx].age) continue;
      for (int g = 0; g <= Groups; g++) begin
        if (g != GrpDst && !write) continue;
        if (!entry[e].grp_v[g]) continue;
        if (eg >= entry[e].grp_base[g] + entry[e].grp_prog[g] &&
            eg < entry[e].grp_base[g] + entry[e].grp_cnt[g])
          return 0;
      end
    end
    return 1;
  endfunction

  // Answer an age port from issue order. The FP-pipe port waits for older FP
  // reductions, the reduction port for older FP-pipe instructions.
  function automatic bit waits_for(input int e, input bit for_fpu);
    return for_fpu ? entry[e].fp_red : entry[e].pipe == KDY_PIPE_FPU;
  endfunction

  function automatic bit expect_age_ok(input longint age, input bit for_fpu);
    for (int e = 0; e < Depth; e++) begin
      if (is_live(e) && entry[e].age < age && waits_for(e, for_fpu)) return 0;
    end
    return 1;
  endfunction

  // Draw a register group
  task automatic draw_group(output bit v, output int base, output int cnt, input int present);
    int egs;
    int span;
    v    = chance(present);
    span = narrow_regs ? 16 : 64;
    egs  = 1 << pick(5);
    if (chance(75)) begin
      base = (pick(span) / egs) * egs;
      cnt  = egs;
      if (base + cnt > 64) base = 64 - cnt;
    end else begin
      base = pick(span);
      cnt  = 1 + pick(16);
      if (base + cnt > 64) cnt = 64 - base;
    end
  endtask

  function automatic bit [KDY_ISS_W-1:0] pack_bus();
    bit [KDY_ISS_W-1:0] bus;
    for (int i = 0; i < KDY_ISS_W; i++) bus[i] = rnd() % 2 == 1;
    bus[KDY_ISS_PIPE+:3]     = s_pipe;
    bus[KDY_ISS_RSP_LATE]    = s_late;
    bus[KDY_ISS_FP_RED]      = s_fp_red;
    bus[KDY_ISS_DST_V]       = s_grp_v[0];
    bus[KDY_ISS_DST_BASE+:6] = 6'(s_grp_base[0]);
    bus[KDY_ISS_DST_CNT+:5]  = 5'(s_grp_cnt[0]);
    bus[KDY_ISS_S1_V]        = s_grp_v[1];
    bus[KDY_ISS_S1_BASE+:6]  = 6'(s_grp_base[1]);
    bus[KDY_ISS_S1_CNT+:5]   = 5'(s_grp_cnt[1]);
    bus[KDY_ISS_S2_V]        = s_grp_v[2];
    bus[KDY_ISS_S2_BASE+:6]  = 6'(s_grp_base[2]);
    bus[KDY_ISS_S2_CNT+:5]   = 5'(s_grp_cnt[2]);
    bus[KDY_ISS_S3_V]        = s_grp_v[3];
    bus[KDY_ISS_S3_BASE+:6]  = 6'(s_grp_base[3]);
    bus[KDY_ISS_S3_CNT+:5]   = 5'(s_grp_cnt[3]);
    bus[KDY_ISS_V0_V]        = s_grp_v[4];
    // Keep every destination contiguous; segment rows are checked at the top level
    bus[KDY_ISS_MEM_NF+:3]   = 3'd0;
    return bus;
  endfunction

  // Pick a live entry of the given pipes, -1 when none
  function automatic int pick_live(input bit want_alu, input bit want_ldu, input bit want_stu,
                                   input bit need_xlt);
    int cand[$];
    for (int e = 0; e < Depth; e++) begin
      if (!is_live(e)) continue;
      if (need_xlt && !entry[e].xlt) continue;
      if ((want_alu && entry[e].pipe == KDY_PIPE_ALU) || (want_ldu && entry[e].pipe == KDY_PIPE_LDU) ||
          (want_stu && entry[e].pipe == KDY_PIPE_STU))
        cand.push_back(e);
    end
    if (cand.size() == 0) return -1;
    return cand[pick(cand.size())];
  endfunction

  // Pick a live entry of one pipe, -1 when none
  function automatic int pick_live_pipe(input bit [2:0] pipe);
    int cand[$];
    for (int e = 0; e < Depth; e++) begin
      if (is_live(e) && entry[e].pipe == pipe) cand.push_back(e);
    end
    if (cand.size() == 0) return -1;
    return cand[pick(cand.size())];
  endfunction

  // Pick the entry that asks an age port, mostly one of the asking class.
  // -1 stands for the ID about to be allocated.
  function automatic int pick_asker(input bit for_fpu);
    int own[$];
    int any[$];
    for (int e = 0; e < Depth; e++) begin
      if (!entry[e].valid) continue;
      any.push_back(e);
      if (for_fpu ? entry[e].pipe == KDY_PIPE_FPU : entry[e].fp_red) own.push_back(e);
    end
    if (own.size() > 0 && chance(70)) return own[pick(own.size())];
    if (any.size() > 0 && chance(80)) return any[pick(any.size())];
    return -1;
  endfunction

  function automatic bit [3:0] asker_id(input int asker);
    return asker < 0 ? 4'(alloc_ptr) : entry[asker].id;
  endfunction

  function automatic longint asker_age(input int asker);
    return asker < 0 ? next_age : entry[asker].age;
  endfunction

  // Drive one cycle of stimulus
  task automatic drive();
    int idx;
    bit vector;

    // Responses
    rsp_ready_i = chance(p_ready);

    // Issue under the dispatch gate
    if (kill_wait > 0) begin
      kill_wait--;
      if (kill_wait == 0) trap_block = 0;
    end
    s_issue = 0;
    if (!in_xlt && !trap_block && seq_rq_room_o && chance(p_issue)) begin
      if (chance(p_none)) s_pipe = KDY_PIPE_NONE;
      else if (chance(p_mem)) s_pipe = chance(50) ? KDY_PIPE_LDU : KDY_PIPE_STU;
      else if (chance(p_fp)) s_pipe = chance(50) ? KDY_PIPE_FPU : KDY_PIPE_PRM;
      else s_pipe = KDY_PIPE_ALU;
      vector  = s_pipe != KDY_PIPE_NONE;
      s_issue = !vector || seq_ift_room_o;
      s_late  = chance(s_pipe == KDY_PIPE_ALU ? p_late : 20);

      // Set FP_RED on other pipes too, where the sequencer must ignore it.
      // The FP and permute pipes cannot complete a late response yet.
      s_fp_red = chance(s_pipe == KDY_PIPE_PRM ? 60 : 30);
      if (s_pipe == KDY_PIPE_FPU || s_pipe == KDY_PIPE_PRM) s_late = 0;
      s_kind  = vector ? KDY_RSP_DONE : 2'(pick(2));
      if (!vector && chance(p_trap)) s_kind = KDY_RSP_TRAP;
      s_data   = {rnd(), rnd()};
      s_cause  = 5'(pick(32));
      s_vstart = 8'(pick(256));
      for (int g = 0; g <= Groups; g++) begin
        draw_group(s_grp_v[g], s_grp_base[g], s_grp_cnt[g], g == GrpDst ? 85 : 60);
      end
      s_grp_base[4] = 0;
      s_grp_cnt[4]  = 2;
    end
    dsp_iss_valid_i      = s_issue;
    dsp_iss_bus_i        = pack_bus();
    dsp_iss_rsp_kind_i   = s_kind;
    dsp_iss_rsp_data_i   = s_data;
    dsp_iss_rsp_cause_i  = s_cause;
    dsp_iss_rsp_vstart_i = s_vstart;

    // Translation outcome of the one memory instruction in flight
    adr_xlt_done_i       = in_xlt && chance(p_xlt);
    adr_xlt_id_i         = entry[xlt_idx].id;
    adr_xlt_trap_i       = chance(p_trap);
    adr_xlt_trim_i       = !adr_xlt_trap_i && chance(20);
    adr_xlt_cause_i      = 5'(pick(32));
    adr_xlt_tval_i       = {rnd(), rnd()};
    adr_xlt_elem_i       = 8'(pick(256));

    // Pipe completions, memory ones only after translation
    for (int k = 0; k < Dones; k++) begin
      if (k == DoneFpu) idx = pick_live_pipe(KDY_PIPE_FPU);
      else if (k == DonePrm) idx = pick_live_pipe(KDY_PIPE_PRM);
      else idx = pick_live(k == 0, k == 1, k == 2, k != 0);
      s_done[k]     = idx >= 0 && chance(p_done);
      s_done_idx[k] = idx < 0 ? 0 : idx;
    end
    s_vxsat          = chance(30);
    alu_done_valid_i = s_done[0];
    alu_done_id_i    = entry[s_done_idx[0]].id;
    alu_done_vxsat_i = s_vxsat;
    ldu_done_valid_i = s_done[1];
    ldu_done_id_i    = entry[s_done_idx[1]].id;
    stu_done_valid_i = s_done[2];
    stu_done_id_i    = entry[s_done_idx[2]].id;
    fpu_done_valid_i = s_done[DoneFpu];
    fpu_done_id_i    = entry[s_done_idx[DoneFpu]].id;
    prm_done_valid_i = s_done[DonePrm];
    prm_done_id_i    = entry[s_done_idx[DonePrm]].id;

    // Progress updates: alu dst, ldu dst, alu src, stu src, adr src
    for (int u = 0; u < 5; u++) begin
      case (u)
        0: idx = pick_live(1, 0, 0, 0);
        1: idx = pick_live(0, 1, 0, 0);
        2: idx = pick_live(1, 0, 0, 0);
        3: idx = pick_live(0, 0, 1, 0);
        default: idx = pick_live(0, 1, 1, 0);
      endcase
      s_upd[u]     = idx >= 0 && chance(p_upd);
      s_upd_idx[u] = idx < 0 ? 0 : idx;
      s_upd_grp[u] = '0;
      for (int g = 0; g <= Groups; g++) begin
        int prog;
        prog = entry[s_upd_idx[u]].grp_prog[g] + pick(4);
        if (prog > entry[s_upd_idx[u]].grp_cnt[g]) prog = entry[s_upd_idx[u]].grp_cnt[g];
        s_upd_prog[u][g] = prog;
      end
      case (u)
        0, 1: s_upd_grp[u][GrpDst] = 1'b1;
        2: s_upd_grp[u][4:1] = 4'(pick(16));
        3: s_upd_grp[u][3] = 1'b1;
        default: begin
          s_upd_grp[u][2] = chance(50);
          s_upd_grp[u][4] = chance(70);
        end
      endcase
      if (s_upd_grp[u] == '0) s_upd[u] = 0;
    end
    alu_dst_upd_valid_i = s_upd[0];
    alu_dst_upd_id_i    = entry[s_upd_idx[0]].id;
    alu_dst_upd_prog_i  = 5'(s_upd_prog[0][GrpDst]);
    ldu_dst_upd_valid_i = s_upd[1];
    ldu_dst_upd_id_i    = entry[s_upd_idx[1]].id;
    ldu_dst_upd_prog_i  = 5'(s_upd_prog[1][GrpDst]);
    alu_src_upd_valid_i = s_upd[2] ? s_upd_grp[2][4:1] : 4'b0;
    alu_src_upd_id_i    = entry[s_upd_idx[2]].id;
    stu_src_upd_valid_i = s_upd[3];
    stu_src_upd_id_i    = entry[s_upd_idx[3]].id;
    stu_src_upd_prog_i  = 5'(s_upd_prog[3][3]);
    adr_src_upd_valid_i = s_upd[4] ? s_upd_grp[4][4:1] : 4'b0;
    adr_src_upd_id_i    = entry[s_upd_idx[4]].id;
    for (int g = 1; g <= Groups; g++) begin
      alu_src_upd_prog_i[(g-1)*5+:5] = 5'(s_upd_prog[2][g]);
      adr_src_upd_prog_i[(g-1)*5+:5] = 5'(s_upd_prog[4][g]);
    end

    // Check requests on live IDs
    for (int p = 0; p < Ports; p++) begin
      int eg;
      idx = pick_live(1, 1, 1, 0);
      chk_valid_i[p] = idx >= 0 && chance(85);
      if (idx < 0) idx = 0;
      chk_id_i[p*4+:4] = entry[idx].id;
      eg = pick(narrow_regs ? 24 : 64);
      if (chance(60)) begin
        int other = pick(Depth);
        int g = pick(Groups + 1);
        if (entry[other].valid && entry[other].grp_v[g]) begin
          eg = entry[other].grp_base[g] + entry[other].grp_prog[g] + pick(3) - 1;
          if (eg < 0) eg = 0;
          if (eg > 63) eg = 63;
        end
      end
      chk_eg_i[p*6+:6] = 6'(eg);
      chk_write_i[p]   = chance(40);
    end

    // Age checks
    s_fpu_asker  = pick_asker(1);
    s_prm_asker  = pick_asker(0);
    fpu_age_id_i = asker_id(s_fpu_asker);
    prm_age_id_i = asker_id(s_prm_asker);
  endtask

  // Compare every output with the reference before the edge
  task automatic check();
    bit exp_valid;
    int lc;

    lc = live_count();
    if (seq_ift_room_o !== (lc < Depth))
      fail($sformatf("ift room %0b with %0d entries", seq_ift_room_o, lc));
    if (seq_ift_empty_o !== (lc == 0))
      fail($sformatf("ift empty %0b with %0d entries", seq_ift_empty_o, lc));
    if (seq_rq_room_o !== (rspq.size() < RqDepth)) fail("rq room");
    if (seq_idle_o !== (lc == 0 && rspq.size() == 0)) fail("idle");
    if (seq_iss_id_o !== 4'(alloc_ptr))
      fail($sformatf("issue id %0h, expected %0h", seq_iss_id_o, 4'(alloc_ptr)));
    if (seq_alu_valid_o !== (s_issue && s_pipe == KDY_PIPE_ALU)) fail("alu route");
    if (seq_ldu_valid_o !== (s_issue && s_pipe == KDY_PIPE_LDU)) fail("ldu route");
    if (seq_stu_valid_o !== (s_issue && s_pipe == KDY_PIPE_STU)) fail("stu route");
    if (seq_adr_valid_o !== (s_issue && (s_pipe == KDY_PIPE_LDU || s_pipe == KDY_PIPE_STU)))
      fail("adr route");
    if (seq_vxsat_set_o !== (alu_done_valid_i && alu_done_vxsat_i)) fail("vxsat set");

    // Response at the head
    exp_valid = rspq.size() > 0 && rspq[0].final_out;
    if (rsp_valid_o !== exp_valid)
      fail($sformatf("rsp_valid %0b, expected %0b", rsp_valid_o, exp_valid));
    if (exp_valid) begin
      if (rsp_fflags_o !== 5'd0) fail("fflags");
      if (rsp_kind_o !== rspq[0].kind)
        fail($sformatf("rsp kind %0d, expected %0d", rsp_kind_o, rspq[0].kind));
      if (rsp_vxsat_o !== rspq[0].vxsat) fail("rsp vxsat");
      if (rspq[0].kind == KDY_RSP_SCALAR && rsp_scalar_o !== rspq[0].data) fail("rsp scalar");
      if (rspq[0].kind == KDY_RSP_TRAP &&
          (rsp_cause_o !== rspq[0].cause || rsp_tval_o !== rspq[0].tval || rsp_vstart_o !== rspq[0].vstart)) begin
        fail("rsp trap fields");
      end
    end

    // Scoreboard answers
    for (int p = 0; p < Ports; p++) begin
      bit exp_ok;
      int idx;
      idx = int'(chk_id_i[p*4+:3]);
      exp_ok = expect_ok(chk_valid_i[p], idx, int'(chk_eg_i[p*6+:6]), chk_write_i[p]);
      if (chk_ok_o[p] !== exp_ok) begin
        fail($sformatf(
             "port %0d id %0h eg %0d write %0b: ok %0b, expected %0b",
             p,
             chk_id_i[p*4+:4],
             chk_eg_i[p*6+:6],
             chk_write_i[p],
             chk_ok_o[p],
             exp_ok
             ));
      end
      if (chk_valid_i[p] && !exp_ok) begin
        if (chk_write_i[p]) n_block_write++;
        else n_block_read++;
      end
      if (chk_valid_i[p] && exp_ok) n_ok++;
    end

    check_age(1, s_fpu_asker, fpu_age_ok_o);
    check_age(0, s_prm_asker, prm_age_ok_o);
  endtask

  // Compare one age port and count the cases that tell the rules apart
  task automatic check_age(input bit for_fpu, input int asker, input logic ok);
    bit exp_ok;
    bit [3:0] id;
    longint age;

    id     = asker_id(asker);
    age    = asker_age(asker);
    exp_ok = expect_age_ok(age, for_fpu);
    if (ok !== exp_ok) begin
      fail($sformatf("%s age port id %0h: ok %0b, expected %0b", for_fpu ? "fpu" : "prm", id, ok,
                     exp_ok));
    end

    if (!exp_ok) begin
      if (for_fpu) n_fpu_age_wait++;
      else n_prm_age_wait++;
      for (int e = 0; e < Depth; e++) begin
        if (is_live(e) && entry[e].age < age && waits_for(e, for_fpu) && entry[e].id[3] != id[3]) begin
          n_age_wrap_wait++;
          break;
        end
      end
    end else begin
      for (int e = 0; e < Depth; e++) begin
        if (!is_live(e)) continue;
        if (for_fpu && entry[e].age < age && entry[e].pipe == KDY_PIPE_PRM) begin
          n_fpu_age_past_prm++;
          break;
        end
        if (!for_fpu && entry[e].age > age && entry[e].pipe == KDY_PIPE_FPU) begin
          n_prm_age_past_young++;
          break;
        end
      end
    end
  endtask

  // Apply the edge to the reference
  task automatic step();
    int free_idx;
    bit free_now;
    int idx;

    free_idx = free_ptr % Depth;
    free_now = entry[free_idx].valid && entry[free_idx].done;

    // Pop the head
    if (rsp_valid_o && rsp_ready_i) begin
      if (rspq[0].kind == KDY_RSP_TRAP) kill_wait = 1 + pick(4);
      void'(rspq.pop_front());
      n_rsp++;
    end

    // Count done entries behind an older live one
    for (int k = 0; k < Dones; k++) begin
      if (s_done[k]) begin
        for (int e = 0; e < Depth; e++) begin
          if (is_live(e) && entry[e].age < entry[s_done_idx[k]].age) begin
            n_ooo_done++;
            break;
          end
        end
      end
    end

    // Complete, update and translate
    for (int k = 0; k < Dones; k++) begin
      if (s_done[k]) begin
        idx = s_done_idx[k];
        if (k == DoneFpu || k == DonePrm) n_fp_done++;
        if (k == 0 && entry[idx].late) begin
          foreach (rspq[i]) begin
            if (rspq[i].tag == entry[idx].tag) begin
              rspq[i].final_out = 1;
              rspq[i].vxsat = s_vxsat;
            end
          end
          n_late++;
        end
        entry[idx].done = 1;
      end
    end
    for (int u = 0; u < 5; u++) begin
      if (s_upd[u]) begin
        for (int g = 0; g <= Groups; g++) begin
          if (s_upd_grp[u][g]) entry[s_upd_idx[u]].grp_prog[g] = s_upd_prog[u][g];
        end
      end
    end
    if (adr_xlt_done_i) begin
      foreach (rspq[i]) begin
        if (rspq[i].tag == entry[xlt_idx].tag) begin
          if (i > 0 && !rspq[0].final_out) n_late_mem_wait++;
          rspq[i].final_out = 1;
          rspq[i].kind = adr_xlt_trap_i ? KDY_RSP_TRAP : KDY_RSP_DONE;
          rspq[i].cause = adr_xlt_cause_i;
          rspq[i].tval = adr_xlt_tval_i;
          rspq[i].vstart = adr_xlt_elem_i;
        end
      end
      entry[xlt_idx].xlt = 1;
      in_xlt = 0;
      if (adr_xlt_trap_i) begin
        trap_block = 1;
        n_xlt_trap++;
      end
    end

    // Free the oldest done entry
    if (free_now) begin
      entry[free_idx].valid = 0;
      free_ptr = (free_ptr + 1) % 16;
    end

    // Issue
    if (s_issue) begin
      rsp_t r;
      r.tag = next_tag;
      r.kind = s_kind;
      r.data = s_data;
      r.cause = s_cause;
      r.tval = s_data;
      r.vstart = s_vstart;
      r.vxsat = 0;
      r.final_out = s_pipe == KDY_PIPE_NONE ||
          (s_pipe != KDY_PIPE_LDU && s_pipe != KDY_PIPE_STU && !s_late);
      rspq.push_back(r);
      if (s_pipe == KDY_PIPE_NONE && s_kind == KDY_RSP_TRAP) trap_block = 1;
      if (s_pipe != KDY_PIPE_NONE) begin
        idx = alloc_ptr % Depth;
        entry[idx].valid = 1;
        entry[idx].done  = 0;
        entry[idx].id    = 4'(alloc_ptr);
        entry[idx].age   = next_age;
        entry[idx].pipe  = s_pipe;
        entry[idx].fp_red = s_pipe == KDY_PIPE_PRM && s_fp_red;
        entry[idx].late  = s_pipe == KDY_PIPE_ALU && s_late;
        entry[idx].xlt   = 0;
        entry[idx].tag   = next_tag;
        for (int g = 0; g <= Groups; g++) begin
          entry[idx].grp_v[g]    = s_grp_v[g];
          entry[idx].grp_base[g] = s_grp_base[g];
          entry[idx].grp_cnt[g]  = s_grp_cnt[g];
          entry[idx].grp_prog[g] = 0;
        end
        if (s_pipe == KDY_PIPE_LDU || s_pipe == KDY_PIPE_STU) begin
          in_xlt  = 1;
          xlt_idx = idx;
        end
        if (alloc_ptr == 15) n_wrap++;
        alloc_ptr = (alloc_ptr + 1) % 16;
        next_age++;
      end
      next_tag++;
      n_issue++;
      if (last_issue) n_b2b++;
    end
    last_issue = s_issue;
  endtask

  // One traffic phase: its length, a reset under traffic before it, and the knobs
  typedef struct {
    string name;
    int    cycles;
    bit    reset_first;
    int    issue;
    int    ready;
    int    done;
    int    xlt;
    int    upd;
    int    none;
    int    mem;
    int    fp;
    int    late;
    int    trap;
    bit    narrow;
  } phase_t;

  // The phases are queued and run from one place, because the Verilator
  // build expands every call of run in full
  phase_t phases[$];

  // Queue one phase
  function automatic void add_phase(input string name, input int cycles, input bit reset_first,
                                    input int issue, input int ready, input int done, input int xlt,
                                    input int upd, input int none, input int mem, input int fp,
                                    input int late, input int trap, input bit narrow);
    phase_t phase;
    phase.name = name;
    phase.cycles = cycles;
    phase.reset_first = reset_first;
    phase.issue = issue;
    phase.ready = ready;
    phase.done = done;
    phase.xlt = xlt;
    phase.upd = upd;
    phase.none = none;
    phase.mem = mem;
    phase.fp = fp;
    phase.late = late;
    phase.trap = trap;
    phase.narrow = narrow;
    phases.push_back(phase);
  endfunction

  task automatic set_phase(input phase_t phase);
    p_issue = phase.issue;
    p_ready = phase.ready;
    p_done = phase.done;
    p_xlt = phase.xlt;
    p_upd = phase.upd;
    p_none = phase.none;
    p_mem = phase.mem;
    p_fp = phase.fp;
    p_late = phase.late;
    p_trap = phase.trap;
    narrow_regs = phase.narrow;
    $display("[%0t] phase %s", $time, phase.name);
  endtask

  task automatic run(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk_i);
      drive();
      #1;
      check();
      if (live_count() == Depth) n_full_cycles++;
      if (rspq.size() == RqDepth) n_rq_full_cycles++;
      @(posedge clk_i);
      step();
    end
  endtask

  // Reset in the middle of traffic and issue in the first cycle after it
  task automatic reset_under_traffic();
    @(negedge clk_i);
    rst_ni = 1'b0;
    #1;
    if (rsp_valid_o !== 1'b0 || seq_ift_empty_o !== 1'b1 || seq_idle_o !== 1'b1) begin
      fail("outputs not quiet in reset");
    end
    model_reset();
    n_resets++;

    // Release just after an edge, so the next edge already carries traffic
    @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    $display("[%0t] reset released under traffic", $time);
  endtask

  task automatic idle_inputs();
    dsp_iss_valid_i = 0;
    dsp_iss_bus_i = '0;
    dsp_iss_rsp_kind_i = 0;
    dsp_iss_rsp_data_i = 0;
    dsp_iss_rsp_cause_i = 0;
    dsp_iss_rsp_vstart_i = 0;
    rsp_ready_i = 0;
    chk_valid_i = 0;
    chk_id_i = 0;
    chk_eg_i = 0;
    chk_write_i = 0;
    alu_dst_upd_valid_i = 0;
    alu_dst_upd_id_i = 0;
    alu_dst_upd_prog_i = 0;
    ldu_dst_upd_valid_i = 0;
    ldu_dst_upd_id_i = 0;
    ldu_dst_upd_prog_i = 0;
    alu_src_upd_valid_i = 0;
    alu_src_upd_id_i = 0;
    alu_src_upd_prog_i = 0;
    stu_src_upd_valid_i = 0;
    stu_src_upd_id_i = 0;
    stu_src_upd_prog_i = 0;
    adr_src_upd_valid_i = 0;
    adr_src_upd_id_i = 0;
    adr_src_upd_prog_i = 0;
    alu_done_valid_i = 0;
    alu_done_id_i = 0;
    alu_done_vxsat_i = 0;
    ldu_done_valid_i = 0;
    ldu_done_id_i = 0;
    stu_done_valid_i = 0;
    stu_done_id_i = 0;
    fpu_done_valid_i = 0;
    fpu_done_id_i = 0;
    prm_done_valid_i = 0;
    prm_done_id_i = 0;
    fpu_age_id_i = 0;
    prm_age_id_i = 0;
    adr_xlt_done_i = 0;
    adr_xlt_id_i = 0;
    adr_xlt_trap_i = 0;
    adr_xlt_cause_i = 0;
    adr_xlt_tval_i = 0;
    adr_xlt_elem_i = 0;
    adr_xlt_trim_i = 0;
  endtask

  task automatic require(input string what, input int count, input int least);
    $display("  %-34s %0d", what, count);
    if (count < least) $fatal(1, "tb_seq: too few %s (%0d, need %0d)", what, count, least);
  endtask

  initial begin
    // Run on past mismatches with +keep_going, to see what the assertions catch.
    // Take another seed with +seed=N.
    keep_going = $test$plusargs("keep_going");
    if ($value$plusargs("seed=%d", seed) && seed != 0) rng_state = seed;
    $display("seed %0d", rng_state);
    idle_inputs();
    model_reset();
    next_age = 0;
    next_tag = 0;
    for (int e = 0; e < Depth; e++) begin
      entry[e].id = 0;
      for (int g = 0; g <= Groups; g++) begin
        entry[e].grp_v[g] = 0;
        entry[e].grp_base[g] = 0;
        entry[e].grp_cnt[g] = 0;
        entry[e].grp_prog[g] = 0;
      end
    end
    s_issue = 0;
    s_pipe  = 0;
    s_fp_red = 0;
    s_fpu_asker = -1;
    s_prm_asker = -1;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    $display("[%0t] reset released", $time);

    //        name, cycles, reset, issue, ready, done, xlt, upd, none, mem, fp, late, trap, narrow
    add_phase("back-to-back", 2000, 0, 100, 100, 60, 80, 60, 20, 20, 15, 10, 0, 0);
    add_phase("table full", 4000, 0, 90, 90, 3, 50, 40, 10, 25, 15, 20, 0, 1);
    add_phase("late memory", 6000, 0, 80, 70, 20, 8, 50, 25, 45, 10, 40, 2, 1);
    add_phase("response backpressure", 6000, 0, 90, 15, 40, 40, 50, 30, 30, 15, 30, 1, 0);
    add_phase("FP lanes", 6000, 0, 90, 80, 15, 40, 50, 10, 15, 75, 20, 0, 1);
    add_phase("after reset", Cycles / 4, 1, 100, 80, 30, 30, 50, 20, 30, 20, 20, 1, 1);
    add_phase("random mix", Cycles / 2, 1, 70, 70, 25, 30, 50, 20, 30, 25, 25, 1, 1);
    add_phase("drain", 300, 0, 0, 100, 100, 100, 50, 20, 30, 25, 25, 0, 1);

    // Run the phases
    foreach (phases[index]) begin
      if (phases[index].reset_first) reset_under_traffic();
      set_phase(phases[index]);
      run(phases[index].cycles);
    end
    if (rspq.size() != 0 || live_count() != 0 || seq_idle_o !== 1'b1) fail("did not drain");

    if (errors > 0) $fatal(1, "tb_seq: %0d mismatches", errors);

    $display("coverage:");
    require("instructions issued", n_issue, 10000);
    require("responses", n_rsp, 10000);
    require("ID wraps", n_wrap, 200);
    require("cycles with the table full", n_full_cycles, 500);
    require("cycles with the queue full", n_rq_full_cycles, 100);
    require("back-to-back issues", n_b2b, 2000);
    require("blocked reads", n_block_read, 1000);
    require("blocked writes", n_block_write, 1000);
    require("released checks", n_ok, 1000);
    require("dones out of program order", n_ooo_done, 500);
    require("memory final behind an older one", n_late_mem_wait, 100);
    require("translation traps", n_xlt_trap, 20);
    require("late responses", n_late, 500);
    require("resets under traffic", n_resets, 2);
    require("FP and permute dones", n_fp_done, 2000);
    require("FP-pipe checks held by a reduction", n_fpu_age_wait, 2000);
    require("reduction checks held by FP", n_prm_age_wait, 2000);
    require("FP checks past a plain permute", n_fpu_age_past_prm, 500);
    require("reduction checks past a younger FP", n_prm_age_past_young, 500);
    require("age checks held across the ID wrap", n_age_wrap_wait, 500);
    $display("tb_seq PASS");
    $finish;
  end

endmodule
