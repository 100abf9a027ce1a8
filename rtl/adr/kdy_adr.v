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
    adr_idle_o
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
  output wire adr_idle_o;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_V0 = 2'd1;
  localparam [1:0] ST_SETUP = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  localparam [2:0] PC_IDLE = 3'd0;
  localparam [2:0] PC_LOOK = 3'd1;
  localparam [2:0] PC_WREQ = 3'd2;
  localparam [2:0] PC_WRSP = 3'd3;
  localparam [2:0] PC_DONE = 3'd4;

  localparam [1:0] FAULT_MISALIGN = 2'd0;
  localparam [1:0] FAULT_PAGE = 2'd1;
  localparam [1:0] FAULT_ACCESS = 2'd2;

  localparam PAGE_HI_W = KDY_VA_W - 12;
  // An access spans at most 256 bytes (eight registers), which is five lines in two pages.
  localparam LINES = 5;
  localparam SPAN = LINES * KDY_LINE_BYTES;

  // Issue fields
  wire                         iss_vm;
  wire    [      KDY_VL_W-1:0] iss_vl;
  wire    [  KDY_VSTART_W-1:0] iss_vstart;
  wire    [              63:0] iss_base;
  wire    [               1:0] iss_eew;
  wire    [               2:0] iss_mode;
  wire                         iss_store;
  wire    [      KDY_VL_W-1:0] iss_mem_evl;
  wire    [               1:0] iss_priv;
  wire                         iss_sum;
  wire                         iss_mxr;
  wire                         iss_xlate;
  wire    [    KDY_ASID_W-1:0] iss_asid;
  wire                         iss_whole;
  wire                         iss_mask;
  wire    [               1:0] iss_shift;
  wire    [              12:0] iss_room;
  wire    [              12:0] iss_page_elem;

  // Instruction state
  reg     [               1:0] state_q;
  reg     [  KDY_IFT_ID_W-1:0] id_q;
  reg                          store_q;
  reg                          first_only_q;
  reg                          masked_q;
  reg     [               1:0] shift_q;
  reg     [  KDY_VSTART_W-1:0] vstart_q;
  reg     [      KDY_VL_W-1:0] evl_q;
  reg     [               1:0] priv_q;
  reg                          sum_q;
  reg                          mxr_q;
  reg                          xlate_q;
  reg     [              11:0] base_lo_q;
  reg     [     PAGE_HI_W-1:0] page_hi_q;
  reg     [               8:0] page_elem_q;
  reg     [    KDY_ASID_W-1:0] tlb_asid_q;
  reg     [               1:0] ok_seen_q;
  reg                          src_upd_q;
  reg                          elem_q;

  // Setup results
  wire                         gen_has_a;
  wire                         gen_has_b;
  wire    [               7:0] gen_first_a;
  wire    [               7:0] gen_first_b;
  wire    [          SPAN-1:0] gen_bytes;
  wire    [         LINES-1:0] gen_line_has;
  reg                          has_b_q;
  reg     [               7:0] first_a_q;
  reg     [               7:0] first_b_q;
  reg     [          SPAN-1:0] bytes_q;

  // Page check
  reg     [               2:0] pc_state_q;
  reg                          page_b_q;
  reg                          ok_a_q;
  reg                          ok_b_q;
  reg     [     KDY_PPN_W-1:0] ppn_a_q;
  reg     [     KDY_PPN_W-1:0] ppn_b_q;
  reg                          fault_q;
  reg                          fault_b_q;
  reg     [               4:0] fault_cause_q;
  reg     [              63:0] fault_tval_q;
  reg     [               7:0] fault_elem_q;

  // Line emission
  reg     [         LINES-1:0] remain_q;
  reg                          emit_done_q;
  reg                          out_valid_q;
  reg     [    KDY_LINE_W-1:0] out_line_q;
  reg     [KDY_LINE_BYTES-1:0] out_be_q;
  reg     [    KDY_DOFF_W-1:0] out_dst_off_q;
  reg                          out_last_q;

  wire                         accept;
  wire                         v0_ready;
  wire                         setup_fire;
  wire                         setup_unit;
  wire                         iss_elem;
  wire                         flush;

  wire    [               7:0] cur_elem;
  wire    [              11:0] cur_offset;
  wire    [              63:0] cur_va;
  wire                         misaligned;
  wire                         non_canonical;
  wire                         above_pa;
  wire                         tlb_hit;
  wire    [     KDY_PPN_W-1:0] tlb_ppn;
  wire                         tlb_r;
  wire                         tlb_w;
  wire                         tlb_x;
  wire                         tlb_u;
  wire                         tlb_a;
  wire                         tlb_d;
  wire                         perm_fault;
  wire                         look_pass;
  wire                         look_fault;
  wire    [               1:0] look_kind;
  wire    [     KDY_PPN_W-1:0] look_ppn;
  wire                         walk_fault;
  wire                         tlb_fill;
  reg     [               4:0] fault_cause;

  reg     [               2:0] line_idx;
  reg     [KDY_LINE_BYTES-1:0] line_be;
  wire    [         LINES-1:0] line_bit;
  wire    [               6:0] line_va;
  wire                         line_in_b;
  wire                         line_ok;
  wire                         page_ok;
  wire                         pass_now;
  wire    [     KDY_PPN_W-1:0] line_ppn;
  wire                         line_blocked;
  wire                         remain_empty;
  wire                         line_final;
  wire                         out_accept;
  wire                         out_free;
  wire                         emit_data;
  wire                         emit_end;
  wire                         emit;
  integer                      scan;

  // Element mode
  wire    [     KDY_VPN_W-1:0] el_look_vpn;
  wire                         el_tlb_fill;
  wire                         el_ptw_req_valid;
  wire                         el_idx_upd_valid;
  wire    [   KDY_EGCNT_W-1:0] el_idx_upd_prog;
  wire                         el_walk_done;
  wire                         el_req_valid;
  wire                         el_req_ready;
  wire    [    KDY_LINE_W-1:0] el_req_line;
  wire    [KDY_LINE_BYTES-1:0] el_req_be;
  wire    [    KDY_DOFF_W-1:0] el_req_dst_off;
  wire    [   KDY_PITCH_W-1:0] el_req_pitch;
  wire                         el_req_rev;
  wire                         el_req_last;
  wire                         el_fault;
  wire    [               4:0] el_fault_cause;
  wire    [              63:0] el_fault_tval;
  wire    [  KDY_VSTART_W-1:0] el_fault_elem;
  wire                         req_ready;
  wire                         req_accept;

  // Decode the issue bus
  assign iss_vm              = dsp_iss_bus_i[KDY_ISS_VM];
  assign iss_vl              = dsp_iss_bus_i[KDY_ISS_VL+:KDY_VL_W];
  assign iss_vstart          = dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
  assign iss_base            = dsp_iss_bus_i[KDY_ISS_SCALAR+:64];
  assign iss_eew             = dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2];
  assign iss_mode            = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  assign iss_store           = dsp_iss_bus_i[KDY_ISS_MEM_ST];
  assign iss_mem_evl         = dsp_iss_bus_i[KDY_ISS_MEM_EVL+:KDY_VL_W];
  assign iss_priv            = dsp_iss_bus_i[KDY_ISS_PRIV+:2];
  assign iss_sum             = dsp_iss_bus_i[KDY_ISS_SUM];
  assign iss_mxr             = dsp_iss_bus_i[KDY_ISS_MXR];
  assign iss_xlate           = dsp_iss_bus_i[KDY_ISS_XLATE];
  assign iss_asid            = dsp_iss_bus_i[KDY_ISS_ASID+:KDY_ASID_W];

  assign iss_whole           = (iss_mode == KDY_MEM_WHOLE);
  assign iss_mask            = (iss_mode == KDY_MEM_MASK);
  assign iss_shift           = iss_mask ? 2'd0 : iss_eew;

  // Find the first element that starts in the next 4 KB page
  assign iss_room            = 13'h1000 - {1'b0, iss_base[11:0]};
  assign iss_page_elem       = (iss_room + ((13'd1 << iss_shift) - 13'd1)) >> iss_shift;

  // Walk strided, indexed and segment accesses one element at a time
  assign iss_elem            = (iss_mode == KDY_MEM_STRIDE) | (iss_mode == KDY_MEM_IDX_UNO) |
                               (iss_mode == KDY_MEM_IDX_ORD) |
                               ((dsp_iss_bus_i[KDY_ISS_MEM_NF+:3] != 3'd0) & ~iss_whole);

  assign accept              = seq_adr_valid_i & (state_q == ST_IDLE);
  assign flush               = dsp_sfence_i | (accept & iss_xlate & (iss_asid != tlb_asid_q));

  // Wait for both v0 element groups
  assign v0_ready            = &(ok_seen_q | adr_chk_ok_i);
  assign setup_fire          = (state_q == ST_SETUP) | ((state_q == ST_V0) & v0_ready);
  assign setup_unit          = setup_fire & ~elem_q;

  assign adr_chk_valid_o     = {2{state_q == ST_V0}} & ~ok_seen_q;
  assign adr_chk_id_o        = {id_q, id_q};
  assign adr_chk_eg_o        = {6'd1, 6'd0};
  assign adr_chk_write_o     = 2'b00;

  assign adr_src_upd_valid_o = {src_upd_q, 1'b0, el_idx_upd_valid, 1'b0};
  assign adr_src_upd_id_o    = id_q;
  assign adr_src_upd_prog_o  = {5'd2, {KDY_EGCNT_W{1'b0}}, el_idx_upd_prog, {KDY_EGCNT_W{1'b0}}};

  // Capture the instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      id_q         <= {KDY_IFT_ID_W{1'b0}};
      store_q      <= 1'b0;
      first_only_q <= 1'b0;
      masked_q     <= 1'b0;
      shift_q      <= 2'd0;
      vstart_q     <= {KDY_VSTART_W{1'b0}};
      evl_q        <= {KDY_VL_W{1'b0}};
      priv_q       <= 2'd0;
      sum_q        <= 1'b0;
      mxr_q        <= 1'b0;
      xlate_q      <= 1'b0;
      page_elem_q  <= 9'd0;
      tlb_asid_q   <= {KDY_ASID_W{1'b0}};
      ok_seen_q    <= 2'b00;
      src_upd_q    <= 1'b0;
      elem_q       <= 1'b0;
    end else begin
      // Element mode reads v0 until its walk ends
      src_upd_q <= masked_q & (setup_unit | (elem_q & el_walk_done));

      if (accept) begin
        id_q         <= seq_iss_id_i;
        store_q      <= iss_store;
        first_only_q <= (iss_mode == KDY_MEM_FF);
        masked_q     <= ~iss_vm & ~iss_whole;
        shift_q      <= iss_shift;
        elem_q       <= iss_elem;
        vstart_q     <= iss_vstart;
        evl_q        <= (iss_whole | iss_mask) ? iss_mem_evl : iss_vl;
        priv_q       <= iss_priv;
        sum_q        <= iss_sum;
        mxr_q        <= iss_mxr;
        xlate_q      <= iss_xlate;
        page_elem_q  <= (|iss_page_elem[12:9]) ? 9'h100 : iss_page_elem[8:0];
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
      .look_vpn_o     (el_look_vpn),
      .tlb_hit_i      (tlb_hit),
      .tlb_ppn_i      (tlb_ppn),
      .perm_fault_i   (perm_fault),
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
      .req_valid_o    (el_req_valid),
      .req_ready_i    (el_req_ready),
      .req_line_o     (el_req_line),
      .req_be_o       (el_req_be),
      .req_dst_off_o  (el_req_dst_off),
      .req_pitch_o    (el_req_pitch),
      .req_rev_o      (el_req_rev),
      .req_last_o     (el_req_last),
      .fault_o        (el_fault),
      .fault_cause_o  (el_fault_cause),
      .fault_tval_o   (el_fault_tval),
      .fault_elem_o   (el_fault_elem)
  );

  kdy_adr_gen u_gen (
      .vstart_i   (vstart_q),
      .evl_i      (evl_q),
      .masked_i   (masked_q),
      .v0_i       (vrf_v0_i),
      .eew_i      (shift_q),
      .offset_i   (base_lo_q[5:0]),
      .page_elem_i(page_elem_q),
      .has_a_o    (gen_has_a),
      .has_b_o    (gen_has_b),
      .first_a_o  (gen_first_a),
      .first_b_o  (gen_first_b),
      .bytes_o    (gen_bytes),
      .line_has_o (gen_line_has)
  );

  // Register the element and byte masks
  always @(posedge clk_i) begin
    if (setup_fire) begin
      first_a_q <= gen_first_a;
      first_b_q <= gen_first_b;
      bytes_q   <= gen_bytes;
    end
  end

  // Check the current page
  assign cur_elem      = page_b_q ? first_b_q : first_a_q;
  assign cur_offset    = base_lo_q + ({4'd0, cur_elem} << shift_q);
  assign cur_va        = {page_hi_q, cur_offset};
  assign misaligned    = |(base_lo_q[2:0] & ~(3'b111 << shift_q));
  // Compare bit 38 as well, because Sv39 requires bits 63 to 39 to equal it.
  assign non_canonical = xlate_q & ~((&page_hi_q[51:26]) | ~(|page_hi_q[51:26]));
  assign above_pa      = ~xlate_q & (|page_hi_q[51:28]);

  kdy_adr_tlb u_tlb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .look_vpn_i (elem_q ? el_look_vpn : page_hi_q[26:0]),
      .look_hit_o (tlb_hit),
      .look_ppn_o (tlb_ppn),
      .look_r_o   (tlb_r),
      .look_w_o   (tlb_w),
      .look_x_o   (tlb_x),
      .look_u_o   (tlb_u),
      .look_a_o   (tlb_a),
      .look_d_o   (tlb_d),
      .fill_i     (tlb_fill),
      .fill_vpn_i (elem_q ? el_look_vpn : page_hi_q[26:0]),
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

  // Classify the lookup in check priority order
  assign look_fault = misaligned | non_canonical | above_pa | (xlate_q & tlb_hit & perm_fault);
  assign look_pass = ~look_fault & (~xlate_q | tlb_hit);
  assign look_kind  = misaligned ? FAULT_MISALIGN
                    : (non_canonical | xlate_q) ? FAULT_PAGE
                    : FAULT_ACCESS;
  assign look_ppn = xlate_q ? tlb_ppn : page_hi_q[KDY_PPN_W-1:0];

  assign walk_fault = ptw_rsp_pf_i | ptw_rsp_af_i;
  assign tlb_fill = ((pc_state_q == PC_WRSP) & ptw_rsp_valid_i & ~walk_fault) | el_tlb_fill;

  // Select the fault cause
  always @* begin
    if (pc_state_q == PC_WRSP) begin
      if (ptw_rsp_pf_i) begin
        fault_cause = store_q ? KDY_CAUSE_ST_PAGE : KDY_CAUSE_LD_PAGE;
      end else begin
        fault_cause = store_q ? KDY_CAUSE_ST_ACCESS : KDY_CAUSE_LD_ACCESS;
      end
    end else begin
      case (look_kind)
        FAULT_MISALIGN: fault_cause = store_q ? KDY_CAUSE_ST_MISALIGN : KDY_CAUSE_LD_MISALIGN;
        FAULT_PAGE:     fault_cause = store_q ? KDY_CAUSE_ST_PAGE : KDY_CAUSE_LD_PAGE;
        default:        fault_cause = store_q ? KDY_CAUSE_ST_ACCESS : KDY_CAUSE_LD_ACCESS;
      endcase
    end
  end

  // Walk on a miss
  assign ptw_req_valid_o = (pc_state_q == PC_WREQ) | el_ptw_req_valid;
  assign ptw_req_vpn_o   = elem_q ? el_look_vpn : page_hi_q[26:0];

  // Step through the pages
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_state_q <= PC_IDLE;
      page_b_q   <= 1'b0;
      has_b_q    <= 1'b0;
      ok_a_q     <= 1'b0;
      ok_b_q     <= 1'b0;
      fault_q    <= 1'b0;
      fault_b_q  <= 1'b0;
      base_lo_q  <= 12'd0;
      page_hi_q  <= {PAGE_HI_W{1'b0}};
    end else begin
      if (accept) begin
        base_lo_q <= iss_base[11:0];
        page_hi_q <= iss_base[63:12];
        page_b_q  <= 1'b0;
        ok_a_q    <= 1'b0;
        ok_b_q    <= 1'b0;
        fault_q   <= 1'b0;
      end

      case (pc_state_q)
        PC_IDLE: begin
          if (setup_unit) begin
            has_b_q <= gen_has_b;
            if (gen_has_a) begin
              pc_state_q <= PC_LOOK;
            end else if (gen_has_b) begin
              pc_state_q <= PC_LOOK;
              page_b_q   <= 1'b1;
              page_hi_q  <= page_hi_q + 1'b1;
            end else begin
              pc_state_q <= PC_DONE;
            end
          end
        end
        PC_LOOK: begin
          if (look_fault) begin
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
                page_b_q  <= 1'b1;
                page_hi_q <= page_hi_q + 1'b1;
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
          if (out_accept & out_last_q) begin
            pc_state_q <= PC_IDLE;
          end
        end
      endcase
    end
  end

  // Record the page frame and the fault
  always @(posedge clk_i) begin
    if ((pc_state_q == PC_LOOK) & look_pass) begin
      if (page_b_q) begin
        ppn_b_q <= look_ppn;
      end else begin
        ppn_a_q <= look_ppn;
      end
    end
    if (((pc_state_q == PC_LOOK) & look_fault) | ((pc_state_q == PC_WRSP) & ptw_rsp_valid_i & walk_fault)) begin
      fault_cause_q <= fault_cause;
      fault_tval_q  <= cur_va;
      fault_elem_q  <= cur_elem;
    end
  end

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

  assign line_bit = {{(LINES - 1) {1'b0}}, 1'b1} << line_idx;
  assign line_va = {1'b0, base_lo_q[11:6]} + {4'd0, line_idx};
  assign line_in_b = line_va[6];
  // Send a line in the cycle its page passes. The pass needs no page select, because
  // lines go out in page order and only the page under check can still be open.
  assign page_ok = line_in_b ? ok_b_q : ok_a_q;
  assign pass_now = (pc_state_q == PC_LOOK) & look_pass;
  assign line_ok = page_ok | pass_now;
  assign line_ppn = ~page_ok ? look_ppn : line_in_b ? ppn_b_q : ppn_a_q;
  assign line_blocked = fault_q & (~fault_b_q | line_in_b);
  assign remain_empty = ~|remain_q;
  assign line_final = ~|(remain_q & ~line_bit);

  // Emit lines and the closing request
  // A fault after some lines were sent still ends with an empty request, because
  // every instruction must see last exactly once.
  assign out_accept = out_valid_q & (store_q ? stu_req_ready_i : ldu_req_ready_i);
  assign out_free = ~out_valid_q | out_accept;
  assign emit_data = (state_q == ST_RUN) & ~emit_done_q & ~remain_empty & line_ok & ~line_blocked;
  assign emit_end   = (state_q == ST_RUN) & ~emit_done_q
                    & (fault_q ? (remain_empty | line_blocked) : (remain_empty & (pc_state_q == PC_DONE)));
  assign emit = out_free & (emit_data | emit_end);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q    <= {LINES{1'b0}};
      emit_done_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (setup_unit) begin
        remain_q    <= gen_line_has;
        emit_done_q <= 1'b0;
      end else if (emit) begin
        remain_q    <= remain_q & ~line_bit;
        emit_done_q <= emit_end | line_final;
      end

      if (emit) begin
        out_valid_q <= 1'b1;
        out_last_q  <= emit_end | line_final;
      end else if (out_accept) begin
        out_valid_q <= 1'b0;
        out_last_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (emit) begin
      if (emit_end) begin
        out_line_q    <= {KDY_LINE_W{1'b0}};
        out_be_q      <= {KDY_LINE_BYTES{1'b0}};
        out_dst_off_q <= {KDY_DOFF_W{1'b0}};
      end else begin
        out_line_q    <= {line_ppn, line_va[5:0]};
        out_be_q      <= line_be;
        out_dst_off_q <= {{(KDY_DOFF_W - 9) {1'b0}}, line_idx, 6'd0} - {{(KDY_DOFF_W - 6) {1'b0}}, base_lo_q[5:0]};
      end
    end
  end

  // Select the request of the active mode
  assign req_ready         = store_q ? stu_req_ready_i : ldu_req_ready_i;
  assign el_req_ready      = elem_q & req_ready;
  assign adr_req_valid_o   = elem_q ? el_req_valid : out_valid_q;
  assign adr_req_store_o   = store_q;
  assign adr_req_id_o      = id_q;
  assign adr_req_line_o    = elem_q ? el_req_line : out_line_q;
  assign adr_req_be_o      = elem_q ? el_req_be : out_be_q;
  assign adr_req_dst_off_o = elem_q ? el_req_dst_off : out_dst_off_q;
  assign adr_req_pitch_o   = elem_q ? el_req_pitch : {KDY_PITCH_W{1'b0}};
  assign adr_req_rev_o     = elem_q & el_req_rev;
  assign adr_req_last_o    = elem_q ? el_req_last : out_last_q;
  assign req_accept        = adr_req_valid_o & req_ready;

  // Report the outcome with the last request
  wire any_fault = elem_q ? el_fault : fault_q;
  wire [7:0] any_elem = elem_q ? el_fault_elem : fault_elem_q;
  assign adr_xlt_done_o    = req_accept & adr_req_last_o;
  assign adr_xlt_id_o      = id_q;
  assign adr_xlt_trim_o    = any_fault & first_only_q & (|any_elem);
  assign adr_xlt_trap_o    = any_fault & ~adr_xlt_trim_o;
  assign adr_xlt_cause_o   = elem_q ? el_fault_cause : fault_q ? fault_cause_q : 5'd0;
  assign adr_xlt_tval_o    = elem_q ? el_fault_tval : fault_q ? fault_tval_q : 64'd0;
  assign adr_xlt_elem_o    = elem_q ? el_fault_elem : fault_q ? fault_elem_q : 8'd0;
  assign adr_idle_o        = (state_q == ST_IDLE);

endmodule
