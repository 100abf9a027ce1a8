// Address check, unit-stride walk

module kdy_adr_unit (
    clk_i,
    rst_ni,
    accept_i,
    dsp_iss_bus_i,
    start_i,
    run_i,
    masked_i,
    store_i,
    xlate_i,
    v0_i,
    page_i,
    page_step_o,
    look_bad_i,
    look_hit_i,
    look_ppn_i,
    tlb_fill_o,
    ptw_req_valid_o,
    ptw_req_ready_i,
    ptw_rsp_valid_i,
    ptw_rsp_pf_i,
    ptw_rsp_af_i,
    req_free_i,
    req_done_i,
    req_load_o,
    req_line_o,
    req_be_o,
    req_dst_off_o,
    req_last_o,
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
  input wire run_i;
  input wire masked_i;
  input wire store_i;
  input wire xlate_i;
  input wire [KDY_VLEN-1:0] v0_i;

  // Page register, micro-TLB and walker
  input wire [KDY_VA_W-13:0] page_i;
  output wire page_step_o;
  input wire look_bad_i;
  input wire look_hit_i;
  input wire [KDY_PPN_W-1:0] look_ppn_i;
  output wire tlb_fill_o;
  output wire ptw_req_valid_o;
  input wire ptw_req_ready_i;
  input wire ptw_rsp_valid_i;
  input wire ptw_rsp_pf_i;
  input wire ptw_rsp_af_i;

  // Line requests
  input wire req_free_i;
  input wire req_done_i;
  output wire req_load_o;
  output wire [KDY_LINE_W-1:0] req_line_o;
  output wire [KDY_LINE_BYTES-1:0] req_be_o;
  output wire [KDY_DOFF_W-1:0] req_dst_off_o;
  output wire req_last_o;

  // Fault
  output wire fault_o;
  output wire fault_set_o;
  output reg [4:0] fault_cause_o;
  output wire [63:0] fault_tval_o;
  output wire [KDY_VSTART_W-1:0] fault_elem_o;

  localparam [2:0] PC_IDLE = 3'd0;
  localparam [2:0] PC_LOOK = 3'd1;
  localparam [2:0] PC_WREQ = 3'd2;
  localparam [2:0] PC_WRSP = 3'd3;
  localparam [2:0] PC_DONE = 3'd4;

  // An access spans at most 256 bytes (eight registers), which is five lines in two pages.
  localparam LINES = 5;
  localparam SPAN = LINES * KDY_LINE_BYTES;

  // Decode the issue bus
  wire [11:0] iss_base_lo = dsp_iss_bus_i[KDY_ISS_SCALAR+:12];
  wire [2:0] iss_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  wire iss_whole = (iss_mode == KDY_MEM_WHOLE);
  wire iss_mask = (iss_mode == KDY_MEM_MASK);
  wire [1:0] iss_shift = iss_mask ? 2'd0 : dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2];

  // Find the first element that starts in the next 4 KB page
  wire [12:0] iss_room = 13'h1000 - {1'b0, iss_base_lo};
  wire [12:0] iss_page_elem = (iss_room + ((13'd1 << iss_shift) - 13'd1)) >> iss_shift;

  // Find the element that starts in the first page and ends in the next, when the page
  // ends within the five lines
  wire [2:0] iss_tail = iss_room[2:0] & ~(3'b111 << iss_shift);
  wire [8:0] iss_split_elem = iss_room[8:0] >> iss_shift;
  wire iss_split = (iss_tail != 3'd0) & (iss_base_lo[11:6] >= 6'd59);

  // Instruction state
  reg [1:0] shift_q;
  reg [KDY_VSTART_W-1:0] vstart_q;
  reg [KDY_VL_W-1:0] evl_q;
  reg [11:0] base_lo_q;
  reg [8:0] page_elem_q;
  reg split_q;
  reg [2:0] tail_q;
  reg [8:0] split_elem_q;

  // Setup results
  wire gen_has_a;
  wire gen_has_b;
  wire [7:0] gen_first_a;
  wire [7:0] gen_first_b;
  wire [SPAN-1:0] gen_bytes;
  wire [LINES-1:0] gen_line_has;
  reg has_b_q;
  reg [7:0] first_a_q;
  reg [7:0] first_b_q;
  reg [SPAN-1:0] bytes_q;
  reg split_active_q;

  // Page check
  reg [2:0] pc_state_q;
  reg page_b_q;
  reg ok_a_q;
  reg ok_b_q;
  reg [KDY_PPN_W-1:0] ppn_a_q;
  reg [KDY_PPN_W-1:0] ppn_b_q;
  reg fault_q;
  reg fault_b_q;

  // Line emission
  reg [LINES-1:0] remain_q;
  reg split_left_q;
  reg emit_done_q;

  wire [7:0] cur_elem;
  wire [11:0] cur_offset;
  wire look_pass;
  wire walk_fault;
  wire page_b_first;
  wire page_b_next;

  reg [2:0] line_idx;
  reg [KDY_LINE_BYTES-1:0] line_be;
  wire [2:0] split_idx;
  wire [LINES-1:0] split_line;
  wire [KDY_LINE_BYTES-1:0] split_be;
  wire split_active;
  wire send_split;
  wire [2:0] out_idx;
  wire [LINES-1:0] line_bit;
  wire [6:0] line_va;
  wire line_in_b;
  wire need_b;
  wire line_ok;
  wire page_ok;
  wire pass_now;
  wire [KDY_PPN_W-1:0] line_ppn;
  wire line_blocked;
  wire remain_empty;
  wire nothing_left;
  wire line_final;
  wire emit_data;
  wire emit_end;
  wire emit;
  integer scan;

  // Capture the instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q      <= 2'd0;
      vstart_q     <= {KDY_VSTART_W{1'b0}};
      evl_q        <= {KDY_VL_W{1'b0}};
      base_lo_q    <= 12'd0;
      page_elem_q  <= 9'd0;
      split_q      <= 1'b0;
      tail_q       <= 3'd0;
      split_elem_q <= 9'd0;
    end else if (accept_i) begin
      shift_q <= iss_shift;
      vstart_q <= dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
      evl_q       <= (iss_whole | iss_mask) ? dsp_iss_bus_i[KDY_ISS_MEM_EVL+:KDY_VL_W]
                                            : dsp_iss_bus_i[KDY_ISS_VL+:KDY_VL_W];
      base_lo_q <= iss_base_lo;
      page_elem_q <= (|iss_page_elem[12:9]) ? 9'h100 : iss_page_elem[8:0];
      split_q <= iss_split;
      tail_q <= iss_tail;
      split_elem_q <= iss_split_elem;
    end
  end

  // Hold back the straddler's bytes in the last line of the first page
  assign split_idx  = ~base_lo_q[8:6];
  assign split_line = {{(LINES - 1) {1'b0}}, split_q} << split_idx;
  assign split_be   = ~({KDY_LINE_BYTES{1'b1}} >> tail_q);

  kdy_adr_gen u_gen (
      .vstart_i    (vstart_q),
      .evl_i       (evl_q),
      .masked_i    (masked_i),
      .v0_i        (v0_i),
      .eew_i       (shift_q),
      .offset_i    (base_lo_q[5:0]),
      .page_elem_i (page_elem_q),
      .split_line_i(split_line),
      .split_be_i  (split_be),
      .has_a_o     (gen_has_a),
      .has_b_o     (gen_has_b),
      .first_a_o   (gen_first_a),
      .first_b_o   (gen_first_b),
      .bytes_o     (gen_bytes),
      .line_has_o  (gen_line_has)
  );

  // Test the straddler beside the generator, so that no select follows its search
  assign split_active = split_q & (split_elem_q >= {1'b0, vstart_q}) & (split_elem_q < evl_q) &
                        (~masked_i | v0_i[split_elem_q[7:0]]);

  // Register the element and byte masks
  always @(posedge clk_i) begin
    if (start_i) begin
      first_a_q <= gen_first_a;
      first_b_q <= gen_first_b;
      bytes_q   <= gen_bytes;
    end
  end

  // Check the current page; an active straddler is the first element of the second page
  assign cur_elem   = ~page_b_q ? first_a_q : split_active_q ? split_elem_q[7:0] : first_b_q;
  assign cur_offset = base_lo_q + ({4'd0, cur_elem} << shift_q);
  assign look_pass  = ~look_bad_i & look_hit_i;
  assign walk_fault = ptw_rsp_pf_i | ptw_rsp_af_i;
  assign tlb_fill_o = (pc_state_q == PC_WRSP) & ptw_rsp_valid_i & ~walk_fault;

  // Select the fault cause
  always @* begin
    if ((pc_state_q == PC_WRSP) & ptw_rsp_pf_i) begin
      fault_cause_o = store_i ? KDY_CAUSE_ST_PAGE : KDY_CAUSE_LD_PAGE;
    end else if (pc_state_q == PC_WRSP) begin
      fault_cause_o = store_i ? KDY_CAUSE_ST_ACCESS : KDY_CAUSE_LD_ACCESS;
    end else if (xlate_i) begin
      fault_cause_o = store_i ? KDY_CAUSE_ST_PAGE : KDY_CAUSE_LD_PAGE;
    end else begin
      fault_cause_o = store_i ? KDY_CAUSE_ST_ACCESS : KDY_CAUSE_LD_ACCESS;
    end
  end

  // Move the page register to the second page
  assign page_b_first    = (pc_state_q == PC_IDLE) & start_i & ~gen_has_a & gen_has_b;
  assign page_b_next     = (pc_state_q == PC_LOOK) & look_pass & ~page_b_q & has_b_q;
  assign page_step_o     = page_b_first | page_b_next;

  // Walk on a miss
  assign ptw_req_valid_o = (pc_state_q == PC_WREQ);

  // Step through the pages
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_state_q     <= PC_IDLE;
      page_b_q       <= 1'b0;
      has_b_q        <= 1'b0;
      ok_a_q         <= 1'b0;
      ok_b_q         <= 1'b0;
      fault_q        <= 1'b0;
      fault_b_q      <= 1'b0;
      split_active_q <= 1'b0;
    end else begin
      if (accept_i) begin
        page_b_q <= 1'b0;
        ok_a_q   <= 1'b0;
        ok_b_q   <= 1'b0;
        fault_q  <= 1'b0;
      end

      case (pc_state_q)
        PC_IDLE: begin
          if (start_i) begin
            has_b_q <= gen_has_b | split_active;
            split_active_q <= split_active;
            if (gen_has_a) begin
              pc_state_q <= PC_LOOK;
            end else if (gen_has_b) begin
              pc_state_q <= PC_LOOK;
              page_b_q   <= 1'b1;
            end else begin
              pc_state_q <= PC_DONE;
            end
          end
        end
        PC_LOOK: begin
          if (look_bad_i) begin
            fault_q    <= 1'b1;
            fault_b_q  <= page_b_q;
            pc_state_q <= PC_DONE;
          end else if (look_pass) begin
            if (page_b_q) begin
              ok_b_q     <= 1'b1;
              pc_state_q <= PC_DONE;
            end else begin
              ok_a_q <= 1'b1;
              if (has_b_q) begin
                page_b_q <= 1'b1;
              end else begin
                pc_state_q <= PC_DONE;
              end
            end
          end else begin
            pc_state_q <= PC_WREQ;
          end
        end
        PC_WREQ: begin
          if (ptw_req_ready_i) begin
            pc_state_q <= PC_WRSP;
          end
        end
        PC_WRSP: begin
          if (ptw_rsp_valid_i) begin
            if (walk_fault) begin
              fault_q    <= 1'b1;
              fault_b_q  <= page_b_q;
              pc_state_q <= PC_DONE;
            end else begin
              pc_state_q <= PC_LOOK;
            end
          end
        end
        default: begin
          if (req_done_i) begin
            pc_state_q <= PC_IDLE;
          end
        end
      endcase
    end
  end

  // Record the page frame
  always @(posedge clk_i) begin
    if ((pc_state_q == PC_LOOK) & look_pass) begin
      if (page_b_q) begin
        ppn_b_q <= look_ppn_i;
      end else begin
        ppn_a_q <= look_ppn_i;
      end
    end
  end

  assign fault_o = fault_q;
  assign fault_set_o  = ((pc_state_q == PC_LOOK) & look_bad_i) |
                        ((pc_state_q == PC_WRSP) & ptw_rsp_valid_i & walk_fault);
  // Report the first byte of the second page for a straddler that faults there
  assign fault_tval_o = {page_i, (page_b_q & split_active_q) ? 12'd0 : cur_offset};
  assign fault_elem_o = cur_elem;

  // Pick the lowest line still to send
  always @* begin
    line_idx = 3'd0;
    for (scan = LINES - 1; scan >= 0; scan = scan - 1) begin
      if (remain_q[scan]) begin
        line_idx = scan[2:0];
      end
    end
  end

  always @* begin
    case (line_idx)
      3'd0:    line_be = bytes_q[0*KDY_LINE_BYTES+:KDY_LINE_BYTES];
      3'd1:    line_be = bytes_q[1*KDY_LINE_BYTES+:KDY_LINE_BYTES];
      3'd2:    line_be = bytes_q[2*KDY_LINE_BYTES+:KDY_LINE_BYTES];
      3'd3:    line_be = bytes_q[3*KDY_LINE_BYTES+:KDY_LINE_BYTES];
      default: line_be = bytes_q[4*KDY_LINE_BYTES+:KDY_LINE_BYTES];
    endcase
  end

  // Send the straddler's first-page piece after the second page passes, ahead of that page's lines
  assign line_va = {1'b0, base_lo_q[11:6]} + {4'd0, line_idx};
  assign line_in_b = line_va[6];
  assign remain_empty = ~|remain_q;
  assign send_split = split_left_q & (remain_empty | line_in_b);
  assign out_idx = send_split ? split_idx : line_idx;
  assign line_bit = {{(LINES - 1) {1'b0}}, ~send_split} << line_idx;
  assign nothing_left = remain_empty & ~split_left_q;

  // Send a line in the cycle its own page passes. The page must match, because a first page
  // that holds only the straddler sends nothing before the second page passes.
  assign need_b = send_split | line_in_b;
  assign page_ok = need_b ? ok_b_q : ok_a_q;
  assign pass_now = (pc_state_q == PC_LOOK) & look_pass;
  assign line_ok = page_ok | (pass_now & (page_b_q == need_b));
  assign line_ppn = (send_split | ~line_in_b & ok_a_q) ? ppn_a_q : ~page_ok ? look_ppn_i : ppn_b_q;
  assign line_blocked = fault_q & (~fault_b_q | need_b);
  assign line_final = ~|(remain_q & ~line_bit) & ~(split_left_q & ~send_split);

  // Emit lines and the closing request
  // A fault after some lines were sent still ends with an empty request, because
  // every instruction must see last exactly once.
  assign emit_data = run_i & ~emit_done_q & ~nothing_left & line_ok & ~line_blocked;
  assign emit_end   = run_i & ~emit_done_q
                    & (fault_q ? (nothing_left | line_blocked) : (nothing_left & (pc_state_q == PC_DONE)));
  assign emit = req_free_i & (emit_data | emit_end);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q     <= {LINES{1'b0}};
      split_left_q <= 1'b0;
      emit_done_q  <= 1'b0;
    end else begin
      if (start_i) begin
        remain_q     <= gen_line_has;
        split_left_q <= split_active;
        emit_done_q  <= 1'b0;
      end else if (emit) begin
        remain_q     <= remain_q & ~line_bit;
        split_left_q <= split_left_q & ~send_split;
        emit_done_q  <= emit_end | line_final;
      end
    end
  end

  assign req_load_o = emit;
  assign req_line_o = emit_end ? {KDY_LINE_W{1'b0}} : {line_ppn, send_split ? 6'h3f : line_va[5:0]};
  assign req_be_o = emit_end ? {KDY_LINE_BYTES{1'b0}} : send_split ? split_be : line_be;
  assign req_dst_off_o = emit_end ? {KDY_DOFF_W{1'b0}}
                                  : {{(KDY_DOFF_W - 9) {1'b0}}, out_idx, 6'd0} -
                                    {{(KDY_DOFF_W - 6) {1'b0}}, base_lo_q[5:0]};
  assign req_last_o = emit_end | line_final;

endmodule
