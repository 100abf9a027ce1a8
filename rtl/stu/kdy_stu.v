// Store unit

module kdy_stu (
    clk_i,
    rst_ni,
    seq_stu_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    stu_room_o,
    adr_req_valid_i,
    adr_req_store_i,
    stu_req_ready_o,
    adr_req_id_i,
    adr_req_line_i,
    adr_req_be_i,
    adr_req_dst_off_i,
    adr_req_pitch_i,
    adr_req_rev_i,
    adr_req_last_i,
    ldu_lrq_valid_i,
    ldu_lrq_gen_i,
    ldu_lrq_line_i,
    ldu_lrq_prev_i,
    stu_stt_valid_o,
    stu_stt_gen_o,
    stu_stt_line_o,
    stu_stt_empty_o,
    stu_chk_valid_o,
    stu_chk_id_o,
    stu_chk_eg_o,
    stu_chk_write_o,
    stu_chk_ok_i,
    stu_rd_req_o,
    stu_rd_eg_o,
    stu_rd_gnt_i,
    stu_rd_data_i,
    stu_src_upd_valid_o,
    stu_src_upd_id_o,
    stu_src_upd_prog_o,
    stu_done_valid_o,
    stu_done_id_o,
    stu_aw_valid_o,
    axi_aw_ready_i,
    stu_aw_addr_o,
    stu_aw_len_o,
    stu_aw_prot_o,
    stu_w_valid_o,
    axi_w_ready_i,
    stu_w_data_o,
    stu_w_strb_o,
    stu_w_last_o,
    axi_b_done_i,
    qry_valid_i,
    qry_addr_i,
    qry_size_i,
    qry_store_i,
    qry_hit_o,
    dsp_pend_ld_i,
    dsp_pend_st_i,
    stu_idle_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire seq_stu_valid_i;
  input wire [KDY_IFT_ID_W-1:0] seq_iss_id_i;
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  output wire stu_room_o;
  input wire adr_req_valid_i;
  input wire adr_req_store_i;
  output wire stu_req_ready_o;
  input wire [KDY_IFT_ID_W-1:0] adr_req_id_i;
  input wire [KDY_LINE_W-1:0] adr_req_line_i;
  input wire [KDY_LINE_BYTES-1:0] adr_req_be_i;
  input wire [KDY_DOFF_W-1:0] adr_req_dst_off_i;
  input wire [KDY_PITCH_W-1:0] adr_req_pitch_i;
  input wire adr_req_rev_i;
  input wire adr_req_last_i;
  input wire [KDY_LRQ_DEPTH-1:0] ldu_lrq_valid_i;
  input wire [KDY_LRQ_DEPTH-1:0] ldu_lrq_gen_i;
  input wire [KDY_LRQ_DEPTH*KDY_LINE_W-1:0] ldu_lrq_line_i;
  input wire [KDY_LRQ_DEPTH*KDY_LINE_W-1:0] ldu_lrq_prev_i;
  output wire [KDY_STT_DEPTH-1:0] stu_stt_valid_o;
  output wire [KDY_STT_DEPTH-1:0] stu_stt_gen_o;
  output wire [KDY_STT_DEPTH*KDY_LINE_W-1:0] stu_stt_line_o;
  output wire stu_stt_empty_o;
  output wire stu_chk_valid_o;
  output wire [KDY_IFT_ID_W-1:0] stu_chk_id_o;
  output wire [KDY_EG_W-1:0] stu_chk_eg_o;
  output wire stu_chk_write_o;
  input wire stu_chk_ok_i;
  output wire stu_rd_req_o;
  output wire [KDY_EG_W-1:0] stu_rd_eg_o;
  input wire stu_rd_gnt_i;
  input wire [KDY_DLEN-1:0] stu_rd_data_i;
  output wire stu_src_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] stu_src_upd_id_o;
  output wire [KDY_EGCNT_W-1:0] stu_src_upd_prog_o;
  output wire stu_done_valid_o;
  output wire [KDY_IFT_ID_W-1:0] stu_done_id_o;
  output wire stu_aw_valid_o;
  input wire axi_aw_ready_i;
  output wire [KDY_PA_W-1:0] stu_aw_addr_o;
  output wire [1:0] stu_aw_len_o;
  output wire [2:0] stu_aw_prot_o;
  output wire stu_w_valid_o;
  input wire axi_w_ready_i;
  output wire [KDY_AXI_DATA_W-1:0] stu_w_data_o;
  output wire [KDY_AXI_STRB_W-1:0] stu_w_strb_o;
  output wire stu_w_last_o;
  input wire axi_b_done_i;
  input wire qry_valid_i;
  input wire [KDY_PA_W-1:0] qry_addr_i;
  input wire [1:0] qry_size_i;
  input wire qry_store_i;
  output wire qry_hit_o;
  input wire dsp_pend_ld_i;
  input wire dsp_pend_st_i;
  output wire stu_idle_o;

  localparam IQ_DEPTH = KDY_PQ_MEM_DEPTH;
  localparam IQ_W = 2;
  localparam STT_N = KDY_STT_DEPTH;
  localparam STT_W = KDY_STT_IDX_W;
  localparam LINE_W = KDY_LINE_W;
  localparam OFF_W = KDY_DOFF_W;
  localparam VEG_W = KDY_DOFF_W - 4;


  // Lowest and highest set bit of a line mask
  function automatic [5:0] lowest64;
    input [63:0] bits;
    reg [6:0] k;
    begin
      lowest64 = 6'd0;
      for (k = 63; k < 64; k = k - 1) begin
        if (bits[k[5:0]]) begin
          lowest64 = k[5:0];
        end
      end
    end
  endfunction

  function automatic [5:0] highest64;
    input [63:0] bits;
    reg [6:0] k;
    begin
      highest64 = 6'd0;
      for (k = 0; k < 64; k = k + 1) begin
        if (bits[k[5:0]]) begin
          highest64 = k[5:0];
        end
      end
    end
  endfunction

  genvar gi;
  integer i;
  integer j;

  // Instruction queue
  reg [IQ_DEPTH-1:0] iq_valid_q;
  reg [IQ_DEPTH-1:0] iq_last_q;
  reg [IQ_W-1:0] iq_tail_q;
  reg [IQ_W-1:0] iq_req_q;
  reg [IQ_W-1:0] iq_head_q;
  reg [3:0] iq_id_q[0:IQ_DEPTH-1];
  reg [5:0] iq_base_q[0:IQ_DEPTH-1];
  reg [IQ_DEPTH-1:0] iq_priv_q;
  reg [IQ_DEPTH-1:0] iq_seg_q;
  reg [1:0] iq_eew_q[0:IQ_DEPTH-1];
  reg [2:0] iq_nf_q[0:IQ_DEPTH-1];
  reg [1:0] iq_fshift_q[0:IQ_DEPTH-1];
  reg [5:0] iq_top_q[0:IQ_DEPTH-1];
  reg [KDY_PITCH_W-1:0] iq_pitch_q[0:IQ_DEPTH-1];

  // Decode the issue bus
  wire [2:0] iss_nf = dsp_iss_bus_i[KDY_ISS_MEM_NF+:3];
  wire [5:0] iss_base = dsp_iss_bus_i[KDY_ISS_S3_BASE+:6];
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

  wire [5:0] iss_top = iss_base + ({3'd0, iss_nf} << (iss_fshift + 2'd1));

  wire iss_fire = seq_stu_valid_i & ~iq_valid_q[iq_tail_q];

  assign stu_room_o = ~iq_valid_q[iq_tail_q];

  // Store table
  reg [ STT_N-1:0] stt_valid_q;
  reg [ STT_N-1:0] stt_gen_q;
  reg [ STT_N-1:0] stt_sent_q;
  reg [LINE_W-1:0] stt_line_q     [0:STT_N-1];
  reg [LINE_W-1:0] stt_prev_q     [0:STT_N-1];
  reg [      63:0] stt_be_q       [0:STT_N-1];
  reg [ OFF_W-1:0] stt_off_q      [0:STT_N-1];
  reg [       5:0] stt_first_q    [0:STT_N-1];
  reg [       5:0] stt_final_q    [0:STT_N-1];
  reg [ STT_N-1:0] stt_rev_q;
  reg [  IQ_W-1:0] stt_slot_q     [0:STT_N-1];
  reg [ STT_N-1:0] stt_wait_q;
  reg [ STT_W-1:0] stt_wait_idx_q [0:STT_N-1];
  reg [ STT_N-1:0] stt_wait_gen_q;
  reg [ STT_W-1:0] stt_tail_q;
  reg [ STT_W-1:0] stt_head_q;
  reg [   STT_W:0] stt_count_q;

  generate
    for (gi = 0; gi < STT_N; gi = gi + 1) begin : g_stt_view
      assign stu_stt_line_o[gi*LINE_W+:LINE_W] = stt_line_q[gi];
    end
  endgenerate

  assign stu_stt_valid_o = stt_valid_q;
  assign stu_stt_gen_o   = stt_gen_q;
  assign stu_stt_empty_o = ~|stt_valid_q;

  // Accept line requests
  wire req_slot_ok = iq_valid_q[iq_req_q] & ~iq_last_q[iq_req_q];
  assign stu_req_ready_o = req_slot_ok & ~stt_count_q[STT_W];
  wire req_fire = adr_req_valid_i & adr_req_store_i & stu_req_ready_o;
  wire req_alloc = req_fire & (|adr_req_be_i);

  // Find the first and last image byte of the request. The reversed flag
  // comes only with a base that is a multiple of EEW, so a reversed request
  // lies in one beat and holds whole elements, and its image bytes run from
  // the mirror of its highest byte to the mirror of its lowest.
  wire [5:0] req_lowest = lowest64(adr_req_be_i);
  wire [5:0] req_highest = highest64(adr_req_be_i);
  wire [5:0] req_first = adr_req_rev_i ? {req_lowest[5:4], ~req_highest[3:0]} : req_lowest;
  wire [5:0] req_final = adr_req_rev_i ? {req_lowest[5:4], ~req_lowest[3:0]} : req_highest;
  wire [OFF_W-1:0] req_first_pos = adr_req_dst_off_i + {{(OFF_W - 6) {1'b0}}, req_first};
  wire req_row = adr_req_pitch_i != {KDY_PITCH_W{1'b0}};
  wire [5:0] req_rd_eg = req_row ? iq_top_q[iq_req_q] + {2'd0, req_first_pos[OFF_W-1:7]} :
                                   iq_base_q[iq_req_q] + req_first_pos[9:4];

  // Match loads of the same line that still wait for data
  reg [STT_N-1:0] ld_match;
  always @* begin
    for (i = 0; i < STT_N; i = i + 1) begin
      ld_match[i] = ldu_lrq_valid_i[i] & (ldu_lrq_line_i[i*LINE_W+:LINE_W] == adr_req_line_i);
    end
  end

  wire [STT_W-1:0] lrq_tail;
  wire [  STT_W:0] ld_hit;

  kdy_lsu_gen_tail #(
      .ENTRIES(STT_N),
      .INDEX_W(STT_W)
  ) u_lrq_tail (
      .gen_i (ldu_lrq_gen_i),
      .tail_o(lrq_tail)
  );

  kdy_lsu_youngest #(
      .ENTRIES(STT_N),
      .INDEX_W(STT_W)
  ) u_ld_hit (
      .match_i   (ld_match),
      .tail_i    (lrq_tail),
      .youngest_o(ld_hit)
  );

  // Release waits whose load was freed or reused
  reg [STT_N-1:0] wait_next;
  always @* begin
    for (i = 0; i < STT_N; i = i + 1) begin
      wait_next[i] = stt_wait_q[i] & ldu_lrq_valid_i[stt_wait_idx_q[i]] &
                     (ldu_lrq_gen_i[stt_wait_idx_q[i]] == stt_wait_gen_q[i]);
    end
  end

  // Gather stage
  reg gat_valid_q;
  reg [STT_W-1:0] gat_ptr_q;
  reg [STT_W:0] gat_pend_q;
  reg [STT_W-1:0] gat_idx_q;
  reg [LINE_W-1:0] gat_line_q;
  reg [63:0] gat_be_q;
  reg [OFF_W-1:0] gat_off_q;
  reg [3:0] gat_id_q;
  reg gat_priv_q;
  reg gat_row_q;
  reg gat_quiet_q;
  reg gat_rev_q;
  reg [1:0] gat_eew_q;
  reg [KDY_PITCH_W-1:0] gat_pitch_q;
  reg [1:0] gat_fshift_q;
  reg [2:0] gat_field_q;
  reg [5:0] gat_rd_eg_q;
  reg [5:0] gat_nx_eg_q;
  reg gat_ok_q;
  reg pre_valid_q;
  reg [5:0] pre_eg_q;
  reg [3:0] pre_id_q;
  reg [VEG_W-1:0] gat_eg_q;
  reg [VEG_W-1:0] gat_eg_last_q;
  reg gat_read_done_q;
  reg gat_data_q;
  reg [VEG_W-1:0] gat_data_eg_q;
  reg gat_fill_q;
  reg gat_built_q;
  reg [511:0] gat_buf_q;

  wire [IQ_W-1:0] load_slot = stt_slot_q[gat_ptr_q];
  wire [OFF_W-1:0] load_off = stt_off_q[gat_ptr_q];
  wire [OFF_W-1:0] load_first_pos = load_off + {{(OFF_W - 6) {1'b0}}, stt_first_q[gat_ptr_q]};
  wire [OFF_W-1:0] load_final_pos = load_off + {{(OFF_W - 6) {1'b0}}, stt_final_q[gat_ptr_q]};
  wire load_row = iq_pitch_q[load_slot] != {KDY_PITCH_W{1'b0}};
  wire [       5:0] load_rd_eg = load_row ? iq_top_q[load_slot] + {2'd0, load_first_pos[OFF_W-1:7]} :
                                            iq_base_q[load_slot] + load_first_pos[9:4];
  wire [5:0] load_field_egs = 6'd2 << iq_fshift_q[load_slot];
  wire [5:0] load_nx_eg = load_row ? load_rd_eg - load_field_egs : load_rd_eg + 6'd1;
  wire gat_move;
  wire gat_load = (~gat_valid_q | gat_move) & (gat_pend_q != 0);

  // Read source EGs, in order for linear entries and from the last field down in a row
  wire gat_reading = gat_valid_q & ~gat_read_done_q;
  wire rd_final = gat_row_q ? (gat_field_q == 3'd0) : (gat_eg_q == gat_eg_last_q);
  wire [5:0] field_egs = 6'd2 << gat_fshift_q;

  assign stu_rd_req_o = gat_reading & gat_ok_q;
  assign stu_rd_eg_o  = gat_rd_eg_q;

  wire rd_fire = stu_rd_req_o & stu_rd_gnt_i;

  // Ask one read ahead. gat_ok_q holds the answer for gat_rd_eg_q, which stays
  // allowed until the read, so the port asks about the next EG while it is
  // allowed, about the same EG while it is blocked, and about the next line's
  // first EG once this line has nothing left to ask.
  wire chk_line = gat_reading & ~(gat_ok_q & rd_final);

  assign stu_chk_valid_o = chk_line | pre_valid_q;
  assign stu_chk_id_o    = chk_line ? gat_id_q : pre_id_q;
  assign stu_chk_eg_o    = ~chk_line ? pre_eg_q : gat_ok_q ? gat_nx_eg_q : gat_rd_eg_q;
  assign stu_chk_write_o = 1'b0;

  // Build the row image, then hand its slices on one per cycle
  wire [127:0] row_slice;
  wire fill_start = gat_valid_q & gat_row_q & gat_read_done_q & gat_data_q;
  wire fill_final = gat_fill_q & (gat_eg_q == gat_eg_last_q);

  kdy_stu_row u_row (
      .clk_i       (clk_i),
      .row_insert_i(gat_data_q & gat_row_q),
      .row_pitch_i (gat_pitch_q),
      .row_eew_i   (gat_eew_q),
      .row_field_i (stu_rd_data_i),
      .row_slice_i (gat_eg_q[2:0]),
      .row_slice_o (row_slice)
  );

  // Rotate a returned EG or an image slice into the line's beats
  wire rot_valid = gat_row_q ? gat_fill_q : gat_data_q;
  wire [127:0] rot_data = gat_row_q ? row_slice : stu_rd_data_i;
  wire [VEG_W-1:0] rot_eg = gat_row_q ? gat_eg_q : gat_data_eg_q;
  wire [3:0] gat_shift = gat_off_q[3:0];
  wire [255:0] rd_twice = {rot_data, rot_data} >> {gat_shift, 3'd0};
  wire [127:0] rd_rot = rd_twice[127:0];
  wire [15:0] rd_low_mask = 16'hffff >> gat_shift;
  wire [VEG_W-1:0] rd_beat = rot_eg - gat_off_q[OFF_W-1:4];
  reg [511:0] gat_buf_next;
  always @* begin
    gat_buf_next = gat_buf_q;
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 16; j = j + 1) begin
        if ((rd_beat == i[VEG_W-1:0] && rd_low_mask[j]) ||
            (rd_beat == i[VEG_W-1:0] + 1'b1 && !rd_low_mask[j])) begin
          gat_buf_next[(i*16+j)*8+:8] = rd_rot[j*8+:8];
        end
      end
    end
  end

  // The last EG or slice is still in flight when the line moves on, so the
  // move takes the merged buffer rather than the registered one.
  wire gat_complete = gat_valid_q & gat_read_done_q & (~gat_row_q | gat_built_q | fill_final);
  wire [511:0] gat_buf_final = rot_valid ? gat_buf_next : gat_buf_q;

  // Emit stage
  reg emt_valid_q;
  reg [STT_W-1:0] emt_idx_q;
  reg [LINE_W-1:0] emt_line_q;
  reg [63:0] emt_be_q;
  reg emt_priv_q;
  reg [1:0] emt_first_q;
  reg [1:0] emt_beat_q;
  reg [1:0] emt_final_q;
  reg emt_aw_done_q;
  reg emt_w_done_q;
  reg emt_rev_q;
  reg [1:0] emt_eew_q;
  reg [511:0] emt_buf_q;

  wire emt_go = emt_valid_q & ~stt_wait_q[emt_idx_q];
  wire aw_fire = stu_aw_valid_o & axi_aw_ready_i;
  wire w_fire = stu_w_valid_o & axi_w_ready_i;
  wire w_last_fire = w_fire & stu_w_last_o;
  wire emt_sent = emt_valid_q & (emt_aw_done_q | aw_fire) & (emt_w_done_q | w_last_fire);
  assign gat_move = gat_complete & (~emt_valid_q | emt_sent);

  wire [  5:0] gat_first_byte = lowest64(gat_be_q);
  wire [  5:0] gat_final_byte = highest64(gat_be_q);

  // Exchange the elements of a reversed beat end for end
  wire [127:0] emt_beat_data = emt_buf_q[emt_beat_q*128+:128];
  wire [  3:0] emt_elem_mask = (4'd1 << emt_eew_q) - 4'd1;
  reg  [127:0] emt_beat_reversed;
  reg  [  3:0] emt_mirror;
  always @* begin
    for (i = 0; i < 16; i = i + 1) begin
      emt_mirror = ((4'd15 - i[3:0]) & ~emt_elem_mask) | (i[3:0] & emt_elem_mask);
      emt_beat_reversed[i*8+:8] = emt_beat_data[emt_mirror*8+:8];
    end
  end

  // Offer AW and W together, which AXI allows, instead of holding W for AW
  assign stu_aw_valid_o = emt_go & ~emt_aw_done_q;
  assign stu_aw_addr_o  = {emt_line_q, emt_first_q, 4'd0};
  assign stu_aw_len_o   = emt_final_q - emt_first_q;
  assign stu_aw_prot_o  = {1'b0, 1'b1, emt_priv_q};
  assign stu_w_valid_o  = emt_go & ~emt_w_done_q;
  assign stu_w_data_o   = emt_rev_q ? emt_beat_reversed : emt_beat_data;
  assign stu_w_strb_o   = emt_be_q[emt_beat_q*16+:16];
  assign stu_w_last_o   = emt_beat_q == emt_final_q;

  // Source progress
  reg       upd_valid_q;
  reg [3:0] upd_id_q;
  reg [4:0] upd_prog_q;

  assign stu_src_upd_valid_o = upd_valid_q;
  assign stu_src_upd_id_o    = upd_id_q;
  assign stu_src_upd_prog_o  = upd_prog_q;

  // Finish the oldest instruction
  wire [IQ_W-1:0] head = iq_head_q;
  reg             head_pending;
  always @* begin
    head_pending = 1'b0;
    for (i = 0; i < STT_N; i = i + 1) begin
      head_pending = head_pending | (stt_valid_q[i] & ~stt_sent_q[i] & (stt_slot_q[i] == head));
    end
  end

  wire       head_finish = iq_valid_q[head] & iq_last_q[head] & ~head_pending;

  reg        done_valid_q;
  reg  [3:0] done_id_q;

  assign stu_done_valid_o = done_valid_q;
  assign stu_done_id_o    = done_id_q;
  assign stu_idle_o       = ~|iq_valid_q & (stt_count_q == 0);

  // Query port
  // A query that crosses into the next line is compared with each entry's line minus one,
  // which the tables keep, so that no adder sits on the query input.
  wire [       6:0] qry_end = {1'b0, qry_addr_i[5:0]} + ((7'd1 << qry_size_i) - 7'd1);
  wire [LINE_W-1:0] qry_line = qry_addr_i[39:6];
  wire [LINE_W-1:0] req_prev = adr_req_line_i - 1'b1;
  wire              qry_cross = qry_end[6];
  reg               qry_match;
  reg               qry_hit_q;
  // Count the request offered this cycle too, because its entry shows only
  // from the next cycle while translation may already have cleared.
  always @* begin
    qry_match = adr_req_valid_i & (|adr_req_be_i) &
                ((adr_req_line_i == qry_line) | (qry_cross & (req_prev == qry_line)));
    for (i = 0; i < STT_N; i = i + 1) begin
      qry_match = qry_match | (stt_valid_q[i] & ((stt_line_q[i] == qry_line) |
                                                (qry_cross & (stt_prev_q[i] == qry_line))));
      qry_match = qry_match | (ldu_lrq_valid_i[i] &
                               ((ldu_lrq_line_i[i*LINE_W+:LINE_W] == qry_line) |
                                (qry_cross & (ldu_lrq_prev_i[i*LINE_W+:LINE_W] == qry_line))));
    end
  end

  assign qry_hit_o = qry_hit_q;

  // Control state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_valid_q      <= {IQ_DEPTH{1'b0}};
      iq_last_q       <= {IQ_DEPTH{1'b0}};
      iq_tail_q       <= {IQ_W{1'b0}};
      iq_req_q        <= {IQ_W{1'b0}};
      iq_head_q       <= {IQ_W{1'b0}};
      stt_valid_q     <= {STT_N{1'b0}};
      stt_gen_q       <= {STT_N{1'b0}};
      stt_sent_q      <= {STT_N{1'b0}};
      stt_wait_q      <= {STT_N{1'b0}};
      stt_wait_gen_q  <= {STT_N{1'b0}};
      stt_tail_q      <= {STT_W{1'b0}};
      stt_head_q      <= {STT_W{1'b0}};
      stt_count_q     <= {(STT_W + 1) {1'b0}};
      gat_valid_q     <= 1'b0;
      gat_ok_q        <= 1'b0;
      pre_valid_q     <= 1'b0;
      gat_ptr_q       <= {STT_W{1'b0}};
      gat_pend_q      <= {(STT_W + 1) {1'b0}};
      gat_read_done_q <= 1'b0;
      gat_data_q      <= 1'b0;
      gat_fill_q      <= 1'b0;
      gat_built_q     <= 1'b0;
      emt_valid_q     <= 1'b0;
      emt_aw_done_q   <= 1'b0;
      emt_w_done_q    <= 1'b0;
      emt_beat_q      <= 2'd0;
      upd_valid_q     <= 1'b0;
      done_valid_q    <= 1'b0;
      done_id_q       <= 4'd0;
      qry_hit_q       <= 1'b0;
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

      // Allocate entries in order and free them on B
      stt_wait_q <= wait_next;
      if (req_alloc) begin
        stt_valid_q[stt_tail_q]    <= 1'b1;
        stt_gen_q[stt_tail_q]      <= ~stt_gen_q[stt_tail_q];
        stt_sent_q[stt_tail_q]     <= 1'b0;
        stt_wait_q[stt_tail_q]     <= ld_hit[STT_W];
        stt_wait_gen_q[stt_tail_q] <= ldu_lrq_gen_i[ld_hit[STT_W-1:0]];
        stt_tail_q                 <= stt_tail_q + 1'b1;
      end
      if (axi_b_done_i) begin
        stt_valid_q[stt_head_q] <= 1'b0;
        stt_head_q              <= stt_head_q + 1'b1;
      end
      stt_count_q <= stt_count_q + {{STT_W{1'b0}}, req_alloc} - {{STT_W{1'b0}}, axi_b_done_i};

      // Load the next entry into the gather stage
      gat_pend_q  <= gat_pend_q + {{STT_W{1'b0}}, req_alloc} - {{STT_W{1'b0}}, gat_load};
      if (gat_load) begin
        gat_valid_q     <= 1'b1;
        gat_ptr_q       <= gat_ptr_q + 1'b1;
        gat_read_done_q <= 1'b0;
      end else if (gat_move) begin
        gat_valid_q <= 1'b0;
      end

      // Step through the source EGs
      if (rd_fire && rd_final) begin
        gat_read_done_q <= 1'b1;
      end
      gat_data_q <= rd_fire;

      // Register the answer for the EG that gat_rd_eg_q holds next cycle
      if (gat_load) begin
        gat_ok_q <= pre_valid_q & stu_chk_ok_i;
      end else if (rd_fire) begin
        gat_ok_q <= ~rd_final & stu_chk_ok_i;
      end else if (!gat_ok_q) begin
        gat_ok_q <= gat_reading & stu_chk_ok_i;
      end

      // Look up the first EG of the next line a cycle before it loads
      if (gat_pend_q == 0) begin
        pre_valid_q <= req_alloc;
      end else begin
        pre_valid_q <= ~gat_load;
      end

      // Pass the row image on once its field 0 is in
      if (fill_start) begin
        gat_fill_q <= 1'b1;
      end else if (fill_final) begin
        gat_fill_q  <= 1'b0;
        gat_built_q <= 1'b1;
      end
      if (gat_move || gat_load) begin
        gat_fill_q  <= 1'b0;
        gat_built_q <= 1'b0;
      end

      // Hand the line to the emit stage
      if (gat_move) begin
        emt_valid_q   <= 1'b1;
        emt_aw_done_q <= 1'b0;
        emt_w_done_q  <= 1'b0;
        emt_beat_q    <= gat_first_byte[5:4];
      end else if (emt_sent) begin
        emt_valid_q <= 1'b0;
      end else begin
        if (aw_fire) begin
          emt_aw_done_q <= 1'b1;
        end
        if (w_last_fire) begin
          emt_w_done_q <= 1'b1;
        end else if (w_fire) begin
          emt_beat_q <= emt_beat_q + 2'd1;
        end
      end
      if (emt_sent) begin
        stt_sent_q[emt_idx_q] <= 1'b1;
      end

      // Report source progress, except for segments and rows, which read out of order
      upd_valid_q  <= rd_fire & ~gat_quiet_q;

      // Retire the oldest instruction
      done_valid_q <= head_finish;
      if (head_finish) begin
        done_id_q        <= iq_id_q[head];
        iq_valid_q[head] <= 1'b0;
        iq_head_q        <= iq_head_q + 1'b1;
      end

      // Answer queries
      qry_hit_q <= qry_valid_i & (qry_match | dsp_pend_ld_i | dsp_pend_st_i);
    end
  end

  // Datapath state
  always @(posedge clk_i) begin
    if (iss_fire) begin
      iq_id_q[iq_tail_q] <= seq_iss_id_i;
      iq_base_q[iq_tail_q] <= iss_base;
      iq_priv_q[iq_tail_q] <= dsp_iss_bus_i[KDY_ISS_PRIV+:2] != KDY_PRIV_U;
      iq_seg_q[iq_tail_q] <= iss_seg;
      iq_eew_q[iq_tail_q] <= iss_eew;
      iq_nf_q[iq_tail_q] <= iss_nf;
      iq_fshift_q[iq_tail_q] <= iss_fshift;
      iq_top_q[iq_tail_q] <= iss_top;
    end

    // Take the pitch from the requests with active bytes, which all carry the same one
    if (req_alloc) begin
      iq_pitch_q[iq_req_q] <= adr_req_pitch_i;
    end

    if (req_alloc) begin
      stt_line_q[stt_tail_q]     <= adr_req_line_i;
      stt_prev_q[stt_tail_q]     <= adr_req_line_i - 1'b1;
      stt_be_q[stt_tail_q]       <= adr_req_be_i;
      stt_off_q[stt_tail_q]      <= adr_req_dst_off_i;
      stt_first_q[stt_tail_q]    <= req_first;
      stt_final_q[stt_tail_q]    <= req_final;
      stt_rev_q[stt_tail_q]      <= adr_req_rev_i;
      stt_slot_q[stt_tail_q]     <= iq_req_q;
      stt_wait_idx_q[stt_tail_q] <= ld_hit[STT_W-1:0];
    end

    if (gat_load) begin
      gat_idx_q     <= gat_ptr_q;
      gat_line_q    <= stt_line_q[gat_ptr_q];
      gat_be_q      <= stt_be_q[gat_ptr_q];
      gat_off_q     <= load_off;
      gat_id_q      <= iq_id_q[load_slot];
      gat_priv_q    <= iq_priv_q[load_slot];
      gat_row_q     <= load_row;
      gat_quiet_q   <= load_row | iq_seg_q[load_slot];
      gat_rev_q     <= stt_rev_q[gat_ptr_q];
      gat_eew_q     <= iq_eew_q[load_slot];
      gat_pitch_q   <= iq_pitch_q[load_slot];
      gat_fshift_q  <= iq_fshift_q[load_slot];
      gat_field_q   <= iq_nf_q[load_slot];
      gat_rd_eg_q   <= load_rd_eg;
      gat_nx_eg_q   <= load_nx_eg;
      gat_eg_q      <= load_first_pos[OFF_W-1:4];
      gat_eg_last_q <= load_final_pos[OFF_W-1:4];
    end else begin
      // Step linear reads up by one EG and row reads down by one field
      if (rd_fire && !rd_final) begin
        gat_rd_eg_q <= gat_nx_eg_q;
        gat_nx_eg_q <= gat_row_q ? gat_nx_eg_q - field_egs : gat_nx_eg_q + 6'd1;
        gat_field_q <= gat_field_q - 3'd1;
        if (!gat_row_q) begin
          gat_eg_q <= gat_eg_q + 1'b1;
        end
      end
      if (gat_fill_q && !fill_final) begin
        gat_eg_q <= gat_eg_q + 1'b1;
      end
    end

    // Keep the line's last EG counted as unread, because the next line can start in it
    if (rd_fire) begin
      gat_data_eg_q <= gat_eg_q;
      upd_id_q      <= gat_id_q;
      upd_prog_q    <= (gat_eg_q == gat_eg_last_q) ? gat_eg_q[4:0] : gat_eg_q[4:0] + 5'd1;
    end

    if (rot_valid) begin
      gat_buf_q <= gat_buf_next;
    end

    // Take a new line's first EG from its request when no other line waits
    if (gat_pend_q == 0) begin
      pre_eg_q <= req_rd_eg;
      pre_id_q <= iq_id_q[iq_req_q];
    end else begin
      pre_eg_q <= load_rd_eg;
      pre_id_q <= iq_id_q[load_slot];
    end

    if (gat_move) begin
      emt_idx_q   <= gat_idx_q;
      emt_line_q  <= gat_line_q;
      emt_be_q    <= gat_be_q;
      emt_priv_q  <= gat_priv_q;
      emt_first_q <= gat_first_byte[5:4];
      emt_final_q <= gat_final_byte[5:4];
      emt_rev_q   <= gat_rev_q;
      emt_eew_q   <= gat_eew_q;
      emt_buf_q   <= gat_buf_final;
    end
  end

  // Requests arrive in instruction order, so the request ID is not needed.
  // Loads and stores query with the same rule.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, adr_req_id_i, dsp_iss_bus_i, iss_index, qry_store_i, gat_first_byte[3:0],
                     gat_final_byte[3:0], rd_twice[255:128], qry_end[5:0],
                     load_first_pos[3:0], load_final_pos[3:0], req_first_pos[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
