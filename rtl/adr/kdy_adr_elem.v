// Address check, element mode

module kdy_adr_elem (
    clk_i,
    rst_ni,
    accept_i,
    dsp_iss_bus_i,
    start_i,
    masked_i,
    store_i,
    xlate_i,
    v0_i,
    page_i,
    page_load_o,
    page_next_o,
    page_step_o,
    look_o,
    look_bad_i,
    look_hit_i,
    look_ppn_i,
    tlb_fill_o,
    ptw_req_valid_o,
    ptw_req_ready_i,
    ptw_rsp_valid_i,
    ptw_rsp_pf_i,
    ptw_rsp_af_i,
    idx_chk_valid_o,
    idx_chk_eg_o,
    idx_chk_ok_i,
    idx_rd_req_o,
    idx_rd_eg_o,
    idx_rd_gnt_i,
    idx_rd_data_i,
    idx_upd_valid_o,
    idx_upd_prog_o,
    walk_done_o,
    req_free_i,
    req_load_o,
    req_line_o,
    req_be_o,
    req_dst_off_o,
    req_last_o,
    req_pitch_o,
    req_rev_o,
    fault_o,
    fault_set_o,
    fault_cause_o,
    fault_tval_o,
    fault_elem_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;

  // Instruction
  input wire accept_i;
  // The bus carries every issue field, most of which belong to other pipes.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire start_i;
  input wire masked_i;
  input wire store_i;
  input wire xlate_i;
  input wire [KDY_VLEN-1:0] v0_i;

  // Page register, micro-TLB and walker
  input wire [KDY_VA_W-13:0] page_i;
  output wire page_load_o;
  output wire [KDY_VA_W-13:0] page_next_o;
  output wire page_step_o;
  output wire look_o;
  input wire look_bad_i;
  input wire look_hit_i;
  input wire [KDY_PPN_W-1:0] look_ppn_i;
  output wire tlb_fill_o;
  output wire ptw_req_valid_o;
  input wire ptw_req_ready_i;
  input wire ptw_rsp_valid_i;
  input wire ptw_rsp_pf_i;
  input wire ptw_rsp_af_i;

  // Index reads
  output wire idx_chk_valid_o;
  output wire [KDY_EG_W-1:0] idx_chk_eg_o;
  input wire idx_chk_ok_i;
  output wire idx_rd_req_o;
  output wire [KDY_EG_W-1:0] idx_rd_eg_o;
  input wire idx_rd_gnt_i;
  input wire [KDY_DLEN-1:0] idx_rd_data_i;
  output wire idx_upd_valid_o;
  output wire [KDY_EGCNT_W-1:0] idx_upd_prog_o;
  output wire walk_done_o;

  // Line requests
  input wire req_free_i;
  output wire req_load_o;
  output wire [KDY_LINE_W-1:0] req_line_o;
  output wire [KDY_LINE_BYTES-1:0] req_be_o;
  output wire [KDY_DOFF_W-1:0] req_dst_off_o;
  output wire req_last_o;
  output wire [KDY_PITCH_W-1:0] req_pitch_o;
  output wire req_rev_o;

  // Fault
  output wire fault_o;
  output wire fault_set_o;
  output reg [4:0] fault_cause_o;
  output wire [63:0] fault_tval_o;
  output wire [KDY_VSTART_W-1:0] fault_elem_o;

  localparam ROW_W = KDY_DOFF_W - 7;

  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_LOOK = 3'd1;
  localparam [2:0] CS_WREQ = 3'd2;
  localparam [2:0] CS_WRSP = 3'd3;
  localparam [2:0] CS_NEXT = 3'd4;

  // Decode the issue bus
  wire [2:0] iss_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  wire [2:0] iss_nf = dsp_iss_bus_i[KDY_ISS_MEM_NF+:3];
  wire [1:0] iss_eew = dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2];
  wire [1:0] iss_sew = dsp_iss_bus_i[KDY_ISS_SEW+:2];
  wire [63:0] iss_stride = dsp_iss_bus_i[KDY_ISS_RS2+:64];
  wire iss_strided = (iss_mode == KDY_MEM_STRIDE);
  wire iss_index = (iss_mode == KDY_MEM_IDX_UNO) || (iss_mode == KDY_MEM_IDX_ORD);
  wire [1:0] iss_dshift = iss_index ? iss_sew : iss_eew;
  wire [6:0] iss_seg_bytes = {3'd0, 1'b0, iss_nf} + 7'd1 << iss_dshift;

  // Pitch a stride of q elements, q from nf to 8 and at least 2, found with shifts and compares
  wire [6:0] iss_stride_elems = iss_stride[6:0] >> iss_dshift;
  wire iss_stride_exact = ~|(iss_stride[2:0] & ~(3'b111 << iss_dshift));
  wire iss_stride_small = ~|iss_stride[63:7] & ~|iss_stride_elems[6:4];
  wire [3:0] iss_q = iss_stride_elems[3:0];
  wire iss_q_fits = (iss_q >= 4'd2) & (iss_q <= 4'd8) & (iss_q > {1'b0, iss_nf});
  wire iss_pitched = iss_strided & iss_stride_exact & iss_stride_small & iss_q_fits;
  wire [KDY_PITCH_W-1:0] iss_pitch = iss_pitched ? iss_q[2:0] - 3'd1 : iss_nf;
  wire [6:0] iss_pitch_bytes = {3'd0, 1'b0, iss_pitch} + 7'd1 << iss_dshift;

  // Reverse each beat for a stride of minus one element. A base off the element grid would
  // put elements across the flipped chunks, so such an access stays an ordinary strided one.
  wire [6:0] iss_minus_one = 7'h7f << iss_dshift;
  wire iss_base_aligned = ~|(dsp_iss_bus_i[KDY_ISS_SCALAR+:3] & ~(3'b111 << iss_dshift));
  wire iss_rev = iss_strided & (iss_nf == 3'd0) & (&iss_stride[63:7]) & (iss_stride[6:0] == iss_minus_one) &
                 iss_base_aligned;

  // Instruction state
  reg index_q;
  reg [1:0] dshift_q;
  reg [1:0] ishift_q;
  reg [6:0] seg_last_q;
  reg [KDY_PITCH_W-1:0] pitch_q;
  reg [6:0] pitch_bytes_q;
  reg rev_q;
  reg [63:0] base_q;
  reg [63:0] stride_q;
  reg [KDY_VSTART_W-1:0] vstart_q;
  reg [KDY_VL_W-1:0] evl_q;

  always @(posedge clk_i) begin
    if (accept_i) begin
      index_q       <= iss_index;
      dshift_q      <= iss_dshift;
      ishift_q      <= iss_eew;
      seg_last_q    <= iss_seg_bytes - 7'd1;
      pitch_q       <= iss_pitch;
      pitch_bytes_q <= iss_pitch_bytes;
      rev_q         <= iss_rev;
      base_q        <= dsp_iss_bus_i[KDY_ISS_SCALAR+:64];
      stride_q      <= iss_strided ? iss_stride : {57'd0, iss_seg_bytes};
      vstart_q      <= dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
      evl_q         <= dsp_iss_bus_i[KDY_ISS_VL+:KDY_VL_W];
    end
  end

  // Find the first index EG at issue, so that it can be checked as the walk starts
  wire [11:0] iss_first_byte = {4'd0, dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W]} << iss_eew;
  wire [KDY_EG_W-1:0] iss_first_eg = dsp_iss_bus_i[KDY_ISS_S2_BASE+:KDY_EG_W] +
                                     {1'b0, iss_first_byte[8:4]};

  wire row_space = (pitch_q != {KDY_PITCH_W{1'b0}});

  // Walk state
  reg g_run_q;
  reg [KDY_VL_W-1:0] g_elem_q;
  reg [31:0] g_acc_low_q;
  reg [31:0] g_acc_high_q;
  reg g_acc_carry_q;
  reg [ROW_W-1:0] g_row_q;
  reg [6:0] g_col_q;
  reg fault_q;
  reg walk_done_q;

  // Index queue
  reg f_run_q;
  reg [4:0] f_eg_q;
  reg [KDY_EG_W-1:0] f_abs_q;
  reg [KDY_EG_W-1:0] f_abs_next_q;
  reg f_ok_q;
  reg [4:0] f_last_q;
  reg [4:0] f_head_q;
  reg [1:0] f_count_q;
  reg f_inflight_q;
  reg f_wr_q;
  reg f_rd_q;
  reg [KDY_DLEN-1:0] f_data_q[0:1];
  reg upd_valid_q;
  reg [KDY_EGCNT_W-1:0] upd_prog_q;

  // Check stage
  reg [2:0] c_state_q;
  reg [63:0] c_va_q;
  reg c_cross_q;
  reg c_line_cross_q;
  reg c_page_b_q;
  reg [7:0] c_elem_q;
  reg [KDY_DOFF_W-1:0] c_dst_q;
  reg [ROW_W-1:0] c_row_q;
  reg [KDY_PPN_W-1:0] c_ppn_a_q;
  reg [KDY_PPN_W-1:0] c_ppn_b_q;

  // Held request
  reg e_valid_q;
  reg e_open_q;
  reg [KDY_LINE_W-1:0] e_line_q;
  reg [KDY_LINE_BYTES-1:0] e_be_q;
  reg [KDY_DOFF_W-1:0] e_dst_q;
  reg [KDY_VA_W-7:0] e_vline_q;
  reg [ROW_W-1:0] e_row_q;

  // Pick the element's index from the head EG
  wire [KDY_DLEN-1:0] f_head = f_data_q[f_rd_q];
  wire [3:0] idx_pos_mask = 4'hf >> ishift_q;
  wire [3:0] idx_pos = g_elem_q[3:0] & idx_pos_mask;
  wire [6:0] idx_bit = {idx_pos, 3'd0} << ishift_q;
  wire [KDY_DLEN-1:0] idx_shifted = f_head >> idx_bit;
  reg [63:0] idx_value;
  always @* begin
    case (ishift_q)
      2'd0: idx_value = {56'd0, idx_shifted[7:0]};
      2'd1: idx_value = {48'd0, idx_shifted[15:0]};
      2'd2: idx_value = {32'd0, idx_shifted[31:0]};
      default: idx_value = idx_shifted[63:0];
    endcase
  end

  // Walk the elements in order
  wire g_end = (g_elem_q == evl_q);
  wire g_below = (g_elem_q < {1'b0, vstart_q});
  wire g_active = ~g_below & (~masked_i | v0_i[g_elem_q[7:0]]);
  wire g_index_ok = ~index_q | g_below | (f_count_q != 2'd0);
  wire c_free;
  wire r_free;
  wire g_step = g_run_q & ~g_end & ~fault_q & g_index_ok & (~g_active | r_free);
  wire g_to_addr = g_step & g_active;
  wire g_stop = g_run_q & (g_end | fault_q);

  // Place segment i = r x E + k of a pitched access at r x 128 + ((k x p) << eew), where E is
  // 16 >> eew. The column adds the pitch in bytes per segment and restarts at each row, so no
  // multiplier is needed. Linear accesses place element i at i << eew.
  wire [3:0] row_mask = 4'hf >> dshift_q;
  wire g_row_end = ((g_elem_q[3:0] & row_mask) == row_mask);
  wire [KDY_DOFF_W-1:0] g_linear = {{(KDY_DOFF_W - KDY_VL_W) {1'b0}}, g_elem_q} << dshift_q;
  wire [KDY_DOFF_W-1:0] g_pos = row_space ? {g_row_q, g_col_q} : g_linear;

  // Build the address over two stages after the walk: the low half of the index add
  // in one, the high half with the low half's carry in the next, so neither the
  // index select nor a 64-bit adder shares a stage with another adder. The
  // accumulated strided address keeps its carry into the high half pending.
  reg r_valid_q;
  reg [32:0] r_low_q;
  reg [31:0] r_high_q;
  reg [7:0] r_elem_q;
  reg [KDY_DOFF_W-1:0] r_pos_q;
  reg x_valid_q;
  reg [32:0] x_low_q;
  reg [31:0] x_high_q;
  reg [7:0] x_elem_q;
  reg [KDY_DOFF_W-1:0] x_pos_q;
  wire x_to_check = x_valid_q & c_free & ~fault_q;
  wire x_free = ~x_valid_q | x_to_check;
  wire r_to_x = r_valid_q & x_free & ~fault_q;
  assign r_free = ~r_valid_q | r_to_x;
  wire [32:0] r_low = index_q ? {1'b0, base_q[31:0]} + {1'b0, r_low_q[31:0]} : r_low_q;
  wire [31:0] x_high = (index_q ? base_q[63:32] : 32'd0) + x_high_q + {31'd0, x_low_q[32]};
  wire [63:0] x_va = {x_high, x_low_q[31:0]};
  wire g_eg_last = ((g_elem_q[3:0] & idx_pos_mask) == idx_pos_mask);
  wire f_pop = index_q & g_step & ~g_below & g_eg_last;

  // Offset of the segment in the request image: the line offset, with the element chunks of its
  // beat exchanged end for end on a reversed access
  wire [3:0] chunk_flip = rev_q ? 4'hf << dshift_q : 4'h0;
  wire [5:0] x_image_off = x_low_q[5:0] ^ {2'b00, chunk_flip};
  wire [6:0] x_line_end = {1'b0, x_low_q[5:0]} + {1'b0, seg_last_q[5:0]};

  // Start index reads at the EG of vstart
  wire [11:0] f_first_byte = {4'd0, vstart_q} << ishift_q;
  wire [11:0] f_last_byte = ({3'd0, evl_q} << ishift_q) - 12'd1;
  wire f_room = ({1'b0, f_count_q} + {2'd0, f_inflight_q}) < 3'd2;
  wire f_want = f_run_q & (f_eg_q <= f_last_q);
  wire f_final = f_eg_q == f_last_q;
  assign idx_rd_req_o = f_want & f_room & f_ok_q;
  assign idx_rd_eg_o  = f_abs_q;
  wire f_fire = idx_rd_req_o & idx_rd_gnt_i;

  // Check the next index EG while the current one is allowed, as the store
  // unit does, so that the read request starts from f_ok_q
  wire f_start = start_i & index_q & ({1'b0, vstart_q} < evl_q);
  assign idx_chk_valid_o = f_start | (f_want & ~(f_ok_q & f_final));
  assign idx_chk_eg_o    = f_ok_q ? f_abs_next_q : f_abs_q;
  wire f_push = f_inflight_q & f_run_q;
  assign idx_upd_valid_o = upd_valid_q;
  assign idx_upd_prog_o  = upd_prog_q;

  // Check the segment, both pages when it crosses one
  wire look_pass = ~look_bad_i & look_hit_i;
  wire c_look = (c_state_q == CS_LOOK);
  wire c_next = (c_state_q == CS_NEXT);
  wire c_whole = ~c_cross_q | c_page_b_q;
  wire walk_fault = ptw_rsp_pf_i | ptw_rsp_af_i;
  wire walk_back = (c_state_q == CS_WRSP) & ptw_rsp_valid_i;
  wire c_fault = (c_look & look_bad_i) | (walk_back & walk_fault);
  wire c_ok = c_look & look_pass & c_whole;

  // Join the checked segment to the held request when both lie in one line and place their line
  // bytes with one offset. Pitched and reversed requests also stay within one row, and reversed
  // ones then need no beat compare, because two beats of one line differ in offset by 32 per
  // beat. Segments with one offset never share a byte, and one line lies in one page. The held
  // request waits on a candidate that is still looking up or walking, without its lookup result,
  // which keeps the micro-TLB out of the emit stage; a candidate that faults costs one cycle.
  wire c_checking = c_look | (c_state_q == CS_WREQ) | (c_state_q == CS_WRSP);
  wire row_limit = row_space | rev_q;
  wire c_joins = c_checking & e_valid_q & (c_va_q[63:6] == e_vline_q) & (c_dst_q == e_dst_q) &
      (~row_limit | (c_row_q == e_row_q));
  wire c_merge = c_ok & c_joins;

  // Let the held request go when a candidate does not join it, or when the walk has ended. It
  // waits across inactive elements, so segments that a masked gap separates still merge.
  wire walk_empty = ~g_run_q & ~r_valid_q & ~x_valid_q & (c_state_q == CS_IDLE);
  wire e_leave = e_valid_q & req_free_i & ~c_joins & ((c_state_q != CS_IDLE) | walk_empty);
  wire e_free = ~e_valid_q | e_leave;
  wire c_first = c_ok & ~c_joins & e_free;
  wire c_second = c_next & e_free;
  wire c_taken = c_first | c_merge;
  assign c_free = (c_state_q == CS_IDLE) | (c_taken & ~c_line_cross_q) | c_second;

  // Split the segment's bytes at the line end
  wire [KDY_LINE_BYTES-1:0] seg_ones = ~({KDY_LINE_BYTES{1'b1}} << seg_last_q[5:0] << 1);
  wire [2*KDY_LINE_BYTES-1:0] seg_be = {{KDY_LINE_BYTES{1'b0}}, seg_ones} << c_va_q[5:0];
  wire [KDY_PPN_W-1:0] first_ppn = c_page_b_q ? c_ppn_a_q : look_ppn_i;
  wire [5:0] next_line = c_va_q[11:6] + 6'd1;

  assign page_load_o     = x_to_check;
  assign page_next_o     = x_va[63:12];
  assign page_step_o     = c_look & look_pass & ~c_whole;
  assign look_o          = c_look;
  assign tlb_fill_o      = walk_back & ~walk_fault;
  assign ptw_req_valid_o = (c_state_q == CS_WREQ);

  // Select the fault cause
  always @* begin
    if (walk_back) begin
      fault_cause_o = ptw_rsp_pf_i ? (store_i ? KDY_CAUSE_ST_PAGE : KDY_CAUSE_LD_PAGE)
                                   : (store_i ? KDY_CAUSE_ST_ACCESS : KDY_CAUSE_LD_ACCESS);
    end else if (xlate_i) begin
      fault_cause_o = store_i ? KDY_CAUSE_ST_PAGE : KDY_CAUSE_LD_PAGE;
    end else begin
      fault_cause_o = store_i ? KDY_CAUSE_ST_ACCESS : KDY_CAUSE_LD_ACCESS;
    end
  end

  // Mark the last request of the walk as last, or close with an empty request when the walk
  // had no active segment or ended with a fault
  wire e_final = e_leave & walk_empty & ~fault_q;
  wire e_close = e_open_q & walk_empty & ~e_valid_q & req_free_i;

  // Control state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_run_q      <= 1'b0;
      g_elem_q     <= {KDY_VL_W{1'b0}};
      g_row_q      <= {ROW_W{1'b0}};
      g_col_q      <= 7'd0;
      fault_q      <= 1'b0;
      walk_done_q  <= 1'b0;
      f_run_q      <= 1'b0;
      f_ok_q       <= 1'b0;
      f_eg_q       <= 5'd0;
      f_last_q     <= 5'd0;
      f_head_q     <= 5'd0;
      f_count_q    <= 2'd0;
      f_inflight_q <= 1'b0;
      f_wr_q       <= 1'b0;
      f_rd_q       <= 1'b0;
      upd_valid_q  <= 1'b0;
      upd_prog_q   <= {KDY_EGCNT_W{1'b0}};
      r_valid_q    <= 1'b0;
      x_valid_q    <= 1'b0;
      c_state_q    <= CS_IDLE;
      c_page_b_q   <= 1'b0;
      e_valid_q    <= 1'b0;
      e_open_q     <= 1'b0;
    end else begin
      walk_done_q <= g_stop;

      // Start the walk
      if (start_i) begin
        g_run_q      <= 1'b1;
        g_elem_q     <= {KDY_VL_W{1'b0}};
        g_row_q      <= {ROW_W{1'b0}};
        g_col_q      <= 7'd0;
        fault_q      <= 1'b0;
        e_open_q     <= 1'b1;
        f_run_q      <= f_start;
        f_ok_q       <= f_start & idx_chk_ok_i;
        f_eg_q       <= f_first_byte[8:4];
        f_head_q     <= f_first_byte[8:4];
        f_last_q     <= f_last_byte[8:4];
        f_count_q    <= 2'd0;
        f_inflight_q <= 1'b0;
        f_wr_q       <= 1'b0;
        f_rd_q       <= 1'b0;
      end else begin
        if (g_step) begin
          g_elem_q <= g_elem_q + 1'b1;
          if (g_row_end) begin
            g_row_q <= g_row_q + 1'b1;
            g_col_q <= 7'd0;
          end else begin
            g_col_q <= g_col_q + pitch_bytes_q;
          end
        end
        if (g_stop) begin
          g_run_q <= 1'b0;
          f_run_q <= 1'b0;
        end

        // Fill and drain the index queue
        if (f_fire) begin
          f_eg_q <= f_eg_q + 5'd1;
        end

        // Register the answer for the EG that f_abs_q holds next cycle
        if (g_stop) begin
          f_ok_q <= 1'b0;
        end else if (f_fire) begin
          f_ok_q <= ~f_final & idx_chk_ok_i;
        end else if (!f_ok_q) begin
          f_ok_q <= f_want & idx_chk_ok_i;
        end
        f_inflight_q <= f_fire;
        if (f_push) begin
          f_wr_q <= ~f_wr_q;
        end
        if (f_pop) begin
          f_rd_q   <= ~f_rd_q;
          f_head_q <= f_head_q + 5'd1;
        end
        f_count_q <= f_count_q + {1'b0, f_push} - {1'b0, f_pop};
      end

      // Report each index EG once it is used up
      upd_valid_q <= f_pop;
      if (f_pop) begin
        upd_prog_q <= f_head_q + 5'd1;
      end

      // Drop the elements behind a fault
      if (c_fault | fault_q) begin
        r_valid_q <= 1'b0;
        x_valid_q <= 1'b0;
      end else begin
        if (g_to_addr) begin
          r_valid_q <= 1'b1;
        end else if (r_to_x) begin
          r_valid_q <= 1'b0;
        end
        if (r_to_x) begin
          x_valid_q <= 1'b1;
        end else if (x_to_check) begin
          x_valid_q <= 1'b0;
        end
      end

      // Step the check stage; a segment that crosses a line hands over its second piece
      // in the cycle after the first
      case (c_state_q)
        CS_IDLE: ;
        CS_LOOK: begin
          if (look_bad_i) begin
            c_state_q <= CS_IDLE;
          end else if (look_pass) begin
            if (~c_whole) begin
              c_page_b_q <= 1'b1;
            end else if (c_taken) begin
              c_state_q <= c_line_cross_q ? CS_NEXT : CS_IDLE;
            end
          end else begin
            c_state_q <= CS_WREQ;
          end
        end
        CS_WREQ: begin
          if (ptw_req_ready_i) begin
            c_state_q <= CS_WRSP;
          end
        end
        CS_WRSP: begin
          if (ptw_rsp_valid_i) begin
            c_state_q <= walk_fault ? CS_IDLE : CS_LOOK;
          end
        end
        default: begin
          if (e_free) begin
            c_state_q <= CS_IDLE;
          end
        end
      endcase
      if (c_fault) begin
        fault_q <= 1'b1;
      end
      if (x_to_check) begin
        c_state_q  <= CS_LOOK;
        c_page_b_q <= 1'b0;
      end

      // Step the held request
      if (c_first | c_second) begin
        e_valid_q <= 1'b1;
      end else if (e_leave) begin
        e_valid_q <= 1'b0;
      end
      if (e_close | e_final) begin
        e_open_q <= 1'b0;
      end
    end
  end

  // Datapath state
  wire [32:0] acc_low = {1'b0, g_acc_low_q} + {1'b0, stride_q[31:0]};
  wire [31:0] acc_high = g_acc_high_q + stride_q[63:32] + {31'd0, g_acc_carry_q};

  always @(posedge clk_i) begin
    if (start_i) begin
      g_acc_low_q   <= base_q[31:0];
      g_acc_high_q  <= base_q[63:32];
      g_acc_carry_q <= 1'b0;
    end else if (g_step) begin
      g_acc_low_q   <= acc_low[31:0];
      g_acc_high_q  <= acc_high;
      g_acc_carry_q <= acc_low[32];
    end

    if (f_push) begin
      f_data_q[f_wr_q] <= idx_rd_data_i;
    end

    if (g_to_addr) begin
      r_low_q  <= index_q ? {1'b0, idx_value[31:0]} : {g_acc_carry_q, g_acc_low_q};
      r_high_q <= index_q ? idx_value[63:32] : g_acc_high_q;
      r_elem_q <= g_elem_q[7:0];
      r_pos_q  <= g_pos;
    end

    if (r_to_x) begin
      x_low_q  <= r_low;
      x_high_q <= r_high_q;
      x_elem_q <= r_elem_q;
      x_pos_q  <= r_pos_q;
    end

    if (accept_i) begin
      f_abs_q      <= iss_first_eg;
      f_abs_next_q <= iss_first_eg + 1'b1;
    end else if (f_fire) begin
      f_abs_q      <= f_abs_next_q;
      f_abs_next_q <= f_abs_next_q + 1'b1;
    end

    if (x_to_check) begin
      c_va_q         <= x_va;
      c_cross_q      <= ({1'b0, x_va[11:0]} + {6'd0, seg_last_q}) > 13'hfff;
      c_line_cross_q <= x_line_end[6];
      c_elem_q       <= x_elem_q;
      c_dst_q        <= x_pos_q - {{(KDY_DOFF_W - 6) {1'b0}}, x_image_off};
      c_row_q        <= row_space ? x_pos_q[KDY_DOFF_W-1:7] : x_pos_q[ROW_W+3:4];
    end

    if (c_look & look_pass & ~c_page_b_q) begin
      c_ppn_a_q <= look_ppn_i;
    end
    if (c_ok) begin
      c_ppn_b_q <= look_ppn_i;
    end

    // Open a request with the first or the second piece, or add the first piece
    if (c_first) begin
      e_line_q  <= {first_ppn, c_va_q[11:6]};
      e_be_q    <= seg_be[KDY_LINE_BYTES-1:0];
      e_dst_q   <= c_dst_q;
      e_vline_q <= c_va_q[63:6];
      e_row_q   <= c_row_q;
    end else if (c_second) begin
      e_line_q  <= {c_ppn_b_q, next_line};
      e_be_q    <= seg_be[2*KDY_LINE_BYTES-1:KDY_LINE_BYTES];
      e_dst_q   <= c_dst_q + KDY_LINE_BYTES[KDY_DOFF_W-1:0];
      e_vline_q <= c_va_q[63:6] + 1'b1;
      e_row_q   <= c_row_q;
    end else if (c_merge) begin
      e_be_q <= e_be_q | seg_be[KDY_LINE_BYTES-1:0];
    end
  end

  // Hand the held request to the output register, or an empty one to close the walk
  assign walk_done_o   = walk_done_q;
  assign req_load_o    = e_leave | e_close;
  assign req_line_o    = e_valid_q ? e_line_q : {KDY_LINE_W{1'b0}};
  assign req_be_o      = e_valid_q ? e_be_q : {KDY_LINE_BYTES{1'b0}};
  assign req_dst_off_o = e_valid_q ? e_dst_q : {KDY_DOFF_W{1'b0}};
  assign req_last_o    = e_close | e_final;
  assign req_pitch_o   = pitch_q;
  assign req_rev_o     = rev_q;
  assign fault_o       = fault_q;
  assign fault_set_o   = c_fault;
  assign fault_tval_o  = c_page_b_q ? {page_i, 12'd0} : c_va_q;
  assign fault_elem_o  = c_elem_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, f_first_byte[11:9], f_first_byte[3:0], f_last_byte[11:9], f_last_byte[3:0],
                     idx_shifted[127:64], x_line_end[5:0], iss_q[3], iss_first_byte[11:9],
                     iss_first_byte[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
