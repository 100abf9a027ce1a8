// Load unit

module kdy_ldu (
    clk_i,
    rst_ni,
    seq_ldu_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    ldu_room_o,
    adr_req_valid_i,
    adr_req_store_i,
    ldu_req_ready_o,
    adr_req_id_i,
    adr_req_line_i,
    adr_req_be_i,
    adr_req_dst_off_i,
    adr_req_pitch_i,
    adr_req_rev_i,
    adr_req_last_i,
    stu_stt_valid_i,
    stu_stt_gen_i,
    stu_stt_line_i,
    ldu_lrq_valid_o,
    ldu_lrq_gen_o,
    ldu_lrq_line_o,
    ldu_lrq_prev_o,
    ldu_ar_valid_o,
    axi_ar_ready_i,
    ldu_ar_addr_o,
    ldu_ar_size_o,
    ldu_ar_len_o,
    ldu_ar_prot_o,
    axi_rd_valid_i,
    axi_rd_data_i,
    axi_rd_last_i,
    ldu_rd_ready_o,
    ldu_chk_valid_o,
    ldu_chk_id_o,
    ldu_chk_eg_o,
    ldu_chk_write_o,
    ldu_chk_ok_i,
    ldu_wr_req_o,
    ldu_wr_eg_o,
    ldu_wr_data_o,
    ldu_wr_be_o,
    ldu_wr_gnt_i,
    ldu_dst_upd_valid_o,
    ldu_dst_upd_id_o,
    ldu_dst_upd_prog_o,
    ldu_done_valid_o,
    ldu_done_id_o,
    ldu_idle_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire seq_ldu_valid_i;
  input wire [KDY_IFT_ID_W-1:0] seq_iss_id_i;
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  output wire ldu_room_o;
  input wire adr_req_valid_i;
  input wire adr_req_store_i;
  output wire ldu_req_ready_o;
  input wire [KDY_IFT_ID_W-1:0] adr_req_id_i;
  input wire [KDY_LINE_W-1:0] adr_req_line_i;
  input wire [KDY_LINE_BYTES-1:0] adr_req_be_i;
  input wire [KDY_DOFF_W-1:0] adr_req_dst_off_i;
  input wire [KDY_PITCH_W-1:0] adr_req_pitch_i;
  input wire adr_req_rev_i;
  input wire adr_req_last_i;
  input wire [KDY_STT_DEPTH-1:0] stu_stt_valid_i;
  input wire [KDY_STT_DEPTH-1:0] stu_stt_gen_i;
  input wire [KDY_STT_DEPTH*KDY_LINE_W-1:0] stu_stt_line_i;
  output wire [KDY_LRQ_DEPTH-1:0] ldu_lrq_valid_o;
  output wire [KDY_LRQ_DEPTH-1:0] ldu_lrq_gen_o;
  output wire [KDY_LRQ_DEPTH*KDY_LINE_W-1:0] ldu_lrq_line_o;
  output wire [KDY_LRQ_DEPTH*KDY_LINE_W-1:0] ldu_lrq_prev_o;
  output wire ldu_ar_valid_o;
  input wire axi_ar_ready_i;
  output wire [KDY_PA_W-1:0] ldu_ar_addr_o;
  output wire [2:0] ldu_ar_size_o;
  output wire [1:0] ldu_ar_len_o;
  output wire [2:0] ldu_ar_prot_o;
  input wire axi_rd_valid_i;
  input wire [KDY_AXI_DATA_W-1:0] axi_rd_data_i;
  input wire axi_rd_last_i;
  output wire ldu_rd_ready_o;
  output wire ldu_chk_valid_o;
  output wire [KDY_IFT_ID_W-1:0] ldu_chk_id_o;
  output wire [KDY_EG_W-1:0] ldu_chk_eg_o;
  output wire ldu_chk_write_o;
  input wire ldu_chk_ok_i;
  output wire ldu_wr_req_o;
  output wire [KDY_EG_W-1:0] ldu_wr_eg_o;
  output wire [KDY_DLEN-1:0] ldu_wr_data_o;
  output wire [KDY_EG_BYTES-1:0] ldu_wr_be_o;
  input wire ldu_wr_gnt_i;
  output wire ldu_dst_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] ldu_dst_upd_id_o;
  output wire [KDY_EGCNT_W-1:0] ldu_dst_upd_prog_o;
  output wire ldu_done_valid_o;
  output wire [KDY_IFT_ID_W-1:0] ldu_done_id_o;
  output wire ldu_idle_o;

  localparam IQ_DEPTH = KDY_PQ_MEM_DEPTH;
  localparam IQ_W = 2;
  localparam LRQ_N = KDY_LRQ_DEPTH;
  localparam LRQ_W = KDY_LRQ_IDX_W;
  localparam LINE_W = KDY_LINE_W;

  genvar gi;
  integer i;

  // Instruction queue
  reg [IQ_DEPTH-1:0] iq_valid_q;
  reg [IQ_DEPTH-1:0] iq_last_q;
  reg [IQ_W-1:0] iq_tail_q;
  reg [IQ_W-1:0] iq_req_q;
  reg [IQ_W-1:0] iq_head_q;
  reg [3:0] iq_id_q[0:IQ_DEPTH-1];
  reg [5:0] iq_base_q[0:IQ_DEPTH-1];
  reg [4:0] iq_first_q[0:IQ_DEPTH-1];
  reg [4:0] iq_end_q[0:IQ_DEPTH-1];
  reg [1:0] iq_eew_q[0:IQ_DEPTH-1];
  reg [IQ_DEPTH-1:0] iq_priv_q;
  reg [IQ_DEPTH-1:0] iq_row_q;
  reg [KDY_PITCH_W-1:0] iq_pitch_q[0:IQ_DEPTH-1];
  reg [IQ_DEPTH-1:0] iq_elem_q;
  reg [2:0] iq_nf_q[0:IQ_DEPTH-1];
  reg [1:0] iq_fshift_q[0:IQ_DEPTH-1];

  // Decode the issue bus
  wire [2:0] iss_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  wire [2:0] iss_nf = dsp_iss_bus_i[KDY_ISS_MEM_NF+:3];
  wire iss_index;
  wire iss_seg;
  wire [1:0] iss_eew;
  wire [1:0] iss_fshift;

  kdy_lsu_shape u_shape (
      .dsp_iss_bus_i (dsp_iss_bus_i),
      .shape_index_o (iss_index),
      .shape_seg_o   (iss_seg),
      .shape_eew_o   (iss_eew),
      .shape_fshift_o(iss_fshift)
  );

  wire iss_elem = iss_seg || iss_index || (iss_mode == KDY_MEM_STRIDE);
  // Take the body end from MEM_EVL for whole-register and mask loads only
  wire iss_evl_sel = (iss_mode == KDY_MEM_WHOLE) || (iss_mode == KDY_MEM_MASK);
  wire [8:0]  iss_evl = iss_evl_sel ? dsp_iss_bus_i[KDY_ISS_MEM_EVL+:9] : dsp_iss_bus_i[KDY_ISS_VL+:9];
  wire [11:0] iss_start_byte = {4'd0, dsp_iss_bus_i[KDY_ISS_VSTART+:8]} << iss_eew;
  wire [11:0] iss_end_byte = ({3'd0, iss_evl} << iss_eew) - 12'd1;
  wire iss_fire = seq_ldu_valid_i & ~iq_valid_q[iq_tail_q];

  assign ldu_room_o = ~iq_valid_q[iq_tail_q];

  // Load request queue
  reg [     LRQ_N-1:0] lrq_valid_q;
  reg [     LRQ_N-1:0] lrq_gen_q;
  reg [     LRQ_N-1:0] lrq_one_q;
  reg [    LINE_W-1:0] lrq_line_q    [0:LRQ_N-1];
  reg [    LINE_W-1:0] lrq_prev_q    [0:LRQ_N-1];
  reg [          63:0] lrq_be_q      [0:LRQ_N-1];
  reg [KDY_DOFF_W-1:0] lrq_off_q     [0:LRQ_N-1];
  reg [     LRQ_N-1:0] lrq_rev_q;
  reg [     LRQ_N-1:0] lrq_rev_lo_q;
  reg [      IQ_W-1:0] lrq_slot_q    [0:LRQ_N-1];
  reg [     LRQ_N-1:0] lrq_st_wait_q;
  reg [     LRQ_W-1:0] lrq_st_idx_q  [0:LRQ_N-1];
  reg [     LRQ_N-1:0] lrq_st_gen_q;
  reg [     LRQ_N-1:0] lrq_ld_wait_q;
  reg [     LRQ_W-1:0] lrq_ld_idx_q  [0:LRQ_N-1];
  reg [     LRQ_N-1:0] lrq_ld_gen_q;
  reg [     LRQ_W-1:0] lrq_tail_q;
  reg [     LRQ_W-1:0] lrq_head_q;
  reg [       LRQ_W:0] lrq_count_q;

  generate
    for (gi = 0; gi < LRQ_N; gi = gi + 1) begin : g_lrq_view
      assign ldu_lrq_line_o[gi*LINE_W+:LINE_W] = lrq_line_q[gi];
      assign ldu_lrq_prev_o[gi*LINE_W+:LINE_W] = lrq_prev_q[gi];
    end
  endgenerate

  assign ldu_lrq_valid_o = lrq_valid_q;
  assign ldu_lrq_gen_o   = lrq_gen_q;

  // Accept line requests
  wire req_slot_ok = iq_valid_q[iq_req_q] & ~iq_last_q[iq_req_q];
  // A full queue takes a request in the cycle its head entry frees, and an empty
  // request needs no entry at all
  wire lrq_free_now;
  assign ldu_req_ready_o = req_slot_ok & (~lrq_count_q[LRQ_W] | lrq_free_now | ~|adr_req_be_i);
  wire req_fire = adr_req_valid_i & ~adr_req_store_i & ldu_req_ready_o;
  wire req_alloc = req_fire & (|adr_req_be_i);

  // Test for at most one set chunk with a tree of set and repeated flags, to keep
  // a borrow chain across all 64 chunks off the request path
  function automatic one_chunk;
    input [63:0] chunks;
    reg [63:0] seen;
    reg [63:0] twice;
    integer step;
    integer node;
    begin
      seen  = chunks;
      twice = 64'd0;
      for (step = 0; step < 6; step = step + 1) begin
        for (node = 0; node < 32; node = node + 1) begin
          twice[node] = twice[2*node] | twice[2*node+1] | (seen[2*node] & seen[2*node+1]);
          seen[node]  = seen[2*node] | seen[2*node+1];
        end
      end
      one_chunk = ~twice[0];
    end
  endfunction

  // Mark a request whose bytes form one aligned chunk no wider than EEW, which the
  // split reads as a single burst. Touching one element-sized block is not enough,
  // because a misaligned piece of three bytes in one quad takes two bursts.
  reg [31:0] req_pairs;
  reg [15:0] req_quads;
  reg [7:0] req_octets;
  reg [31:0] req_pairs_full;
  reg [15:0] req_quads_full;
  reg [7:0] req_octets_full;
  reg req_one;
  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      req_pairs[i]      = |adr_req_be_i[i*2+:2];
      req_pairs_full[i] = &adr_req_be_i[i*2+:2];
    end
    for (i = 0; i < 16; i = i + 1) begin
      req_quads[i]      = |adr_req_be_i[i*4+:4];
      req_quads_full[i] = &adr_req_be_i[i*4+:4];
    end
    for (i = 0; i < 8; i = i + 1) begin
      req_octets[i]      = |adr_req_be_i[i*8+:8];
      req_octets_full[i] = &adr_req_be_i[i*8+:8];
    end
    req_one = one_chunk(adr_req_be_i);
    if (iq_eew_q[iq_req_q] != 2'd0) begin
      req_one = req_one | (one_chunk({32'd0, req_pairs}) & (|req_pairs_full));
    end
    if (iq_eew_q[iq_req_q][1]) begin
      req_one = req_one | (one_chunk({48'd0, req_quads}) & (|req_quads_full));
    end
    if (iq_eew_q[iq_req_q] == 2'd3) begin
      req_one = req_one | (one_chunk({56'd0, req_octets}) & (|req_octets_full));
    end
  end

  // Note whether a reversed request places any byte in the lower of its two EGs.
  // Its lowest address lands highest, so its transfers arrive from the top EG
  // down, and each of them must name the lower EG to keep the assembly from
  // writing that EG before the rest of the request is in.
  wire [15:0] req_beat = adr_req_be_i[15:0] | adr_req_be_i[31:16] | adr_req_be_i[47:32] |
                         adr_req_be_i[63:48];
  wire [15:0] req_lo_lanes = 16'hffff >> adr_req_dst_off_i[3:0];
  reg [15:0] req_image;
  always @* begin
    for (i = 0; i < 16; i = i + 1) begin
      case (iq_eew_q[iq_req_q])
        2'd0: req_image[i] = req_beat[i^15];
        2'd1: req_image[i] = req_beat[i^14];
        2'd2: req_image[i] = req_beat[i^12];
        default: req_image[i] = req_beat[i^8];
      endcase
    end
  end
  wire req_rev_lo = |(req_image & req_lo_lanes);

  // Match older stores and loads of the same line. Within one instruction only a
  // repeated byte waits (zero stride, duplicate indices), so that two reads of a
  // byte are never in flight together.
  reg [LRQ_N-1:0] st_match;
  reg [LRQ_N-1:0] ld_match;
  always @* begin
    for (i = 0; i < LRQ_N; i = i + 1) begin
      st_match[i] = stu_stt_valid_i[i] & (stu_stt_line_i[i*LINE_W+:LINE_W] == adr_req_line_i);
      ld_match[i] = lrq_valid_q[i] & (lrq_line_q[i] == adr_req_line_i) &
                    ((lrq_slot_q[i] != iq_req_q) | (|(lrq_be_q[i] & adr_req_be_i)));
    end
  end

  wire [LRQ_W-1:0] stt_tail;
  wire [  LRQ_W:0] st_hit;
  wire [  LRQ_W:0] ld_hit;

  kdy_lsu_gen_tail #(
      .ENTRIES(LRQ_N),
      .INDEX_W(LRQ_W)
  ) u_stt_tail (
      .gen_i (stu_stt_gen_i),
      .tail_o(stt_tail)
  );

  kdy_lsu_youngest #(
      .ENTRIES(LRQ_N),
      .INDEX_W(LRQ_W)
  ) u_st_hit (
      .match_i   (st_match),
      .tail_i    (stt_tail),
      .youngest_o(st_hit)
  );

  kdy_lsu_youngest #(
      .ENTRIES(LRQ_N),
      .INDEX_W(LRQ_W)
  ) u_ld_hit (
      .match_i   (ld_match),
      .tail_i    (lrq_tail_q),
      .youngest_o(ld_hit)
  );

  // Release waits whose entry was freed or reused
  reg [LRQ_N-1:0] st_wait_next;
  reg [LRQ_N-1:0] ld_wait_next;
  always @* begin
    for (i = 0; i < LRQ_N; i = i + 1) begin
      st_wait_next[i] = lrq_st_wait_q[i] & stu_stt_valid_i[lrq_st_idx_q[i]] &
                        (stu_stt_gen_i[lrq_st_idx_q[i]] == lrq_st_gen_q[i]);
      ld_wait_next[i] = lrq_ld_wait_q[i] & lrq_valid_q[lrq_ld_idx_q[i]] &
                        (lrq_gen_q[lrq_ld_idx_q[i]] == lrq_ld_gen_q[i]);
    end
  end

  // Walk the entries into bursts and place the returned transfers
  wire [LRQ_W-1:0] gen_idx;
  wire [LRQ_W-1:0] rd_idx;
  wire win_valid;
  wire [127:0] win_data;
  wire [15:0] win_lo;
  wire [15:0] win_hi;
  wire [6:0] win_eg;
  wire [1:0] win_slot;
  wire wb_take;
  wire [IQ_W-1:0] gen_slot = lrq_slot_q[gen_idx];

  kdy_ldu_burst u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (req_alloc),
      .entry_idx_o   (gen_idx),
      .entry_wait_i  (lrq_st_wait_q[gen_idx] | lrq_ld_wait_q[gen_idx]),
      .entry_be_i    (lrq_be_q[gen_idx]),
      .entry_line_i  (lrq_line_q[gen_idx]),
      .entry_eew_i   (iq_eew_q[gen_slot]),
      .entry_priv_i  (iq_priv_q[gen_slot]),
      .entry_single_i(iq_elem_q[gen_slot] & lrq_one_q[gen_idx]),
      .ldu_ar_valid_o(ldu_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .ldu_ar_addr_o (ldu_ar_addr_o),
      .ldu_ar_size_o (ldu_ar_size_o),
      .ldu_ar_len_o  (ldu_ar_len_o),
      .ldu_ar_prot_o (ldu_ar_prot_o),
      .axi_rd_valid_i(axi_rd_valid_i),
      .axi_rd_data_i (axi_rd_data_i),
      .axi_rd_last_i (axi_rd_last_i),
      .rd_idx_o      (rd_idx),
      .rd_dst_off_i  (lrq_off_q[rd_idx]),
      .rd_rev_i      (lrq_rev_q[rd_idx]),
      .rd_rev_lo_i   (lrq_rev_lo_q[rd_idx]),
      .rd_eew_i      (iq_eew_q[lrq_slot_q[rd_idx]]),
      .rd_slot_i     (lrq_slot_q[rd_idx]),
      .ldu_rd_ready_o(ldu_rd_ready_o),
      .rd_free_o     (lrq_free_now),
      .win_take_i    (wb_take),
      .win_valid_o   (win_valid),
      .win_data_o    (win_data),
      .win_lo_o      (win_lo),
      .win_hi_o      (win_hi),
      .win_eg_o      (win_eg),
      .win_slot_o    (win_slot)
  );

  // Writeback of the oldest instruction
  reg             wb_started_q;
  reg  [     4:0] wb_cur_q;
  reg  [   127:0] asm0_data_q;
  reg  [    15:0] asm0_be_q;
  reg  [   127:0] asm1_data_q;
  reg  [    15:0] asm1_be_q;
  // Two-entry write queue. Its full flag, not the write grant, gates new pushes,
  // which keeps the grant out of the assembly and window controls.
  reg  [     1:0] wq_count_q;
  reg             wq_head_q;
  reg             wq_tail_q;
  reg  [     1:0] wq_last_q;
  reg  [     5:0] wq_eg_q                        [0:1];
  reg  [   127:0] wq_data_q                      [0:1];
  reg  [    15:0] wq_be_q                        [0:1];
  reg  [     3:0] wq_id_q                        [0:1];
  reg  [     4:0] wq_prog_q                      [0:1];
  wire            wr_valid = wq_count_q != 2'd0;
  wire            wr_last = wq_last_q[wq_head_q];
  reg  [     5:0] wr_eg_q;
  reg  [     3:0] wr_id_q;
  wire [     5:0] wr_eg = wr_eg_q;
  wire [     3:0] wr_id = wr_id_q;
  reg             done_valid_q;
  reg  [     3:0] done_id_q;

  wire [IQ_W-1:0] head = iq_head_q;
  reg             head_pending;
  always @* begin
    head_pending = 1'b0;
    for (i = 0; i < LRQ_N; i = i + 1) begin
      head_pending = head_pending | (lrq_valid_q[i] & (lrq_slot_q[i] == head));
    end
  end

  // Write-port answer and the EG expected at the next push
  reg wr_ok_q;
  reg pred_valid_q;
  reg [5:0] pred_eg_q;
  reg [3:0] pred_id_q;

  wire wr_fire = wr_valid & wr_ok_q & ldu_wr_gnt_i;
  wire wr_free = wq_count_q != 2'd2;
  wire wb_active = iq_valid_q[head] & wb_started_q;
  wire win_own = win_valid & (win_slot == head) & wb_active;
  wire [4:0] cur_next = wb_cur_q + 5'd1;
  wire wb_final = iq_last_q[head] & ~head_pending & ~win_own;
  wire row_head = iq_row_q[head];
  wire wb_merge = ~row_head & win_own & (win_eg == {2'd0, wb_cur_q});
  wire wb_shift_in = ~row_head & win_own & (win_eg == {2'd0, cur_next}) & wr_free;
  wire wb_flush = ~row_head & wr_free & ((win_own & (win_eg > {2'd0, cur_next})) |
                                         (wb_active & wb_final));

  // Deinterleave pitched rows through the row image, where wb_cur_q counts rows.
  // A row is written field by field once a later row arrives or the last data is in,
  // so EG j of every field is written before EG j+1 of any field.
  reg row_flush_q;
  reg [2:0] row_field_q;
  wire [1:0] row_fshift = iq_fshift_q[head];
  wire [3:0] win_row = win_eg[6:3];
  wire row_merge = row_head & win_own & ~row_flush_q & ({1'b0, win_row} == wb_cur_q);
  wire row_start = row_head & wb_active & ~row_flush_q &
                   ((win_own & ({1'b0, win_row} != wb_cur_q)) | wb_final);
  wire row_push = row_head & wb_active & row_flush_q & wr_free;
  wire row_done = row_push & (row_field_q == iq_nf_q[head]);
  wire [5:0] row_wr_off = ({3'd0, row_field_q} << (row_fshift + 2'd1)) + {1'b0, wb_cur_q};
  wire [127:0] row_field_data;
  wire [15:0] row_field_be;

  // Take the layout from flops at the start of each row, to keep the head
  // queue read off the image's move and field selects
  reg [1:0] row_eew_q;
  reg [KDY_PITCH_W-1:0] row_pitch_q;

  kdy_ldu_row u_row (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (~wb_started_q | row_done),
      .merge_i     (row_merge),
      .slice_i     (win_eg[2:0]),
      .data_i      (win_data),
      .lo_i        (win_lo),
      .hi_i        (win_hi),
      .shift_i     (row_push),
      .eew_i       (row_eew_q),
      .pitch_i     (row_pitch_q),
      .field_data_o(row_field_data),
      .field_be_o  (row_field_be)
  );

  wire wb_push = wb_shift_in | wb_flush | row_push;
  wire [5:0] wq_push_eg = iq_base_q[head] + (row_head ? row_wr_off : {1'b0, wb_cur_q});
  wire wq_push_head = wb_push & (wq_tail_q == (wr_fire ? ~wq_head_q : wq_head_q));
  wire wb_advance = wb_shift_in | wb_flush | row_done;

  // Hand over to the next instruction with the push of the last EG.
  // Its first window is merged in the same cycle to keep R at one transfer
  // per cycle across instruction boundaries.
  wire [IQ_W-1:0] next = head + 1'b1;
  wire wb_finish = (wb_flush | row_done) & (wb_cur_q == iq_end_q[head]);
  wire wb_switch_take = wb_finish & ~row_head & ~iq_row_q[next] & win_valid & (win_slot == next) &
                        iq_valid_q[next] & (win_eg == {2'd0, iq_first_q[next]});
  assign wb_take = wb_merge | wb_shift_in | wb_switch_take | row_merge;

  // Merge returned bytes into one assembly EG
  function automatic [127:0] merge_bytes;
    input [127:0] old_data;
    input [127:0] new_data;
    input [15:0] enable;
    integer b;
    begin
      for (b = 0; b < 16; b = b + 1) begin
        merge_bytes[b*8+:8] = enable[b] ? new_data[b*8+:8] : old_data[b*8+:8];
      end
    end
  endfunction

  // Check the EG that will head the write queue next cycle. wr_ok_q holds the
  // answer for the head, which stays allowed until it is written, so the port
  // asks about the head only while it is blocked, and otherwise about the
  // second entry or the EG that the next push is expected to carry.
  wire chk_head = wr_valid & ~wr_ok_q;
  wire chk_second = wr_valid & wr_ok_q & (wq_count_q == 2'd2);

  // Take the answer for a push only if the push carries the expected EG
  wire push_expected = pred_valid_q & (wq_push_eg == pred_eg_q) & (iq_id_q[head] == pred_id_q);

  // Expect the EG after the one pushed, or the next push of the head when none is
  wire [2:0] row_field_next = row_field_q + 3'd1;
  wire [5:0] row_next_off = ({3'd0, row_field_next} << (row_fshift + 2'd1)) + {1'b0, wb_cur_q};
  wire [5:0] push_next_eg = iq_base_q[head] + ((row_head & ~row_done) ? row_next_off : {1'b0, cur_next});
  wire [5:0] push_now_eg = iq_base_q[head] + ((row_head & row_flush_q) ? row_wr_off : {1'b0, wb_cur_q});

  // Write port and progress
  assign ldu_chk_valid_o     = chk_head | chk_second | pred_valid_q;
  assign ldu_chk_id_o        = chk_head ? wr_id : chk_second ? wq_id_q[~wq_head_q] : pred_id_q;
  assign ldu_chk_eg_o        = chk_head ? wr_eg : chk_second ? wq_eg_q[~wq_head_q] : pred_eg_q;
  assign ldu_chk_write_o     = 1'b1;
  assign ldu_wr_req_o        = wr_valid & wr_ok_q;
  assign ldu_wr_eg_o         = wr_eg;
  assign ldu_wr_data_o       = wq_data_q[wq_head_q];
  assign ldu_wr_be_o         = wq_be_q[wq_head_q];
  assign ldu_dst_upd_valid_o = wr_fire;
  assign ldu_dst_upd_id_o    = wr_id;
  assign ldu_dst_upd_prog_o  = wq_prog_q[wq_head_q];
  assign ldu_done_valid_o    = done_valid_q;
  assign ldu_done_id_o       = done_id_q;
  assign ldu_idle_o          = ~|iq_valid_q & (lrq_count_q == 0) & ~wr_valid;

  // Control state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_valid_q    <= {IQ_DEPTH{1'b0}};
      iq_last_q     <= {IQ_DEPTH{1'b0}};
      iq_tail_q     <= {IQ_W{1'b0}};
      iq_req_q      <= {IQ_W{1'b0}};
      iq_head_q     <= {IQ_W{1'b0}};
      lrq_valid_q   <= {LRQ_N{1'b0}};
      lrq_gen_q     <= {LRQ_N{1'b0}};
      lrq_st_wait_q <= {LRQ_N{1'b0}};
      lrq_st_gen_q  <= {LRQ_N{1'b0}};
      lrq_ld_wait_q <= {LRQ_N{1'b0}};
      lrq_ld_gen_q  <= {LRQ_N{1'b0}};
      lrq_tail_q    <= {LRQ_W{1'b0}};
      lrq_head_q    <= {LRQ_W{1'b0}};
      lrq_count_q   <= {(LRQ_W + 1) {1'b0}};
      wb_started_q  <= 1'b0;
      wb_cur_q      <= 5'd0;
      row_flush_q   <= 1'b0;
      row_field_q   <= 3'd0;
      wq_count_q    <= 2'd0;
      wr_ok_q       <= 1'b0;
      pred_valid_q  <= 1'b0;
      wq_head_q     <= 1'b0;
      wq_tail_q     <= 1'b0;
      wq_last_q     <= 2'b00;
      done_valid_q  <= 1'b0;
      done_id_q     <= 4'd0;
    end else begin
      // Enqueue issued instructions
      if (iss_fire) begin
        iq_valid_q[iq_tail_q] <= 1'b1;
        iq_last_q[iq_tail_q]  <= 1'b0;
        iq_tail_q             <= iq_tail_q + 1'b1;
      end

      // Note the last request
      if (req_fire && adr_req_last_i) begin
        iq_last_q[iq_req_q] <= 1'b1;
        iq_req_q            <= iq_req_q + 1'b1;
      end

      // Allocate and release LRQ entries
      lrq_st_wait_q <= st_wait_next;
      lrq_ld_wait_q <= ld_wait_next;
      // Free before allocating, because a full queue reuses the freed entry at once
      if (lrq_free_now) begin
        lrq_valid_q[rd_idx] <= 1'b0;
        lrq_head_q          <= lrq_head_q + 1'b1;
      end
      if (req_alloc) begin
        lrq_valid_q[lrq_tail_q]   <= 1'b1;
        lrq_gen_q[lrq_tail_q]     <= ~lrq_gen_q[lrq_tail_q];
        lrq_st_wait_q[lrq_tail_q] <= st_hit[LRQ_W];
        lrq_st_gen_q[lrq_tail_q]  <= stu_stt_gen_i[st_hit[LRQ_W-1:0]];
        lrq_ld_wait_q[lrq_tail_q] <= ld_hit[LRQ_W];
        lrq_ld_gen_q[lrq_tail_q]  <= lrq_gen_q[ld_hit[LRQ_W-1:0]];
        lrq_tail_q                <= lrq_tail_q + 1'b1;
      end
      lrq_count_q <= lrq_count_q + {{LRQ_W{1'b0}}, req_alloc} - {{LRQ_W{1'b0}}, lrq_free_now};

      // Step through destination EGs
      if (!wb_started_q && iq_valid_q[head]) begin
        wb_started_q <= 1'b1;
        wb_cur_q     <= iq_first_q[head];
      end else if (wb_finish) begin
        wb_started_q <= iq_valid_q[next];
        wb_cur_q     <= iq_first_q[next];
      end else if (wb_advance) begin
        wb_cur_q <= cur_next;
      end

      // Flush rows field by field
      if (row_start) begin
        row_flush_q <= 1'b1;
        row_field_q <= 3'd0;
      end else if (row_done) begin
        row_flush_q <= 1'b0;
      end else if (row_push) begin
        row_field_q <= row_field_q + 3'd1;
      end

      if (wb_push) begin
        wq_last_q[wq_tail_q] <= wb_finish;
        wq_tail_q            <= ~wq_tail_q;
      end
      if (wr_fire) begin
        wq_head_q <= ~wq_head_q;
      end
      wq_count_q <= wq_count_q + {1'b0, wb_push} - {1'b0, wr_fire};

      // Register the answer for next cycle's head
      if (wq_push_head) begin
        wr_ok_q <= push_expected & ldu_chk_ok_i;
      end else if (wr_fire) begin
        wr_ok_q <= (wq_count_q == 2'd2) & ldu_chk_ok_i;
      end else if (!wr_ok_q) begin
        wr_ok_q <= wr_valid & ldu_chk_ok_i;
      end

      // Keep the expectation on an instruction in the queue
      if (wb_push) begin
        pred_valid_q <= ~wb_finish | iq_valid_q[next];
      end else begin
        pred_valid_q <= iq_valid_q[head] & wb_started_q;
      end

      // Release the queue slot once its last EG is handed to the write port
      if (wb_finish) begin
        iq_valid_q[head] <= 1'b0;
        iq_head_q        <= next;
      end

      // Report done after the last write
      done_valid_q <= wr_fire & wr_last;
      if (wr_fire && wr_last) begin
        done_id_q <= wr_id;
      end
    end
  end

  // Datapath state
  always @(posedge clk_i) begin
    if (iss_fire) begin
      iq_id_q[iq_tail_q]    <= seq_iss_id_i;
      iq_base_q[iq_tail_q]  <= dsp_iss_bus_i[KDY_ISS_DST_BASE+:6];
      iq_first_q[iq_tail_q] <= iss_start_byte[8:4];
      iq_end_q[iq_tail_q]   <= iss_end_byte[8:4];
      iq_eew_q[iq_tail_q]   <= iss_eew;
      iq_priv_q[iq_tail_q]  <= dsp_iss_bus_i[KDY_ISS_PRIV+:2] != KDY_PRIV_U;
      iq_elem_q[iq_tail_q]  <= iss_elem;
      iq_nf_q[iq_tail_q]    <= iss_nf;
      iq_fshift_q[iq_tail_q] <= iss_fshift;
    end

    // Take the pitch from every request, all of one instruction carry the same
    if (req_fire) begin
      iq_row_q[iq_req_q]   <= adr_req_pitch_i != {KDY_PITCH_W{1'b0}};
      iq_pitch_q[iq_req_q] <= adr_req_pitch_i;
    end

    if (req_alloc) begin
      lrq_line_q[lrq_tail_q]   <= adr_req_line_i;
      lrq_prev_q[lrq_tail_q]   <= adr_req_line_i - 1'b1;
      lrq_be_q[lrq_tail_q]     <= adr_req_be_i;
      lrq_one_q[lrq_tail_q]    <= req_one;
      lrq_off_q[lrq_tail_q]    <= adr_req_dst_off_i;
      lrq_rev_q[lrq_tail_q]    <= adr_req_rev_i;
      lrq_rev_lo_q[lrq_tail_q] <= req_rev_lo;
      lrq_slot_q[lrq_tail_q]   <= iq_req_q;
      lrq_st_idx_q[lrq_tail_q] <= st_hit[LRQ_W-1:0];
      lrq_ld_idx_q[lrq_tail_q] <= ld_hit[LRQ_W-1:0];
    end

    if (wb_switch_take) begin
      asm0_data_q <= win_data;
      asm0_be_q   <= win_lo;
      asm1_data_q <= win_data;
      asm1_be_q   <= win_hi;
    end else if (!wb_started_q || wb_finish) begin
      asm0_be_q <= 16'd0;
      asm1_be_q <= 16'd0;
    end else if (wb_shift_in) begin
      asm0_data_q <= merge_bytes(asm1_data_q, win_data, win_lo);
      asm0_be_q   <= asm1_be_q | win_lo;
      asm1_data_q <= win_data;
      asm1_be_q   <= win_hi;
    end else if (wb_flush) begin
      asm0_data_q <= asm1_data_q;
      asm0_be_q   <= asm1_be_q;
      asm1_be_q   <= 16'd0;
    end else if (wb_merge) begin
      asm0_data_q <= merge_bytes(asm0_data_q, win_data, win_lo);
      asm0_be_q   <= asm0_be_q | win_lo;
      asm1_data_q <= merge_bytes(asm1_data_q, win_data, win_hi);
      asm1_be_q   <= asm1_be_q | win_hi;
    end

    if (row_start) begin
      row_eew_q   <= iq_eew_q[head];
      row_pitch_q <= iq_pitch_q[head];
    end

    // Pitched loads count a row once its last field is written
    if (wb_push) begin
      wq_eg_q[wq_tail_q]   <= wq_push_eg;
      wq_data_q[wq_tail_q] <= row_head ? row_field_data : asm0_data_q;
      wq_be_q[wq_tail_q]   <= row_head ? row_field_be : asm0_be_q;
      wq_id_q[wq_tail_q]   <= iq_id_q[head];
      wq_prog_q[wq_tail_q] <= (row_head & ~row_done) ? wb_cur_q : cur_next;
    end

    // Expect the next instruction's first EG after the last push
    if (wb_push && wb_finish) begin
      pred_eg_q <= iq_base_q[next] + {1'b0, iq_first_q[next]};
      pred_id_q <= iq_id_q[next];
    end else begin
      pred_eg_q <= wb_push ? push_next_eg : push_now_eg;
      pred_id_q <= iq_id_q[head];
    end

    // Keep the head's EG and id in their own registers, so the scoreboard
    // check and the write request start from a flop instead of a queue read
    if (wq_push_head) begin
      wr_eg_q <= wq_push_eg;
      wr_id_q <= iq_id_q[head];
    end else if (wr_fire) begin
      wr_eg_q <= wq_eg_q[~wq_head_q];
      wr_id_q <= wq_id_q[~wq_head_q];
    end
  end

  // Requests arrive in instruction order, so the request ID is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, adr_req_id_i, dsp_iss_bus_i, iss_start_byte, iss_end_byte};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
