// Address check

module kdy_adr (
    clk_i,
    rst_ni,
    seq_adr_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    dsp_sfence_i,
    adr_chk_valid_o,
    adr_chk_id_o,
    adr_chk_eg_o,
    adr_chk_write_o,
    adr_chk_ok_i,
    vrf_v0_i,
    adr_src_upd_valid_o,
    adr_src_upd_id_o,
    adr_src_upd_prog_o,
    adr_idx_chk_valid_o,
    adr_idx_chk_eg_o,
    adr_idx_chk_ok_i,
    adr_rd_req_o,
    adr_rd_eg_o,
    adr_rd_gnt_i,
    adr_rd_data_i,
    ptw_req_valid_o,
    ptw_req_ready_i,
    ptw_req_vpn_o,
    ptw_rsp_valid_i,
    ptw_rsp_ppn_i,
    ptw_rsp_size_i,
    ptw_rsp_r_i,
    ptw_rsp_w_i,
    ptw_rsp_x_i,
    ptw_rsp_u_i,
    ptw_rsp_a_i,
    ptw_rsp_d_i,
    ptw_rsp_pf_i,
    ptw_rsp_af_i,
    adr_req_valid_o,
    adr_req_store_o,
    ldu_req_ready_i,
    stu_req_ready_i,
    adr_req_id_o,
    adr_req_line_o,
    adr_req_be_o,
    adr_req_dst_off_o,
    adr_req_pitch_o,
    adr_req_rev_o,
    adr_req_last_o,
    adr_xlt_done_o,
    adr_xlt_id_o,
    adr_xlt_trap_o,
    adr_xlt_cause_o,
    adr_xlt_tval_o,
    adr_xlt_elem_o,
    adr_xlt_trim_o,
    adr_xlt_priv_o,
    adr_xlt_sum_o,
    adr_xlt_mxr_o,
    adr_xlt_asid_o,
    adr_xlt_xlate_o,
    adr_idle_o,
    dsp_pf_en_i,
    dsp_pf_size_i,
    dsp_pf_base_i,
    dsp_pf_flush_i,
    pfu_pfq_valid_i,
    pfu_pfq_va_i,
    pfu_pfq_priv_i,
    pfu_pfq_sum_i,
    pfu_pfq_mxr_i,
    pfu_pfq_asid_i,
    pfu_pfq_xlate_i,
    adr_pfq_take_o,
    adr_pf_valid_o,
    adr_pf_line_o,
    adr_pf_priv_o,
    axi_pf_ready_i,
    adr_pf_idle_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;

  // Issue
  input wire seq_adr_valid_i;
  input wire [KDY_IFT_ID_W-1:0] seq_iss_id_i;
  // The bus carries every issue field, most of which belong to other pipes.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dsp_sfence_i;

  // Mask check and source progress
  output wire [1:0] adr_chk_valid_o;
  output wire [2*KDY_IFT_ID_W-1:0] adr_chk_id_o;
  output wire [2*KDY_EG_W-1:0] adr_chk_eg_o;
  output wire [1:0] adr_chk_write_o;
  input wire [1:0] adr_chk_ok_i;
  input wire [KDY_VLEN-1:0] vrf_v0_i;
  output wire [KDY_SRCS-1:0] adr_src_upd_valid_o;
  output wire [KDY_IFT_ID_W-1:0] adr_src_upd_id_o;
  output wire [KDY_SRCS*KDY_EGCNT_W-1:0] adr_src_upd_prog_o;

  // Index reads
  output wire adr_idx_chk_valid_o;
  output wire [KDY_EG_W-1:0] adr_idx_chk_eg_o;
  input wire adr_idx_chk_ok_i;
  output wire adr_rd_req_o;
  output wire [KDY_EG_W-1:0] adr_rd_eg_o;
  input wire adr_rd_gnt_i;
  input wire [KDY_DLEN-1:0] adr_rd_data_i;

  // Walker
  output wire ptw_req_valid_o;
  input wire ptw_req_ready_i;
  output wire [KDY_VPN_W-1:0] ptw_req_vpn_o;
  input wire ptw_rsp_valid_i;
  input wire [KDY_PPN_W-1:0] ptw_rsp_ppn_i;
  input wire [1:0] ptw_rsp_size_i;
  input wire ptw_rsp_r_i;
  input wire ptw_rsp_w_i;
  input wire ptw_rsp_x_i;
  input wire ptw_rsp_u_i;
  input wire ptw_rsp_a_i;
  input wire ptw_rsp_d_i;
  input wire ptw_rsp_pf_i;
  input wire ptw_rsp_af_i;

  // Line requests
  output wire adr_req_valid_o;
  output wire adr_req_store_o;
  input wire ldu_req_ready_i;
  input wire stu_req_ready_i;
  output wire [KDY_IFT_ID_W-1:0] adr_req_id_o;
  output wire [KDY_LINE_W-1:0] adr_req_line_o;
  output wire [KDY_LINE_BYTES-1:0] adr_req_be_o;
  output wire [KDY_DOFF_W-1:0] adr_req_dst_off_o;
  output wire [KDY_PITCH_W-1:0] adr_req_pitch_o;
  output wire adr_req_rev_o;
  output wire adr_req_last_o;

  // Translation outcome
  output wire adr_xlt_done_o;
  output wire [KDY_IFT_ID_W-1:0] adr_xlt_id_o;
  output wire adr_xlt_trap_o;
  output wire [4:0] adr_xlt_cause_o;
  output wire [63:0] adr_xlt_tval_o;
  output wire [KDY_VSTART_W-1:0] adr_xlt_elem_o;
  output wire adr_xlt_trim_o;

  // Context of the instruction in translation
  output wire [1:0] adr_xlt_priv_o;
  output wire adr_xlt_sum_o;
  output wire adr_xlt_mxr_o;
  output wire [KDY_ASID_W-1:0] adr_xlt_asid_o;
  output wire adr_xlt_xlate_o;

  output wire adr_idle_o;

  // Prefetch control
  input wire dsp_pf_en_i;
  input wire [KDY_PF_SIZE_W-1:0] dsp_pf_size_i;
  input wire [KDY_PF_BASE_W-1:0] dsp_pf_base_i;
  input wire dsp_pf_flush_i;

  // Prefetch queue head
  input wire pfu_pfq_valid_i;
  input wire [KDY_PF_VLINE_W-1:0] pfu_pfq_va_i;
  input wire [1:0] pfu_pfq_priv_i;
  input wire pfu_pfq_sum_i;
  input wire pfu_pfq_mxr_i;
  input wire [KDY_ASID_W-1:0] pfu_pfq_asid_i;
  input wire pfu_pfq_xlate_i;
  output wire adr_pfq_take_o;

  // Checked prefetch line
  output wire adr_pf_valid_o;
  output wire [KDY_LINE_W-1:0] adr_pf_line_o;
  output wire adr_pf_priv_o;
  input wire axi_pf_ready_i;
  output wire adr_pf_idle_o;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_V0 = 2'd1;
  localparam [1:0] ST_SETUP = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  localparam PAGE_HI_W = KDY_VA_W - 12;

  // Issue fields
  wire                      iss_vm;
  wire [     PAGE_HI_W-1:0] iss_page;
  wire [               2:0] iss_mode;
  wire                      iss_store;
  wire [               1:0] iss_priv;
  wire                      iss_sum;
  wire                      iss_mxr;
  wire                      iss_xlate;
  wire [    KDY_ASID_W-1:0] iss_asid;
  wire                      iss_whole;
  wire                      iss_elem;

  // Instruction state
  reg  [               1:0] state_q;
  reg  [  KDY_IFT_ID_W-1:0] id_q;
  reg                       store_q;
  reg                       first_only_q;
  reg                       masked_q;
  reg  [               1:0] priv_q;
  reg                       sum_q;
  reg                       mxr_q;
  reg                       xlate_q;
  reg  [     PAGE_HI_W-1:0] page_hi_q;
  reg  [    KDY_ASID_W-1:0] tlb_asid_q;
  reg  [               1:0] ok_seen_q;
  reg                       src_upd_q;
  reg                       elem_q;

  // Request register and recorded fault
  reg                       out_valid_q;
  reg  [    KDY_LINE_W-1:0] out_line_q;
  reg  [KDY_LINE_BYTES-1:0] out_be_q;
  reg  [    KDY_DOFF_W-1:0] out_dst_off_q;
  reg                       out_last_q;
  reg  [               4:0] fault_cause_q;
  reg  [              63:0] fault_tval_q;
  reg  [  KDY_VSTART_W-1:0] fault_elem_q;

  wire                      accept;
  wire                      v0_ready;
  wire                      setup_fire;
  wire                      flush;

  // Micro-TLB lookup of the page register
  wire                      tlb_hit;
  wire [     KDY_PPN_W-1:0] tlb_ppn;
  wire                      tlb_r;
  wire                      tlb_w;
  wire                      tlb_x;
  wire                      tlb_u;
  wire                      tlb_a;
  wire                      tlb_d;
  wire                      perm_fault;
  wire                      non_canonical;
  wire                      above_pa;
  wire                      look_bad;
  wire                      look_hit;
  wire [     KDY_PPN_W-1:0] look_ppn;

  // Unit-stride walk
  wire                      us_page_step;
  wire                      us_tlb_fill;
  wire                      us_ptw_req_valid;
  wire                      us_req_load;
  wire [    KDY_LINE_W-1:0] us_req_line;
  wire [KDY_LINE_BYTES-1:0] us_req_be;
  wire [    KDY_DOFF_W-1:0] us_req_dst_off;
  wire                      us_req_last;
  wire                      us_fault;
  wire                      us_fault_set;
  wire [               4:0] us_fault_cause;
  wire [              63:0] us_fault_tval;
  wire [  KDY_VSTART_W-1:0] us_fault_elem;

  // Element walk
  wire                      el_page_load;
  wire [     PAGE_HI_W-1:0] el_page_next;
  wire                      el_page_step;
  wire                      el_tlb_fill;
  wire                      el_ptw_req_valid;
  wire                      el_idx_upd_valid;
  wire [   KDY_EGCNT_W-1:0] el_idx_upd_prog;
  wire                      el_walk_done;
  wire                      el_req_load;
  wire [    KDY_LINE_W-1:0] el_req_line;
  wire [KDY_LINE_BYTES-1:0] el_req_be;
  wire [    KDY_DOFF_W-1:0] el_req_dst_off;
  wire                      el_req_last;
  wire [   KDY_PITCH_W-1:0] el_req_pitch;
  wire                      el_req_rev;
  wire                      el_fault;
  wire                      el_fault_set;
  wire [               4:0] el_fault_cause;
  wire [              63:0] el_fault_tval;
  wire [  KDY_VSTART_W-1:0] el_fault_elem;

  wire                      req_ready;
  wire                      req_accept;
  wire                      req_free;
  wire                      any_fault;

  // Prefetch lookup
  reg                       us_look_q;
  wire                      el_look;
  wire                      walk_look;
  wire [     KDY_VPN_W-1:0] pf_tlb_vpn;
  wire                      pf_tlb_hit;
  wire [     KDY_PPN_W-1:0] pf_tlb_ppn;
  wire                      pf_tlb_r;
  wire                      pf_tlb_x;
  wire                      pf_tlb_u;
  wire                      pf_tlb_a;

  // Decode the issue bus
  assign iss_vm = dsp_iss_bus_i[KDY_ISS_VM];
  assign iss_page = dsp_iss_bus_i[KDY_ISS_SCALAR+12+:PAGE_HI_W];
  assign iss_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  assign iss_store = dsp_iss_bus_i[KDY_ISS_MEM_ST];
  assign iss_priv = dsp_iss_bus_i[KDY_ISS_PRIV+:2];
  assign iss_sum = dsp_iss_bus_i[KDY_ISS_SUM];
  assign iss_mxr = dsp_iss_bus_i[KDY_ISS_MXR];
  assign iss_xlate = dsp_iss_bus_i[KDY_ISS_XLATE];
  assign iss_asid = dsp_iss_bus_i[KDY_ISS_ASID+:KDY_ASID_W];
  assign iss_whole = (iss_mode == KDY_MEM_WHOLE);

  // Walk strided, indexed and segment accesses one element at a time
  assign iss_elem            = (iss_mode == KDY_MEM_STRIDE) | (iss_mode == KDY_MEM_IDX_UNO) |
                               (iss_mode == KDY_MEM_IDX_ORD) |
                               ((dsp_iss_bus_i[KDY_ISS_MEM_NF+:3] != 3'd0) & ~iss_whole);

  assign accept = seq_adr_valid_i & (state_q == ST_IDLE);
  assign flush = dsp_sfence_i | (accept & iss_xlate & (iss_asid != tlb_asid_q));

  // Wait for both v0 element groups
  // Only registered answers count, so no path runs from the check port to the
  // setup. An allowed answer stays allowed, because older entries only make
  // progress, and a masked access pays one cycle for it.
  assign v0_ready = &ok_seen_q;
  assign setup_fire = (state_q == ST_SETUP) | ((state_q == ST_V0) & v0_ready);

  assign adr_chk_valid_o = {2{state_q == ST_V0}} & ~ok_seen_q;
  assign adr_chk_id_o = {id_q, id_q};
  assign adr_chk_eg_o = {6'd1, 6'd0};
  assign adr_chk_write_o = 2'b00;

  assign adr_src_upd_valid_o = {src_upd_q, 1'b0, el_idx_upd_valid, 1'b0};
  assign adr_src_upd_id_o = id_q;
  assign adr_src_upd_prog_o = {5'd2, {KDY_EGCNT_W{1'b0}}, el_idx_upd_prog, {KDY_EGCNT_W{1'b0}}};

  // Capture the instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      id_q         <= {KDY_IFT_ID_W{1'b0}};
      store_q      <= 1'b0;
      first_only_q <= 1'b0;
      masked_q     <= 1'b0;
      priv_q       <= 2'd0;
      sum_q        <= 1'b0;
      mxr_q        <= 1'b0;
      xlate_q      <= 1'b0;
      tlb_asid_q   <= {KDY_ASID_W{1'b0}};
      ok_seen_q    <= 2'b00;
      src_upd_q    <= 1'b0;
      elem_q       <= 1'b0;
    end else begin
      // Element mode reads v0 until its walk ends
      src_upd_q <= masked_q & ((setup_fire & ~elem_q) | (elem_q & el_walk_done));

      if (accept) begin
        id_q         <= seq_iss_id_i;
        store_q      <= iss_store;
        first_only_q <= (iss_mode == KDY_MEM_FF);
        masked_q     <= ~iss_vm & ~iss_whole;
        elem_q       <= iss_elem;
        priv_q       <= iss_priv;
        sum_q        <= iss_sum;
        mxr_q        <= iss_mxr;
        xlate_q      <= iss_xlate;
        ok_seen_q    <= 2'b00;
        state_q      <= (~iss_vm & ~iss_whole) ? ST_V0 : ST_SETUP;
        if (iss_xlate) begin
          tlb_asid_q <= iss_asid;
        end
      end

      if (state_q == ST_V0) begin
        ok_seen_q <= ok_seen_q | (adr_chk_valid_o & adr_chk_ok_i);
      end

      if (setup_fire) begin
        state_q <= ST_RUN;
      end

      if (req_accept & adr_req_last_o) begin
        state_q <= ST_IDLE;
      end
    end
  end

  // Step the page register. Both walks look up the micro-TLB from this flop, so that
  // no mode select sits in front of the lookup compare.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_hi_q <= {PAGE_HI_W{1'b0}};
    end else if (accept) begin
      page_hi_q <= iss_page;
    end else if (el_page_load) begin
      page_hi_q <= el_page_next;
    end else if (us_page_step | el_page_step) begin
      page_hi_q <= page_hi_q + 1'b1;
    end
  end

  // Check the page
  // Compare bit 38 as well, because Sv39 requires bits 63 to 39 to equal it.
  assign non_canonical = xlate_q & ~((&page_hi_q[51:26]) | ~(|page_hi_q[51:26]));
  assign above_pa      = ~xlate_q & (|page_hi_q[51:28]);

  kdy_adr_tlb u_tlb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .look_vpn_i (page_hi_q[KDY_VPN_W-1:0]),
      .look_hit_o (tlb_hit),
      .look_ppn_o (tlb_ppn),
      .look_r_o   (tlb_r),
      .look_w_o   (tlb_w),
      .look_x_o   (tlb_x),
      .look_u_o   (tlb_u),
      .look_a_o   (tlb_a),
      .look_d_o   (tlb_d),
      .pf_vpn_i   (pf_tlb_vpn),
      .pf_hit_o   (pf_tlb_hit),
      .pf_ppn_o   (pf_tlb_ppn),
      .pf_r_o     (pf_tlb_r),
      .pf_x_o     (pf_tlb_x),
      .pf_u_o     (pf_tlb_u),
      .pf_a_o     (pf_tlb_a),
      .fill_i     (us_tlb_fill | el_tlb_fill),
      .fill_vpn_i (page_hi_q[KDY_VPN_W-1:0]),
      .fill_size_i(ptw_rsp_size_i),
      .fill_ppn_i (ptw_rsp_ppn_i),
      .fill_perm_i({ptw_rsp_r_i, ptw_rsp_w_i, ptw_rsp_x_i, ptw_rsp_u_i, ptw_rsp_a_i, ptw_rsp_d_i})
  );

  kdy_adr_perm u_perm (
      .store_i(store_q),
      .priv_i (priv_q),
      .sum_i  (sum_q),
      .mxr_i  (mxr_q),
      .r_i    (tlb_r),
      .w_i    (tlb_w),
      .x_i    (tlb_x),
      .u_i    (tlb_u),
      .a_i    (tlb_a),
      .d_i    (tlb_d),
      .fault_o(perm_fault)
  );

  // Classify the lookup
  assign look_bad        = non_canonical | above_pa | (xlate_q & tlb_hit & perm_fault);
  assign look_hit        = ~xlate_q | tlb_hit;
  assign look_ppn        = xlate_q ? tlb_ppn : page_hi_q[KDY_PPN_W-1:0];

  // Walk on a miss
  assign ptw_req_valid_o = us_ptw_req_valid | el_ptw_req_valid;
  assign ptw_req_vpn_o   = page_hi_q[KDY_VPN_W-1:0];

  kdy_adr_unit u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .dsp_iss_bus_i  (dsp_iss_bus_i),
      .start_i        (setup_fire & ~elem_q),
      .run_i          (state_q == ST_RUN),
      .masked_i       (masked_q),
      .store_i        (store_q),
      .xlate_i        (xlate_q),
      .v0_i           (vrf_v0_i),
      .page_i         (page_hi_q),
      .page_step_o    (us_page_step),
      .look_bad_i     (look_bad),
      .look_hit_i     (look_hit),
      .look_ppn_i     (look_ppn),
      .tlb_fill_o     (us_tlb_fill),
      .ptw_req_valid_o(us_ptw_req_valid),
      .ptw_req_ready_i(ptw_req_ready_i),
      .ptw_rsp_valid_i(ptw_rsp_valid_i),
      .ptw_rsp_pf_i   (ptw_rsp_pf_i),
      .ptw_rsp_af_i   (ptw_rsp_af_i),
      .req_free_i     (req_free),
      .req_done_i     (adr_xlt_done_o),
      .req_load_o     (us_req_load),
      .req_line_o     (us_req_line),
      .req_be_o       (us_req_be),
      .req_dst_off_o  (us_req_dst_off),
      .req_last_o     (us_req_last),
      .fault_o        (us_fault),
      .fault_set_o    (us_fault_set),
      .fault_cause_o  (us_fault_cause),
      .fault_tval_o   (us_fault_tval),
      .fault_elem_o   (us_fault_elem)
  );

  kdy_adr_elem u_elem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .dsp_iss_bus_i  (dsp_iss_bus_i),
      .start_i        (setup_fire & elem_q),
      .masked_i       (masked_q),
      .store_i        (store_q),
      .xlate_i        (xlate_q),
      .v0_i           (vrf_v0_i),
      .page_i         (page_hi_q),
      .page_load_o    (el_page_load),
      .page_next_o    (el_page_next),
      .page_step_o    (el_page_step),
      .look_o         (el_look),
      .look_bad_i     (look_bad),
      .look_hit_i     (look_hit),
      .look_ppn_i     (look_ppn),
      .tlb_fill_o     (el_tlb_fill),
      .ptw_req_valid_o(el_ptw_req_valid),
      .ptw_req_ready_i(ptw_req_ready_i),
      .ptw_rsp_valid_i(ptw_rsp_valid_i),
      .ptw_rsp_pf_i   (ptw_rsp_pf_i),
      .ptw_rsp_af_i   (ptw_rsp_af_i),
      .idx_chk_valid_o(adr_idx_chk_valid_o),
      .idx_chk_eg_o   (adr_idx_chk_eg_o),
      .idx_chk_ok_i   (adr_idx_chk_ok_i),
      .idx_rd_req_o   (adr_rd_req_o),
      .idx_rd_eg_o    (adr_rd_eg_o),
      .idx_rd_gnt_i   (adr_rd_gnt_i),
      .idx_rd_data_i  (adr_rd_data_i),
      .idx_upd_valid_o(el_idx_upd_valid),
      .idx_upd_prog_o (el_idx_upd_prog),
      .walk_done_o    (el_walk_done),
      .req_free_i     (req_free),
      .req_load_o     (el_req_load),
      .req_line_o     (el_req_line),
      .req_be_o       (el_req_be),
      .req_dst_off_o  (el_req_dst_off),
      .req_last_o     (el_req_last),
      .req_pitch_o    (el_req_pitch),
      .req_rev_o      (el_req_rev),
      .fault_o        (el_fault),
      .fault_set_o    (el_fault_set),
      .fault_cause_o  (el_fault_cause),
      .fault_tval_o   (el_fault_tval),
      .fault_elem_o   (el_fault_elem)
  );

  // Hold the request of either walk in one register, so that the load and store units
  // see flops on the request, and record the fault of either walk
  assign req_ready  = store_q ? stu_req_ready_i : ldu_req_ready_i;
  assign req_accept = out_valid_q & req_ready;
  assign req_free   = ~out_valid_q | req_ready;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (us_req_load | el_req_load) begin
      out_valid_q <= 1'b1;
      out_last_q  <= elem_q ? el_req_last : us_req_last;
    end else if (req_accept) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (us_req_load | el_req_load) begin
      out_line_q    <= elem_q ? el_req_line : us_req_line;
      out_be_q      <= elem_q ? el_req_be : us_req_be;
      out_dst_off_q <= elem_q ? el_req_dst_off : us_req_dst_off;
    end
    if (us_fault_set | el_fault_set) begin
      fault_cause_q <= elem_q ? el_fault_cause : us_fault_cause;
      fault_tval_q  <= elem_q ? el_fault_tval : us_fault_tval;
      fault_elem_q  <= elem_q ? el_fault_elem : us_fault_elem;
    end
  end

  assign adr_req_valid_o   = out_valid_q;
  assign adr_req_store_o   = store_q;
  assign adr_req_id_o      = id_q;
  assign adr_req_line_o    = out_line_q;
  assign adr_req_be_o      = out_be_q;
  assign adr_req_dst_off_o = out_dst_off_q;
  assign adr_req_pitch_o   = elem_q ? el_req_pitch : {KDY_PITCH_W{1'b0}};
  assign adr_req_rev_o     = elem_q & el_req_rev;
  assign adr_req_last_o    = out_last_q;

  // Report the outcome with the last request
  assign any_fault         = elem_q ? el_fault : us_fault;
  assign adr_xlt_done_o    = req_accept & out_last_q;
  assign adr_xlt_id_o      = id_q;
  assign adr_xlt_trim_o    = any_fault & first_only_q & (|fault_elem_q);
  assign adr_xlt_trap_o    = any_fault & ~adr_xlt_trim_o;
  assign adr_xlt_cause_o   = any_fault ? fault_cause_q : 5'd0;
  assign adr_xlt_tval_o    = any_fault ? fault_tval_q : 64'd0;
  assign adr_xlt_elem_o    = any_fault ? fault_elem_q : {KDY_VSTART_W{1'b0}};
  assign adr_xlt_priv_o    = priv_q;
  assign adr_xlt_sum_o     = sum_q;
  assign adr_xlt_mxr_o     = mxr_q;
  assign adr_xlt_asid_o    = tlb_asid_q;
  assign adr_xlt_xlate_o   = xlate_q;
  assign adr_idle_o        = (state_q == ST_IDLE);

  // Mark the unit-stride walk's lookup cycles
  // The walk looks up in the cycle after its start, a page step or a fill, and in no
  // other. Its start counts even when no element is active, which costs a prefetch
  // that cycle.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_look_q <= 1'b0;
    end else begin
      us_look_q <= (setup_fire & ~elem_q) | us_page_step | us_tlb_fill;
    end
  end

  assign walk_look = us_look_q | el_look;

  // Look up and check prefetch lines in cycles the walk leaves idle
  kdy_adr_pf u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (dsp_pf_flush_i | dsp_sfence_i),
      .en_i         (dsp_pf_en_i),
      .walk_look_i  (walk_look),
      .tlb_asid_i   (tlb_asid_q),
      .pfq_valid_i  (pfu_pfq_valid_i),
      .pfq_va_i     (pfu_pfq_va_i),
      .pfq_priv_i   (pfu_pfq_priv_i),
      .pfq_sum_i    (pfu_pfq_sum_i),
      .pfq_mxr_i    (pfu_pfq_mxr_i),
      .pfq_asid_i   (pfu_pfq_asid_i),
      .pfq_xlate_i  (pfu_pfq_xlate_i),
      .pfq_take_o   (adr_pfq_take_o),
      .tlb_vpn_o    (pf_tlb_vpn),
      .tlb_hit_i    (pf_tlb_hit),
      .tlb_ppn_i    (pf_tlb_ppn),
      .tlb_r_i      (pf_tlb_r),
      .tlb_x_i      (pf_tlb_x),
      .tlb_u_i      (pf_tlb_u),
      .tlb_a_i      (pf_tlb_a),
      .region_size_i(dsp_pf_size_i),
      .region_base_i(dsp_pf_base_i),
      .pf_valid_o   (adr_pf_valid_o),
      .pf_line_o    (adr_pf_line_o),
      .pf_priv_o    (adr_pf_priv_o),
      .pf_ready_i   (axi_pf_ready_i),
      .idle_o       (adr_pf_idle_o)
  );

endmodule
