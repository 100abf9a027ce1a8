// Address check assertions

module kdy_adr_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        seq_adr_valid_i,
    input logic        adr_idle_o,
    input logic        dsp_sfence_i,
    input logic [ 1:0] adr_chk_valid_o,
    input logic [ 3:0] adr_src_upd_valid_o,
    input logic [19:0] adr_src_upd_prog_o,
    input logic        ptw_req_valid_o,
    input logic        ptw_req_ready_i,
    input logic [26:0] ptw_req_vpn_o,
    input logic        ptw_rsp_valid_i,
    input logic        adr_req_valid_o,
    input logic        adr_req_store_o,
    input logic        ldu_req_ready_i,
    input logic        stu_req_ready_i,
    input logic [ 3:0] adr_req_id_o,
    input logic [33:0] adr_req_line_o,
    input logic [63:0] adr_req_be_o,
    input logic [10:0] adr_req_dst_off_o,
    input logic [ 2:0] adr_req_pitch_o,
    input logic        adr_req_rev_o,
    input logic        adr_req_last_o,
    input logic        adr_xlt_done_o,
    input logic        adr_xlt_trap_o,
    input logic        adr_xlt_trim_o,
    input logic [ 1:0] iss_eew,
    input logic [15:0] tlb_valid,
    input logic [15:0] tlb_hits,
    input logic        elem,
    input logic        unit_page_step,
    input logic        unit_req_load,
    input logic        unit_fault_set,
    input logic        elem_page_change,
    input logic        elem_req_load,
    input logic        elem_fault_set
);

  logic walk_open;
  logic insn_open;
  logic req_fire;
  logic req_seen;
  logic [2:0] req_pitch;
  logic req_rev;
  logic [1:0] insn_eew;
  logic req_data;
  logic order_seen;
  logic [10:0] order_high;
  logic [10:0] req_low;
  logic [10:0] req_high;

  assign req_fire = adr_req_valid_o && (adr_req_store_o ? stu_req_ready_i : ldu_req_ready_i);

  // Track the open walk and the open instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_open <= 1'b0;
      insn_open <= 1'b0;
      req_seen  <= 1'b0;
    end else begin
      if (ptw_req_valid_o && ptw_req_ready_i) begin
        walk_open <= 1'b1;
      end else if (ptw_rsp_valid_i) begin
        walk_open <= 1'b0;
      end
      if (seq_adr_valid_i && adr_idle_o) begin
        insn_open <= 1'b1;
      end else if (req_fire && adr_req_last_o) begin
        insn_open <= 1'b0;
      end
      if (seq_adr_valid_i && adr_idle_o) begin
        req_seen <= 1'b0;
      end else if (req_fire) begin
        req_seen <= 1'b1;
      end
    end
  end

  // Keep the first request's layout fields
  always_ff @(posedge clk_i) begin
    if (req_fire && !req_seen) begin
      req_pitch <= adr_req_pitch_o;
      req_rev   <= adr_req_rev_o;
    end
  end

  // Find the lowest and highest destination position of the request. Image byte x lies at
  // (dst_off + x) mod 2048, and a reversed request's image has the EEW chunks of its beat
  // exchanged end for end, so its line byte b is image byte b with the chunk index inverted.
  assign req_data = adr_req_be_o != '0;
  always_comb begin
    logic [ 5:0] flip;
    logic [10:0] place;
    flip     = adr_req_rev_o ? {2'b00, 4'hf << insn_eew} : 6'd0;
    req_low  = '1;
    req_high = '0;
    for (int b = 0; b < 64; b++) begin
      place = adr_req_dst_off_o + 11'(6'(b) ^ flip);
      if (adr_req_be_o[b] && place < req_low) req_low = place;
      if (adr_req_be_o[b] && place > req_high) req_high = place;
    end
  end

  // Keep the EEW and the highest position sent so far in the instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insn_eew   <= '0;
      order_seen <= 1'b0;
      order_high <= '0;
    end else if (seq_adr_valid_i && adr_idle_o) begin
      insn_eew   <= iss_eew;
      order_seen <= 1'b0;
    end else if (req_fire && req_data) begin
      order_seen <= 1'b1;
      order_high <= req_high;
    end
  end

  // Walker handshake
  a_walk_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_req_valid_o && !ptw_req_ready_i |=> ptw_req_valid_o && $stable(
      ptw_req_vpn_o
  ));
  a_walk_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_open |-> !ptw_req_valid_o);
  a_walk_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptw_rsp_valid_i |-> walk_open);
  a_walk_no_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dsp_sfence_i |-> !walk_open && adr_idle_o);

  // Line request handshake
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_req_valid_o && !req_fire |=> adr_req_valid_o
          && $stable(
      {adr_req_store_o, adr_req_id_o, adr_req_line_o, adr_req_be_o,
                      adr_req_dst_off_o, adr_req_pitch_o, adr_req_rev_o, adr_req_last_o}
  ));
  a_req_in_insn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adr_req_valid_o |-> insn_open);
  a_req_empty_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_req_valid_o && adr_req_be_o == '0 |-> adr_req_last_o
          && adr_req_line_o == '0 && adr_req_dst_off_o == '0);

  // One pitch and one reversal per instruction; a reversed request lies in one beat
  a_req_layout_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_req_valid_o && req_seen |-> adr_req_pitch_o == req_pitch && adr_req_rev_o == req_rev);
  a_req_rev_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_req_valid_o && adr_req_rev_o |-> adr_req_pitch_o == '0
          && $onehot0({|adr_req_be_o[63:48], |adr_req_be_o[47:32], |adr_req_be_o[31:16], |adr_req_be_o[15:0]}));

  // Requests leave in ascending destination order, and no byte goes to a position twice
  a_req_ascending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire && req_data && order_seen |-> req_low > order_high);

  // One instruction at a time, one outcome with its last request
  a_issue_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_adr_valid_i |-> adr_idle_o);
  a_idle_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_idle_o |-> !insn_open && !adr_req_valid_o);
  a_done_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_xlt_done_o == (req_fire && adr_req_last_o));
  a_done_then_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_xlt_done_o |=> adr_idle_o && !adr_req_valid_o);
  a_outcome_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_xlt_done_o |-> !(adr_xlt_trap_o && adr_xlt_trim_o));

  // Mask and index source progress
  a_src_v0_idx_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (adr_src_upd_valid_o & 4'b0101) == 4'b0000);
  a_src_v0_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_src_upd_valid_o[3] |-> adr_src_upd_prog_o[19:15] == 5'd2);
  a_src_idx_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_src_upd_valid_o[1] |-> adr_src_upd_prog_o[9:5] != 5'd0 && adr_src_upd_prog_o[9:5] <= 5'd16);
  a_chk_in_insn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adr_chk_valid_o != 2'b00 |-> insn_open);

  // Only the walk of the current mode moves the shared page, request and fault registers
  a_unit_walk_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_page_step || unit_req_load || unit_fault_set |-> !elem);
  a_elem_walk_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      elem_page_change || elem_req_load || elem_fault_set |-> elem);

  // Micro-TLB holds no duplicate translation
  a_tlb_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      tlb_hits
  ) && (tlb_hits & ~tlb_valid) == '0);

  // Cover walks and trims
  c_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ptw_rsp_valid_i);
  c_trim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adr_xlt_done_o && adr_xlt_trim_o);

endmodule

bind kdy_adr kdy_adr_sva u_kdy_adr_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .seq_adr_valid_i    (seq_adr_valid_i),
    .adr_idle_o         (adr_idle_o),
    .dsp_sfence_i       (dsp_sfence_i),
    .adr_chk_valid_o    (adr_chk_valid_o),
    .adr_src_upd_valid_o(adr_src_upd_valid_o),
    .adr_src_upd_prog_o (adr_src_upd_prog_o),
    .ptw_req_valid_o    (ptw_req_valid_o),
    .ptw_req_ready_i    (ptw_req_ready_i),
    .ptw_req_vpn_o      (ptw_req_vpn_o),
    .ptw_rsp_valid_i    (ptw_rsp_valid_i),
    .adr_req_valid_o    (adr_req_valid_o),
    .adr_req_store_o    (adr_req_store_o),
    .ldu_req_ready_i    (ldu_req_ready_i),
    .stu_req_ready_i    (stu_req_ready_i),
    .adr_req_id_o       (adr_req_id_o),
    .adr_req_line_o     (adr_req_line_o),
    .adr_req_be_o       (adr_req_be_o),
    .adr_req_dst_off_o  (adr_req_dst_off_o),
    .adr_req_pitch_o    (adr_req_pitch_o),
    .adr_req_rev_o      (adr_req_rev_o),
    .adr_req_last_o     (adr_req_last_o),
    .adr_xlt_done_o     (adr_xlt_done_o),
    .adr_xlt_trap_o     (adr_xlt_trap_o),
    .adr_xlt_trim_o     (adr_xlt_trim_o),
    .iss_eew            (dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2]),
    .tlb_valid          (u_tlb.valid_q),
    .tlb_hits           (u_tlb.hits),
    .elem               (elem_q),
    .unit_page_step     (us_page_step),
    .unit_req_load      (us_req_load),
    .unit_fault_set     (us_fault_set),
    .elem_page_change   (el_page_load | el_page_step),
    .elem_req_load      (el_req_load),
    .elem_fault_set     (el_fault_set)
);

// Prefetch lookup assertions

module kdy_adr_pf_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        adr_idle_o,
    input logic        dsp_sfence_i,
    input logic        dsp_pf_en_i,
    input logic [ 5:0] dsp_pf_size_i,
    input logic [27:0] dsp_pf_base_i,
    input logic        dsp_pf_flush_i,
    input logic        pfu_pfq_valid_i,
    input logic [57:0] pfu_pfq_va_i,
    input logic        pfu_pfq_xlate_i,
    input logic        adr_pfq_take_o,
    input logic        adr_pf_valid_o,
    input logic [33:0] adr_pf_line_o,
    input logic        adr_pf_priv_o,
    input logic        axi_pf_ready_i,
    input logic        adr_pf_idle_o,
    input logic        ptw_req_valid_o,
    input logic [26:0] ptw_req_vpn_o,
    input logic [26:0] page_vpn,
    input logic        ptw_rsp_valid_i,
    input logic        unit_look,
    input logic        elem_look,
    input logic        tlb_fill,
    input logic        tlb_flush,
    input logic [15:0] tlb_valid,
    input logic [ 3:0] tlb_fill_ptr,
    input logic        look_valid,
    input logic        look_free,
    input logic        out_valid
);

  logic        flush;
  logic        look_va_high;
  logic        out_va_high;
  logic        look_xlate;
  logic        out_xlate;
  logic [33:0] look_va_line;
  logic [33:0] out_va_line;
  logic [27:0] region_keep;

  assign flush = dsp_pf_flush_i || dsp_sfence_i;
  assign region_keep = 28'hfff_ffff << (dsp_pf_size_i - 6'd12);

  // Follow each line's virtual address through the two stages
  always_ff @(posedge clk_i) begin
    if (adr_pfq_take_o) begin
      look_va_high <= pfu_pfq_va_i[57:34] != '0;
      look_va_line <= pfu_pfq_va_i[33:0];
      look_xlate   <= pfu_pfq_xlate_i;
    end
    if (look_valid && (!out_valid || axi_pf_ready_i)) begin
      out_va_high <= look_va_high;
      out_va_line <= look_va_line;
      out_xlate   <= look_xlate;
    end
  end

  // Take the head only when it is offered, enabled, and the walk's lookup is idle
  a_pf_take_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_pfq_take_o |-> pfu_pfq_valid_i && dsp_pf_en_i && !flush);
  a_pf_take_walk_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_pfq_take_o |-> !unit_look && !elem_look);
  a_pf_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adr_pfq_take_o |-> look_free);

  // Never walk or change the micro-TLB for a prefetch
  // A walk request starts only after a lookup of the walk itself, for the page register.
  a_pf_no_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(ptw_req_valid_o) |-> $past(unit_look || elem_look) && !adr_idle_o);
  a_pf_walk_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_req_valid_o |-> ptw_req_vpn_o == page_vpn);
  a_pf_fill_on_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tlb_fill |-> ptw_rsp_valid_i);
  a_pf_tlb_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tlb_fill && !tlb_flush |=> $stable(tlb_valid) && $stable(tlb_fill_ptr));

  // Pass only lines inside the region and below 2^40
  a_pf_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_pf_valid_o && !flush |-> ((adr_pf_line_o[33:6] ^ dsp_pf_base_i) & region_keep) == '0);
  a_pf_bare_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_pf_valid_o && !out_xlate |-> !out_va_high && adr_pf_line_o == out_va_line);

  // Empty both stages in the cycle after a flush
  a_pf_flush_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> adr_pf_idle_o);
  a_pf_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_pf_idle_o == (!look_valid && !out_valid));

  // Hold the offered line until it is taken
  a_pf_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adr_pf_valid_o && !axi_pf_ready_i && !flush |=> adr_pf_valid_o && $stable(
      {adr_pf_line_o, adr_pf_priv_o}
  ));

  // Region moves only with a flush, in the same cycle or the one before
  a_pf_region_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$stable({dsp_pf_size_i, dsp_pf_base_i}) |-> dsp_pf_flush_i || $past(dsp_pf_flush_i));

  // Cover lookups beside a walk and passed lines
  c_pf_take_in_insn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adr_pfq_take_o && !adr_idle_o);
  c_pf_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adr_pf_valid_o && axi_pf_ready_i);
  c_pf_flush_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && look_valid && out_valid);

endmodule

bind kdy_adr kdy_adr_pf_sva u_kdy_adr_pf_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .adr_idle_o     (adr_idle_o),
    .dsp_sfence_i   (dsp_sfence_i),
    .dsp_pf_en_i    (dsp_pf_en_i),
    .dsp_pf_size_i  (dsp_pf_size_i),
    .dsp_pf_base_i  (dsp_pf_base_i),
    .dsp_pf_flush_i (dsp_pf_flush_i),
    .pfu_pfq_valid_i(pfu_pfq_valid_i),
    .pfu_pfq_va_i   (pfu_pfq_va_i),
    .pfu_pfq_xlate_i(pfu_pfq_xlate_i),
    .adr_pfq_take_o (adr_pfq_take_o),
    .adr_pf_valid_o (adr_pf_valid_o),
    .adr_pf_line_o  (adr_pf_line_o),
    .adr_pf_priv_o  (adr_pf_priv_o),
    .axi_pf_ready_i (axi_pf_ready_i),
    .adr_pf_idle_o  (adr_pf_idle_o),
    .ptw_req_valid_o(ptw_req_valid_o),
    .ptw_req_vpn_o  (ptw_req_vpn_o),
    .page_vpn       (page_hi_q[26:0]),
    .ptw_rsp_valid_i(ptw_rsp_valid_i),
    .unit_look      (u_unit.pc_state_q == u_unit.PC_LOOK),
    .elem_look      (u_elem.c_state_q == u_elem.CS_LOOK),
    .tlb_fill       (u_tlb.fill_i),
    .tlb_flush      (u_tlb.flush_i),
    .tlb_valid      (u_tlb.valid_q),
    .tlb_fill_ptr   (u_tlb.fill_ptr_q),
    .look_valid     (u_pf.look_valid_q),
    .look_free      (u_pf.look_free),
    .out_valid      (u_pf.out_valid_q)
);
