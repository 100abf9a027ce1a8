// Keady-VPU top level

module kdy_vpu (
    input  wire          clk_i,
    input  wire          rst_ni,

    // Dispatch
    input  wire          dsp_valid_i,
    output wire          dsp_ready_o,
    input  wire [31:0]   dsp_insn_i,
    input  wire [63:0]   dsp_rs1_i,
    input  wire [63:0]   dsp_rs2_i,
    input  wire [1:0]    dsp_priv_i,
    input  wire          dsp_xlate_i,
    input  wire [15:0]   dsp_asid_i,
    input  wire          dsp_sum_i,
    input  wire          dsp_mxr_i,
    input  wire [2:0]    dsp_frm_i,
    input  wire          kill_i,

    // Response
    output wire          rsp_valid_o,
    input  wire          rsp_ready_i,
    output wire [1:0]    rsp_kind_o,
    output wire [63:0]   rsp_scalar_o,
    output wire [4:0]    rsp_fflags_o,
    output wire          rsp_vxsat_o,
    output wire [4:0]    rsp_cause_o,
    output wire [63:0]   rsp_tval_o,
    output wire [7:0]    rsp_vstart_o,

    // Walker
    output wire          ptw_req_valid_o,
    input  wire          ptw_req_ready_i,
    output wire [26:0]   ptw_req_vpn_o,
    input  wire          ptw_rsp_valid_i,
    input  wire [27:0]   ptw_rsp_ppn_i,
    input  wire [1:0]    ptw_rsp_size_i,
    input  wire          ptw_rsp_r_i,
    input  wire          ptw_rsp_w_i,
    input  wire          ptw_rsp_x_i,
    input  wire          ptw_rsp_u_i,
    input  wire          ptw_rsp_a_i,
    input  wire          ptw_rsp_d_i,
    input  wire          ptw_rsp_pf_i,
    input  wire          ptw_rsp_af_i,

    // Memory query
    input  wire          qry_valid_i,
    input  wire [39:0]   qry_addr_i,
    input  wire [1:0]    qry_size_i,
    input  wire          qry_store_i,
    output wire          qry_hit_o,

    // Idle
    output wire          idle_o,

    // AXI4 master
    output wire [3:0]    m_axi_awid_o,
    output wire [39:0]   m_axi_awaddr_o,
    output wire [7:0]    m_axi_awlen_o,
    output wire [2:0]    m_axi_awsize_o,
    output wire [1:0]    m_axi_awburst_o,
    output wire [3:0]    m_axi_awcache_o,
    output wire [2:0]    m_axi_awprot_o,
    output wire          m_axi_awvalid_o,
    input  wire          m_axi_awready_i,
    output wire [127:0]  m_axi_wdata_o,
    output wire [15:0]   m_axi_wstrb_o,
    output wire          m_axi_wlast_o,
    output wire          m_axi_wvalid_o,
    input  wire          m_axi_wready_i,
    input  wire [3:0]    m_axi_bid_i,
    input  wire [1:0]    m_axi_bresp_i,
    input  wire          m_axi_bvalid_i,
    output wire          m_axi_bready_o,
    output wire [3:0]    m_axi_arid_o,
    output wire [39:0]   m_axi_araddr_o,
    output wire [7:0]    m_axi_arlen_o,
    output wire [2:0]    m_axi_arsize_o,
    output wire [1:0]    m_axi_arburst_o,
    output wire [3:0]    m_axi_arcache_o,
    output wire [2:0]    m_axi_arprot_o,
    output wire          m_axi_aruser_o,
    output wire          m_axi_arvalid_o,
    input  wire          m_axi_arready_i,
    input  wire [3:0]    m_axi_rid_i,
    input  wire [127:0]  m_axi_rdata_i,
    input  wire [1:0]    m_axi_rresp_i,
    input  wire          m_axi_rlast_i,
    input  wire          m_axi_rvalid_i,
    output wire          m_axi_rready_o,

    // Bus error
    output wire          berr_valid_o,
    output wire [39:0]   berr_addr_o,
    output wire          berr_write_o,
    output wire          berr_pf_o
);

`include "kdy_cfg.vh"
`include "kdy_uop.vh"

  // Issue
  wire                              dsp_iss_valid;
  wire [KDY_ISS_W-1:0]              dsp_iss_bus;
  wire [1:0]                        dsp_iss_rsp_kind;
  wire [63:0]                       dsp_iss_rsp_data;
  wire [4:0]                        dsp_iss_rsp_cause;
  wire [KDY_VSTART_W-1:0]           dsp_iss_rsp_vstart;
  wire [KDY_IFT_ID_W-1:0]           seq_iss_id;
  wire                              seq_alu_valid;
  wire                              seq_ldu_valid;
  wire                              seq_stu_valid;
  wire                              seq_adr_valid;

  // Room and status
  wire                              seq_rq_room;
  wire                              seq_ift_room;
  wire                              seq_ift_empty;
  wire                              seq_idle;
  wire                              seq_vxsat_set;
  wire                              alu_room;
  wire                              ldu_room;
  wire                              stu_room;
  wire                              dsp_idle;
  wire                              alu_idle;
  wire                              adr_idle;
  wire                              ldu_idle;
  wire                              stu_idle;
  wire                              axi_idle;
  wire                              dsp_sfence;
  wire                              dsp_pend_ld;
  wire                              dsp_pend_st;

  // Scoreboard check ports
  wire [KDY_SB_PORTS-1:0]                chk_valid;
  wire [KDY_SB_PORTS*KDY_IFT_ID_W-1:0]   chk_id;
  wire [KDY_SB_PORTS*KDY_EG_W-1:0]       chk_eg;
  wire [KDY_SB_PORTS-1:0]                chk_write;
  wire [KDY_SB_PORTS-1:0]                chk_ok;
  wire [4:0]                             alu_chk_valid;
  wire [5*KDY_IFT_ID_W-1:0]              alu_chk_id;
  wire [5*KDY_EG_W-1:0]                  alu_chk_eg;
  wire [4:0]                             alu_chk_write;
  wire                                   ldu_chk_valid;
  wire [KDY_IFT_ID_W-1:0]                ldu_chk_id;
  wire [KDY_EG_W-1:0]                    ldu_chk_eg;
  wire                                   ldu_chk_write;
  wire                                   stu_chk_valid;
  wire [KDY_IFT_ID_W-1:0]                stu_chk_id;
  wire [KDY_EG_W-1:0]                    stu_chk_eg;
  wire                                   stu_chk_write;
  wire [1:0]                             adr_chk_valid;
  wire [2*KDY_IFT_ID_W-1:0]              adr_chk_id;
  wire [2*KDY_EG_W-1:0]                  adr_chk_eg;
  wire [1:0]                             adr_chk_write;

  // Progress and completion
  wire                              alu_dst_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           alu_dst_upd_id;
  wire [KDY_EGCNT_W-1:0]            alu_dst_upd_prog;
  wire                              ldu_dst_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           ldu_dst_upd_id;
  wire [KDY_EGCNT_W-1:0]            ldu_dst_upd_prog;
  wire [KDY_SRCS-1:0]               alu_src_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           alu_src_upd_id;
  wire [KDY_SRCS*KDY_EGCNT_W-1:0]   alu_src_upd_prog;
  wire                              stu_src_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           stu_src_upd_id;
  wire [KDY_EGCNT_W-1:0]            stu_src_upd_prog;
  wire [KDY_SRCS-1:0]               adr_src_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           adr_src_upd_id;
  wire [KDY_SRCS*KDY_EGCNT_W-1:0]   adr_src_upd_prog;
  wire                              alu_done_valid;
  wire [KDY_IFT_ID_W-1:0]           alu_done_id;
  wire                              alu_done_vxsat;
  wire                              ldu_done_valid;
  wire [KDY_IFT_ID_W-1:0]           ldu_done_id;
  wire                              stu_done_valid;
  wire [KDY_IFT_ID_W-1:0]           stu_done_id;

  // Translation outcome
  wire                              adr_xlt_done;
  wire [KDY_IFT_ID_W-1:0]           adr_xlt_id;
  wire                              adr_xlt_trap;
  wire [4:0]                        adr_xlt_cause;
  wire [63:0]                       adr_xlt_tval;
  wire [KDY_VSTART_W-1:0]           adr_xlt_elem;
  wire                              adr_xlt_trim;
  wire [1:0]                        adr_xlt_priv;
  wire                              adr_xlt_sum;
  wire                              adr_xlt_mxr;
  wire [KDY_ASID_W-1:0]             adr_xlt_asid;
  wire                              adr_xlt_xlate;

  // Register file
  wire [KDY_VRF_RD_PORTS-1:0]          vrf_rd_req;
  wire [KDY_VRF_RD_PORTS*KDY_EG_W-1:0] vrf_rd_eg;
  wire [KDY_VRF_RD_PORTS-1:0]          vrf_rd_gnt;
  wire [KDY_VRF_RD_PORTS*KDY_DLEN-1:0] vrf_rd_data;
  wire [KDY_VRF_WR_PORTS-1:0]          vrf_wr_req;
  wire [KDY_VRF_WR_PORTS*KDY_EG_W-1:0] vrf_wr_eg;
  wire [KDY_VRF_WR_PORTS*KDY_DLEN-1:0] vrf_wr_data;
  wire [KDY_VRF_WR_PORTS*KDY_EG_BYTES-1:0] vrf_wr_be;
  wire [KDY_VRF_WR_PORTS-1:0]          vrf_wr_gnt;
  wire [KDY_VLEN-1:0]                  vrf_v0;
  wire [2:0]                           alu_rd_req;
  wire [3*KDY_EG_W-1:0]                alu_rd_eg;
  wire                                 stu_rd_req;
  wire [KDY_EG_W-1:0]                  stu_rd_eg;
  wire                                 alu_wr_req;
  wire [KDY_EG_W-1:0]                  alu_wr_eg;
  wire [KDY_DLEN-1:0]                  alu_wr_data;
  wire [KDY_EG_BYTES-1:0]              alu_wr_be;
  wire                                 ldu_wr_req;
  wire [KDY_EG_W-1:0]                  ldu_wr_eg;
  wire [KDY_DLEN-1:0]                  ldu_wr_data;
  wire [KDY_EG_BYTES-1:0]              ldu_wr_be;

  // Line requests
  wire                              adr_req_valid;
  wire                              adr_req_store;
  wire                              ldu_req_ready;
  wire                              stu_req_ready;
  wire [KDY_IFT_ID_W-1:0]           adr_req_id;
  wire [KDY_LINE_W-1:0]             adr_req_line;
  wire [KDY_LINE_BYTES-1:0]         adr_req_be;
  wire [KDY_DOFF_W-1:0]             adr_req_dst_off;
  wire [KDY_PITCH_W-1:0]            adr_req_pitch;
  wire                              adr_req_rev;
  wire                              adr_req_last;

  // Hazard views
  wire [KDY_STT_DEPTH-1:0]              stu_stt_valid;
  wire [KDY_STT_DEPTH-1:0]              stu_stt_gen;
  wire [KDY_STT_DEPTH*KDY_LINE_W-1:0]   stu_stt_line;
  wire                                  stu_stt_empty;
  wire [KDY_LRQ_DEPTH-1:0]              ldu_lrq_valid;
  wire [KDY_LRQ_DEPTH-1:0]              ldu_lrq_gen;
  wire [KDY_LRQ_DEPTH*KDY_LINE_W-1:0]   ldu_lrq_line;
  wire [KDY_LRQ_DEPTH*KDY_LINE_W-1:0]   ldu_lrq_prev;

  // Load unit to AXI master
  wire                              ldu_ar_valid;
  wire                              axi_ar_ready;
  wire [KDY_PA_W-1:0]               ldu_ar_addr;
  wire [2:0]                        ldu_ar_size;
  wire [1:0]                        ldu_ar_len;
  wire [2:0]                        ldu_ar_prot;
  wire                              axi_rd_valid;
  wire [KDY_AXI_DATA_W-1:0]         axi_rd_data;
  wire                              axi_rd_last;
  wire                              ldu_rd_ready;

  // Store unit to AXI master
  wire                              stu_aw_valid;
  wire                              axi_aw_ready;
  wire [KDY_PA_W-1:0]               stu_aw_addr;
  wire [1:0]                        stu_aw_len;
  wire [2:0]                        stu_aw_prot;
  wire                              stu_w_valid;
  wire                              axi_w_ready;
  wire [KDY_AXI_DATA_W-1:0]         stu_w_data;
  wire [KDY_AXI_STRB_W-1:0]         stu_w_strb;
  wire                              stu_w_last;
  wire                              axi_b_done;

  // FP and permute pipe ports
  wire                              seq_fpu_valid;
  wire                              seq_prm_valid;
  wire                              fpu_room;
  wire                              prm_room;
  wire [4:0]                        fpu_chk_valid;
  wire [5*KDY_IFT_ID_W-1:0]         fpu_chk_id;
  wire [5*KDY_EG_W-1:0]             fpu_chk_eg;
  wire [4:0]                        fpu_chk_write;
  wire [4:0]                        prm_chk_valid;
  wire [5*KDY_IFT_ID_W-1:0]         prm_chk_id;
  wire [5*KDY_EG_W-1:0]             prm_chk_eg;
  wire [4:0]                        prm_chk_write;
  wire [2:0]                        fpu_rd_req;
  wire [3*KDY_EG_W-1:0]             fpu_rd_eg;
  wire [2:0]                        prm_rd_req;
  wire [3*KDY_EG_W-1:0]             prm_rd_eg;
  wire                              fpu_wr_req;
  wire [KDY_EG_W-1:0]               fpu_wr_eg;
  wire [KDY_DLEN-1:0]               fpu_wr_data;
  wire [KDY_EG_BYTES-1:0]           fpu_wr_be;
  wire                              prm_wr_req;
  wire [KDY_EG_W-1:0]               prm_wr_eg;
  wire [KDY_DLEN-1:0]               prm_wr_data;
  wire [KDY_EG_BYTES-1:0]           prm_wr_be;
  wire                              fpu_dst_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           fpu_dst_upd_id;
  wire [KDY_EGCNT_W-1:0]            fpu_dst_upd_prog;
  wire                              prm_dst_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           prm_dst_upd_id;
  wire [KDY_EGCNT_W-1:0]            prm_dst_upd_prog;
  wire [KDY_SRCS-1:0]               fpu_src_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           fpu_src_upd_id;
  wire [KDY_SRCS*KDY_EGCNT_W-1:0]   fpu_src_upd_prog;
  wire [KDY_SRCS-1:0]               prm_src_upd_valid;
  wire [KDY_IFT_ID_W-1:0]           prm_src_upd_id;
  wire [KDY_SRCS*KDY_EGCNT_W-1:0]   prm_src_upd_prog;
  wire                              fpu_done_valid;
  wire [KDY_IFT_ID_W-1:0]           fpu_done_id;
  wire [4:0]                        fpu_done_fflags;
  wire                              prm_done_valid;
  wire [KDY_IFT_ID_W-1:0]           prm_done_id;
  wire [4:0]                        prm_done_fflags;
  wire [63:0]                       prm_done_scalar;
  wire [KDY_IFT_ID_W-1:0]           fpu_age_id;
  wire [KDY_IFT_ID_W-1:0]           prm_age_id;
  wire                              fpu_idle;
  wire                              prm_idle;

  // Index reads of the address check
  wire                              adr_idx_chk_valid;
  wire [KDY_IFT_ID_W-1:0]           adr_idx_chk_id;
  wire [KDY_EG_W-1:0]               adr_idx_chk_eg;
  wire                              adr_idx_chk_write;
  wire                              adr_rd_req;
  wire [KDY_EG_W-1:0]               adr_rd_eg;

  // FP reduction service between the permute pipe and the FP lanes
  wire                              prm_fpu_req_valid;
  wire                              fpu_prm_req_ready;
  wire [1:0]                        prm_fpu_req_op;
  wire                              prm_fpu_req_dbl;
  wire                              prm_fpu_req_half;
  wire [2:0]                        prm_fpu_req_rm;
  wire [63:0]                       prm_fpu_req_a;
  wire [63:0]                       prm_fpu_req_b;
  wire                              fpu_prm_rsp_valid;
  wire [63:0]                       fpu_prm_rsp_data;
  wire [4:0]                        fpu_prm_rsp_flags;

  // FP-lane age answers
  wire                              fpu_age_ok;
  wire                              prm_age_ok;

  // Prefetch CSR
  wire                              dsp_pf_en;
  wire [KDY_PF_DIST_W-1:0]          dsp_pf_dist;
  wire [KDY_PF_SIZE_W-1:0]          dsp_pf_size;
  wire [KDY_PF_BASE_W-1:0]          dsp_pf_base;
  wire                              dsp_pf_flush;

  // Prefetch lines from the queue to the address check
  wire                              pfu_pfq_valid;
  wire [KDY_PF_VLINE_W-1:0]         pfu_pfq_va;
  wire [1:0]                        pfu_pfq_priv;
  wire                              pfu_pfq_sum;
  wire                              pfu_pfq_mxr;
  wire [KDY_ASID_W-1:0]             pfu_pfq_asid;
  wire                              pfu_pfq_xlate;
  wire                              adr_pfq_take;

  // Checked prefetch lines from the address check to the AXI master
  wire                              adr_pf_valid;
  wire [KDY_LINE_W-1:0]             adr_pf_line;
  wire                              adr_pf_priv;
  wire                              axi_pf_ready;
  wire                              pfu_idle;
  wire                              adr_pf_idle;

  // Index reads of the address check
  assign adr_idx_chk_id    = adr_chk_id[KDY_IFT_ID_W-1:0];
  assign adr_idx_chk_write = 1'b0;

  // Pack the check ports in port order
  assign chk_valid = {
    prm_chk_valid, fpu_chk_valid, adr_idx_chk_valid, adr_chk_valid, stu_chk_valid,
    ldu_chk_valid, alu_chk_valid
  };
  assign chk_id = {
    prm_chk_id, fpu_chk_id, adr_idx_chk_id, adr_chk_id, stu_chk_id, ldu_chk_id, alu_chk_id
  };
  assign chk_eg = {
    prm_chk_eg, fpu_chk_eg, adr_idx_chk_eg, adr_chk_eg, stu_chk_eg, ldu_chk_eg, alu_chk_eg
  };
  assign chk_write = {
    prm_chk_write, fpu_chk_write, adr_idx_chk_write, adr_chk_write, stu_chk_write,
    ldu_chk_write, alu_chk_write
  };

  // Pack the register file requesters
  assign vrf_rd_req  = {prm_rd_req, fpu_rd_req, adr_rd_req, stu_rd_req, alu_rd_req};
  assign vrf_rd_eg   = {prm_rd_eg, fpu_rd_eg, adr_rd_eg, stu_rd_eg, alu_rd_eg};
  assign vrf_wr_req  = {prm_wr_req, fpu_wr_req, ldu_wr_req, alu_wr_req};
  assign vrf_wr_eg   = {prm_wr_eg, fpu_wr_eg, ldu_wr_eg, alu_wr_eg};
  assign vrf_wr_data = {prm_wr_data, fpu_wr_data, ldu_wr_data, alu_wr_data};
  assign vrf_wr_be   = {prm_wr_be, fpu_wr_be, ldu_wr_be, alu_wr_be};

  assign idle_o = dsp_idle & seq_idle & alu_idle & fpu_idle & prm_idle & adr_idle & ldu_idle &
                  stu_idle & axi_idle & pfu_idle & adr_pf_idle;

  kdy_dsp u_dsp (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .dsp_valid_i          (dsp_valid_i),
      .dsp_ready_o          (dsp_ready_o),
      .dsp_insn_i           (dsp_insn_i),
      .dsp_rs1_i            (dsp_rs1_i),
      .dsp_rs2_i            (dsp_rs2_i),
      .dsp_priv_i           (dsp_priv_i),
      .dsp_xlate_i          (dsp_xlate_i),
      .dsp_asid_i           (dsp_asid_i),
      .dsp_sum_i            (dsp_sum_i),
      .dsp_mxr_i            (dsp_mxr_i),
      .dsp_frm_i            (dsp_frm_i),
      .kill_i               (kill_i),
      .dsp_iss_valid_o      (dsp_iss_valid),
      .dsp_iss_bus_o        (dsp_iss_bus),
      .dsp_iss_rsp_kind_o   (dsp_iss_rsp_kind),
      .dsp_iss_rsp_data_o   (dsp_iss_rsp_data),
      .dsp_iss_rsp_cause_o  (dsp_iss_rsp_cause),
      .dsp_iss_rsp_vstart_o (dsp_iss_rsp_vstart),
      .seq_rq_room_i        (seq_rq_room),
      .seq_ift_room_i       (seq_ift_room),
      .seq_ift_empty_i      (seq_ift_empty),
      .alu_room_i           (alu_room),
      .ldu_room_i           (ldu_room),
      .stu_room_i           (stu_room),
      .fpu_room_i           (fpu_room),
      .prm_room_i           (prm_room),
      .stu_stt_empty_i      (stu_stt_empty),
      .adr_xlt_done_i       (adr_xlt_done),
      .adr_xlt_trap_i       (adr_xlt_trap),
      .adr_xlt_elem_i       (adr_xlt_elem),
      .adr_xlt_trim_i       (adr_xlt_trim),
      .seq_vxsat_set_i      (seq_vxsat_set),
      .dsp_sfence_o         (dsp_sfence),
      .dsp_pend_ld_o        (dsp_pend_ld),
      .dsp_pend_st_o        (dsp_pend_st),
      .dsp_pf_en_o          (dsp_pf_en),
      .dsp_pf_dist_o        (dsp_pf_dist),
      .dsp_pf_size_o        (dsp_pf_size),
      .dsp_pf_base_o        (dsp_pf_base),
      .dsp_pf_flush_o       (dsp_pf_flush),
      .dsp_idle_o           (dsp_idle)
  );

  kdy_seq u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .dsp_iss_valid_i      (dsp_iss_valid),
      .dsp_iss_bus_i        (dsp_iss_bus),
      .dsp_iss_rsp_kind_i   (dsp_iss_rsp_kind),
      .dsp_iss_rsp_data_i   (dsp_iss_rsp_data),
      .dsp_iss_rsp_cause_i  (dsp_iss_rsp_cause),
      .dsp_iss_rsp_vstart_i (dsp_iss_rsp_vstart),
      .seq_iss_id_o         (seq_iss_id),
      .seq_alu_valid_o      (seq_alu_valid),
      .seq_ldu_valid_o      (seq_ldu_valid),
      .seq_stu_valid_o      (seq_stu_valid),
      .seq_fpu_valid_o      (seq_fpu_valid),
      .seq_prm_valid_o      (seq_prm_valid),
      .seq_adr_valid_o      (seq_adr_valid),
      .seq_rq_room_o        (seq_rq_room),
      .seq_ift_room_o       (seq_ift_room),
      .seq_ift_empty_o      (seq_ift_empty),
      .seq_idle_o           (seq_idle),
      .seq_vxsat_set_o      (seq_vxsat_set),
      .rsp_valid_o          (rsp_valid_o),
      .rsp_ready_i          (rsp_ready_i),
      .rsp_kind_o           (rsp_kind_o),
      .rsp_scalar_o         (rsp_scalar_o),
      .rsp_fflags_o         (rsp_fflags_o),
      .rsp_vxsat_o          (rsp_vxsat_o),
      .rsp_cause_o          (rsp_cause_o),
      .rsp_tval_o           (rsp_tval_o),
      .rsp_vstart_o         (rsp_vstart_o),
      .chk_valid_i          (chk_valid),
      .chk_id_i             (chk_id),
      .chk_eg_i             (chk_eg),
      .chk_write_i          (chk_write),
      .chk_ok_o             (chk_ok),
      .fpu_age_id_i         (fpu_age_id),
      .fpu_age_ok_o         (fpu_age_ok),
      .prm_age_id_i         (prm_age_id),
      .prm_age_ok_o         (prm_age_ok),
      .alu_dst_upd_valid_i  (alu_dst_upd_valid),
      .alu_dst_upd_id_i     (alu_dst_upd_id),
      .alu_dst_upd_prog_i   (alu_dst_upd_prog),
      .ldu_dst_upd_valid_i  (ldu_dst_upd_valid),
      .ldu_dst_upd_id_i     (ldu_dst_upd_id),
      .ldu_dst_upd_prog_i   (ldu_dst_upd_prog),
      .fpu_dst_upd_valid_i  (fpu_dst_upd_valid),
      .fpu_dst_upd_id_i     (fpu_dst_upd_id),
      .fpu_dst_upd_prog_i   (fpu_dst_upd_prog),
      .prm_dst_upd_valid_i  (prm_dst_upd_valid),
      .prm_dst_upd_id_i     (prm_dst_upd_id),
      .prm_dst_upd_prog_i   (prm_dst_upd_prog),
      .alu_src_upd_valid_i  (alu_src_upd_valid),
      .alu_src_upd_id_i     (alu_src_upd_id),
      .alu_src_upd_prog_i   (alu_src_upd_prog),
      .stu_src_upd_valid_i  (stu_src_upd_valid),
      .stu_src_upd_id_i     (stu_src_upd_id),
      .stu_src_upd_prog_i   (stu_src_upd_prog),
      .adr_src_upd_valid_i  (adr_src_upd_valid),
      .adr_src_upd_id_i     (adr_src_upd_id),
      .adr_src_upd_prog_i   (adr_src_upd_prog),
      .fpu_src_upd_valid_i  (fpu_src_upd_valid),
      .fpu_src_upd_id_i     (fpu_src_upd_id),
      .fpu_src_upd_prog_i   (fpu_src_upd_prog),
      .prm_src_upd_valid_i  (prm_src_upd_valid),
      .prm_src_upd_id_i     (prm_src_upd_id),
      .prm_src_upd_prog_i   (prm_src_upd_prog),
      .alu_done_valid_i     (alu_done_valid),
      .alu_done_id_i        (alu_done_id),
      .alu_done_vxsat_i     (alu_done_vxsat),
      .ldu_done_valid_i     (ldu_done_valid),
      .ldu_done_id_i        (ldu_done_id),
      .stu_done_valid_i     (stu_done_valid),
      .stu_done_id_i        (stu_done_id),
      .fpu_done_valid_i     (fpu_done_valid),
      .fpu_done_id_i        (fpu_done_id),
      .fpu_done_fflags_i    (fpu_done_fflags),
      .prm_done_valid_i     (prm_done_valid),
      .prm_done_id_i        (prm_done_id),
      .prm_done_fflags_i    (prm_done_fflags),
      .prm_done_scalar_i    (prm_done_scalar),
      .adr_xlt_done_i       (adr_xlt_done),
      .adr_xlt_id_i         (adr_xlt_id),
      .adr_xlt_trap_i       (adr_xlt_trap),
      .adr_xlt_cause_i      (adr_xlt_cause),
      .adr_xlt_tval_i       (adr_xlt_tval),
      .adr_xlt_elem_i       (adr_xlt_elem),
      .adr_xlt_trim_i       (adr_xlt_trim)
  );

  kdy_vrf u_vrf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vrf_rd_req_i   (vrf_rd_req),
      .vrf_rd_eg_i    (vrf_rd_eg),
      .vrf_rd_gnt_o   (vrf_rd_gnt),
      .vrf_rd_data_o  (vrf_rd_data),
      .vrf_wr_req_i   (vrf_wr_req),
      .vrf_wr_eg_i    (vrf_wr_eg),
      .vrf_wr_data_i  (vrf_wr_data),
      .vrf_wr_be_i    (vrf_wr_be),
      .vrf_wr_gnt_o   (vrf_wr_gnt),
      .vrf_v0_o       (vrf_v0)
  );

  kdy_alu u_alu (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_alu_valid_i     (seq_alu_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (dsp_iss_bus),
      .alu_room_o          (alu_room),
      .alu_chk_valid_o     (alu_chk_valid),
      .alu_chk_id_o        (alu_chk_id),
      .alu_chk_eg_o        (alu_chk_eg),
      .alu_chk_write_o     (alu_chk_write),
      .alu_chk_ok_i        (chk_ok[4:0]),
      .alu_rd_req_o        (alu_rd_req),
      .alu_rd_eg_o         (alu_rd_eg),
      .alu_rd_gnt_i        (vrf_rd_gnt[2:0]),
      .alu_rd_data_i       (vrf_rd_data[3*KDY_DLEN-1:0]),
      .alu_wr_req_o        (alu_wr_req),
      .alu_wr_eg_o         (alu_wr_eg),
      .alu_wr_data_o       (alu_wr_data),
      .alu_wr_be_o         (alu_wr_be),
      .alu_wr_gnt_i        (vrf_wr_gnt[KDY_VRF_WR_ALU]),
      .vrf_v0_i            (vrf_v0),
      .alu_dst_upd_valid_o (alu_dst_upd_valid),
      .alu_dst_upd_id_o    (alu_dst_upd_id),
      .alu_dst_upd_prog_o  (alu_dst_upd_prog),
      .alu_src_upd_valid_o (alu_src_upd_valid),
      .alu_src_upd_id_o    (alu_src_upd_id),
      .alu_src_upd_prog_o  (alu_src_upd_prog),
      .alu_done_valid_o    (alu_done_valid),
      .alu_done_id_o       (alu_done_id),
      .alu_done_vxsat_o    (alu_done_vxsat),
      .alu_idle_o          (alu_idle)
  );

  kdy_fpu u_fpu (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_fpu_valid_i     (seq_fpu_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (dsp_iss_bus),
      .fpu_room_o          (fpu_room),
      .fpu_chk_valid_o     (fpu_chk_valid),
      .fpu_chk_id_o        (fpu_chk_id),
      .fpu_chk_eg_o        (fpu_chk_eg),
      .fpu_chk_write_o     (fpu_chk_write),
      .fpu_chk_ok_i        (chk_ok[KDY_SB_FPU_W:KDY_SB_FPU_A]),
      .fpu_rd_req_o        (fpu_rd_req),
      .fpu_rd_eg_o         (fpu_rd_eg),
      .fpu_rd_gnt_i        (vrf_rd_gnt[KDY_VRF_RD_FPU_C:KDY_VRF_RD_FPU_A]),
      .fpu_rd_data_i       (vrf_rd_data[KDY_VRF_RD_FPU_A*KDY_DLEN+:3*KDY_DLEN]),
      .fpu_wr_req_o        (fpu_wr_req),
      .fpu_wr_eg_o         (fpu_wr_eg),
      .fpu_wr_data_o       (fpu_wr_data),
      .fpu_wr_be_o         (fpu_wr_be),
      .fpu_wr_gnt_i        (vrf_wr_gnt[KDY_VRF_WR_FPU]),
      .vrf_v0_i            (vrf_v0),
      .fpu_dst_upd_valid_o (fpu_dst_upd_valid),
      .fpu_dst_upd_id_o    (fpu_dst_upd_id),
      .fpu_dst_upd_prog_o  (fpu_dst_upd_prog),
      .fpu_src_upd_valid_o (fpu_src_upd_valid),
      .fpu_src_upd_id_o    (fpu_src_upd_id),
      .fpu_src_upd_prog_o  (fpu_src_upd_prog),
      .fpu_done_valid_o    (fpu_done_valid),
      .fpu_done_id_o       (fpu_done_id),
      .fpu_done_fflags_o   (fpu_done_fflags),
      .fpu_idle_o          (fpu_idle),
      .fpu_age_id_o        (fpu_age_id),
      .fpu_age_ok_i        (fpu_age_ok),
      .prm_fpu_req_valid_i (prm_fpu_req_valid),
      .fpu_prm_req_ready_o (fpu_prm_req_ready),
      .prm_fpu_req_op_i    (prm_fpu_req_op),
      .prm_fpu_req_dbl_i   (prm_fpu_req_dbl),
      .prm_fpu_req_half_i  (prm_fpu_req_half),
      .prm_fpu_req_rm_i    (prm_fpu_req_rm),
      .prm_fpu_req_a_i     (prm_fpu_req_a),
      .prm_fpu_req_b_i     (prm_fpu_req_b),
      .fpu_prm_rsp_valid_o (fpu_prm_rsp_valid),
      .fpu_prm_rsp_data_o  (fpu_prm_rsp_data),
      .fpu_prm_rsp_flags_o (fpu_prm_rsp_flags)
  );

  kdy_prm u_prm (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_prm_valid_i     (seq_prm_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (dsp_iss_bus),
      .prm_room_o          (prm_room),
      .prm_chk_valid_o     (prm_chk_valid),
      .prm_chk_id_o        (prm_chk_id),
      .prm_chk_eg_o        (prm_chk_eg),
      .prm_chk_write_o     (prm_chk_write),
      .prm_chk_ok_i        (chk_ok[KDY_SB_PRM_W:KDY_SB_PRM_A]),
      .prm_rd_req_o        (prm_rd_req),
      .prm_rd_eg_o         (prm_rd_eg),
      .prm_rd_gnt_i        (vrf_rd_gnt[KDY_VRF_RD_PRM_C:KDY_VRF_RD_PRM_A]),
      .prm_rd_data_i       (vrf_rd_data[KDY_VRF_RD_PRM_A*KDY_DLEN+:3*KDY_DLEN]),
      .prm_wr_req_o        (prm_wr_req),
      .prm_wr_eg_o         (prm_wr_eg),
      .prm_wr_data_o       (prm_wr_data),
      .prm_wr_be_o         (prm_wr_be),
      .prm_wr_gnt_i        (vrf_wr_gnt[KDY_VRF_WR_PRM]),
      .vrf_v0_i            (vrf_v0),
      .prm_dst_upd_valid_o (prm_dst_upd_valid),
      .prm_dst_upd_id_o    (prm_dst_upd_id),
      .prm_dst_upd_prog_o  (prm_dst_upd_prog),
      .prm_src_upd_valid_o (prm_src_upd_valid),
      .prm_src_upd_id_o    (prm_src_upd_id),
      .prm_src_upd_prog_o  (prm_src_upd_prog),
      .prm_done_valid_o    (prm_done_valid),
      .prm_done_id_o       (prm_done_id),
      .prm_done_fflags_o   (prm_done_fflags),
      .prm_done_scalar_o   (prm_done_scalar),
      .prm_idle_o          (prm_idle),
      .prm_age_id_o        (prm_age_id),
      .prm_age_ok_i        (prm_age_ok),
      .prm_fpu_req_valid_o (prm_fpu_req_valid),
      .fpu_prm_req_ready_i (fpu_prm_req_ready),
      .prm_fpu_req_op_o    (prm_fpu_req_op),
      .prm_fpu_req_dbl_o   (prm_fpu_req_dbl),
      .prm_fpu_req_half_o  (prm_fpu_req_half),
      .prm_fpu_req_rm_o    (prm_fpu_req_rm),
      .prm_fpu_req_a_o     (prm_fpu_req_a),
      .prm_fpu_req_b_o     (prm_fpu_req_b),
      .fpu_prm_rsp_valid_i (fpu_prm_rsp_valid),
      .fpu_prm_rsp_data_i  (fpu_prm_rsp_data),
      .fpu_prm_rsp_flags_i (fpu_prm_rsp_flags)
  );

  kdy_adr u_adr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_adr_valid_i     (seq_adr_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (dsp_iss_bus),
      .dsp_sfence_i        (dsp_sfence),
      .adr_chk_valid_o     (adr_chk_valid),
      .adr_chk_id_o        (adr_chk_id),
      .adr_chk_eg_o        (adr_chk_eg),
      .adr_chk_write_o     (adr_chk_write),
      .adr_chk_ok_i        (chk_ok[8:7]),
      .vrf_v0_i            (vrf_v0),
      .adr_src_upd_valid_o (adr_src_upd_valid),
      .adr_src_upd_id_o    (adr_src_upd_id),
      .adr_src_upd_prog_o  (adr_src_upd_prog),
      .adr_idx_chk_valid_o (adr_idx_chk_valid),
      .adr_idx_chk_eg_o    (adr_idx_chk_eg),
      .adr_idx_chk_ok_i    (chk_ok[KDY_SB_ADR_IDX]),
      .adr_rd_req_o        (adr_rd_req),
      .adr_rd_eg_o         (adr_rd_eg),
      .adr_rd_gnt_i        (vrf_rd_gnt[KDY_VRF_RD_ADR]),
      .adr_rd_data_i       (vrf_rd_data[KDY_VRF_RD_ADR*KDY_DLEN +: KDY_DLEN]),
      .ptw_req_valid_o     (ptw_req_valid_o),
      .ptw_req_ready_i     (ptw_req_ready_i),
      .ptw_req_vpn_o       (ptw_req_vpn_o),
      .ptw_rsp_valid_i     (ptw_rsp_valid_i),
      .ptw_rsp_ppn_i       (ptw_rsp_ppn_i),
      .ptw_rsp_size_i      (ptw_rsp_size_i),
      .ptw_rsp_r_i         (ptw_rsp_r_i),
      .ptw_rsp_w_i         (ptw_rsp_w_i),
      .ptw_rsp_x_i         (ptw_rsp_x_i),
      .ptw_rsp_u_i         (ptw_rsp_u_i),
      .ptw_rsp_a_i         (ptw_rsp_a_i),
      .ptw_rsp_d_i         (ptw_rsp_d_i),
      .ptw_rsp_pf_i        (ptw_rsp_pf_i),
      .ptw_rsp_af_i        (ptw_rsp_af_i),
      .adr_req_valid_o     (adr_req_valid),
      .adr_req_store_o     (adr_req_store),
      .ldu_req_ready_i     (ldu_req_ready),
      .stu_req_ready_i     (stu_req_ready),
      .adr_req_id_o        (adr_req_id),
      .adr_req_line_o      (adr_req_line),
      .adr_req_be_o        (adr_req_be),
      .adr_req_dst_off_o   (adr_req_dst_off),
      .adr_req_pitch_o     (adr_req_pitch),
      .adr_req_rev_o       (adr_req_rev),
      .adr_req_last_o      (adr_req_last),
      .adr_xlt_done_o      (adr_xlt_done),
      .adr_xlt_id_o        (adr_xlt_id),
      .adr_xlt_trap_o      (adr_xlt_trap),
      .adr_xlt_cause_o     (adr_xlt_cause),
      .adr_xlt_tval_o      (adr_xlt_tval),
      .adr_xlt_elem_o      (adr_xlt_elem),
      .adr_xlt_trim_o      (adr_xlt_trim),
      .adr_xlt_priv_o      (adr_xlt_priv),
      .adr_xlt_sum_o       (adr_xlt_sum),
      .adr_xlt_mxr_o       (adr_xlt_mxr),
      .adr_xlt_asid_o      (adr_xlt_asid),
      .adr_xlt_xlate_o     (adr_xlt_xlate),
      .adr_idle_o          (adr_idle),
      .dsp_pf_en_i         (dsp_pf_en),
      .dsp_pf_size_i       (dsp_pf_size),
      .dsp_pf_base_i       (dsp_pf_base),
      .dsp_pf_flush_i      (dsp_pf_flush),
      .pfu_pfq_valid_i     (pfu_pfq_valid),
      .pfu_pfq_va_i        (pfu_pfq_va),
      .pfu_pfq_priv_i      (pfu_pfq_priv),
      .pfu_pfq_sum_i       (pfu_pfq_sum),
      .pfu_pfq_mxr_i       (pfu_pfq_mxr),
      .pfu_pfq_asid_i      (pfu_pfq_asid),
      .pfu_pfq_xlate_i     (pfu_pfq_xlate),
      .adr_pfq_take_o      (adr_pfq_take),
      .adr_pf_valid_o      (adr_pf_valid),
      .adr_pf_line_o       (adr_pf_line),
      .adr_pf_priv_o       (adr_pf_priv),
      .axi_pf_ready_i      (axi_pf_ready),
      .adr_pf_idle_o       (adr_pf_idle)
  );

  kdy_pfu u_pfu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_adr_valid_i (seq_adr_valid),
      .dsp_iss_bus_i   (dsp_iss_bus),
      .adr_xlt_done_i  (adr_xlt_done),
      .adr_xlt_trap_i  (adr_xlt_trap),
      .adr_xlt_trim_i  (adr_xlt_trim),
      .adr_xlt_elem_i  (adr_xlt_elem),
      .adr_xlt_priv_i  (adr_xlt_priv),
      .adr_xlt_sum_i   (adr_xlt_sum),
      .adr_xlt_mxr_i   (adr_xlt_mxr),
      .adr_xlt_asid_i  (adr_xlt_asid),
      .adr_xlt_xlate_i (adr_xlt_xlate),
      .dsp_pf_en_i     (dsp_pf_en),
      .dsp_pf_dist_i   (dsp_pf_dist),
      .dsp_pf_flush_i  (dsp_pf_flush),
      .pfu_pfq_valid_o (pfu_pfq_valid),
      .pfu_pfq_va_o    (pfu_pfq_va),
      .pfu_pfq_priv_o  (pfu_pfq_priv),
      .pfu_pfq_sum_o   (pfu_pfq_sum),
      .pfu_pfq_mxr_o   (pfu_pfq_mxr),
      .pfu_pfq_asid_o  (pfu_pfq_asid),
      .pfu_pfq_xlate_o (pfu_pfq_xlate),
      .adr_pfq_take_i  (adr_pfq_take),
      .pfu_idle_o      (pfu_idle)
  );

  kdy_ldu u_ldu (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_ldu_valid_i     (seq_ldu_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (dsp_iss_bus),
      .ldu_room_o          (ldu_room),
      .adr_req_valid_i     (adr_req_valid),
      .adr_req_store_i     (adr_req_store),
      .ldu_req_ready_o     (ldu_req_ready),
      .adr_req_id_i        (adr_req_id),
      .adr_req_line_i      (adr_req_line),
      .adr_req_be_i        (adr_req_be),
      .adr_req_dst_off_i   (adr_req_dst_off),
      .adr_req_pitch_i     (adr_req_pitch),
      .adr_req_rev_i       (adr_req_rev),
      .adr_req_last_i      (adr_req_last),
      .stu_stt_valid_i     (stu_stt_valid),
      .stu_stt_gen_i       (stu_stt_gen),
      .stu_stt_line_i      (stu_stt_line),
      .ldu_lrq_valid_o     (ldu_lrq_valid),
      .ldu_lrq_gen_o       (ldu_lrq_gen),
      .ldu_lrq_line_o      (ldu_lrq_line),
      .ldu_lrq_prev_o      (ldu_lrq_prev),
      .ldu_ar_valid_o      (ldu_ar_valid),
      .axi_ar_ready_i      (axi_ar_ready),
      .ldu_ar_addr_o       (ldu_ar_addr),
      .ldu_ar_size_o       (ldu_ar_size),
      .ldu_ar_len_o        (ldu_ar_len),
      .ldu_ar_prot_o       (ldu_ar_prot),
      .axi_rd_valid_i      (axi_rd_valid),
      .axi_rd_data_i       (axi_rd_data),
      .axi_rd_last_i       (axi_rd_last),
      .ldu_rd_ready_o      (ldu_rd_ready),
      .ldu_chk_valid_o     (ldu_chk_valid),
      .ldu_chk_id_o        (ldu_chk_id),
      .ldu_chk_eg_o        (ldu_chk_eg),
      .ldu_chk_write_o     (ldu_chk_write),
      .ldu_chk_ok_i        (chk_ok[KDY_SB_LDU_W]),
      .ldu_wr_req_o        (ldu_wr_req),
      .ldu_wr_eg_o         (ldu_wr_eg),
      .ldu_wr_data_o       (ldu_wr_data),
      .ldu_wr_be_o         (ldu_wr_be),
      .ldu_wr_gnt_i        (vrf_wr_gnt[KDY_VRF_WR_LDU]),
      .ldu_dst_upd_valid_o (ldu_dst_upd_valid),
      .ldu_dst_upd_id_o    (ldu_dst_upd_id),
      .ldu_dst_upd_prog_o  (ldu_dst_upd_prog),
      .ldu_done_valid_o    (ldu_done_valid),
      .ldu_done_id_o       (ldu_done_id),
      .ldu_idle_o          (ldu_idle)
  );

  kdy_stu u_stu (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_stu_valid_i     (seq_stu_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (dsp_iss_bus),
      .stu_room_o          (stu_room),
      .adr_req_valid_i     (adr_req_valid),
      .adr_req_store_i     (adr_req_store),
      .stu_req_ready_o     (stu_req_ready),
      .adr_req_id_i        (adr_req_id),
      .adr_req_line_i      (adr_req_line),
      .adr_req_be_i        (adr_req_be),
      .adr_req_dst_off_i   (adr_req_dst_off),
      .adr_req_pitch_i     (adr_req_pitch),
      .adr_req_rev_i       (adr_req_rev),
      .adr_req_last_i      (adr_req_last),
      .ldu_lrq_valid_i     (ldu_lrq_valid),
      .ldu_lrq_gen_i       (ldu_lrq_gen),
      .ldu_lrq_line_i      (ldu_lrq_line),
      .ldu_lrq_prev_i      (ldu_lrq_prev),
      .stu_stt_valid_o     (stu_stt_valid),
      .stu_stt_gen_o       (stu_stt_gen),
      .stu_stt_line_o      (stu_stt_line),
      .stu_stt_empty_o     (stu_stt_empty),
      .stu_chk_valid_o     (stu_chk_valid),
      .stu_chk_id_o        (stu_chk_id),
      .stu_chk_eg_o        (stu_chk_eg),
      .stu_chk_write_o     (stu_chk_write),
      .stu_chk_ok_i        (chk_ok[KDY_SB_STU_R]),
      .stu_rd_req_o        (stu_rd_req),
      .stu_rd_eg_o         (stu_rd_eg),
      .stu_rd_gnt_i        (vrf_rd_gnt[KDY_VRF_RD_STU]),
      .stu_rd_data_i       (vrf_rd_data[KDY_VRF_RD_STU*KDY_DLEN +: KDY_DLEN]),
      .stu_src_upd_valid_o (stu_src_upd_valid),
      .stu_src_upd_id_o    (stu_src_upd_id),
      .stu_src_upd_prog_o  (stu_src_upd_prog),
      .stu_done_valid_o    (stu_done_valid),
      .stu_done_id_o       (stu_done_id),
      .stu_aw_valid_o      (stu_aw_valid),
      .axi_aw_ready_i      (axi_aw_ready),
      .stu_aw_addr_o       (stu_aw_addr),
      .stu_aw_len_o        (stu_aw_len),
      .stu_aw_prot_o       (stu_aw_prot),
      .stu_w_valid_o       (stu_w_valid),
      .axi_w_ready_i       (axi_w_ready),
      .stu_w_data_o        (stu_w_data),
      .stu_w_strb_o        (stu_w_strb),
      .stu_w_last_o        (stu_w_last),
      .axi_b_done_i        (axi_b_done),
      .qry_valid_i         (qry_valid_i),
      .qry_addr_i          (qry_addr_i),
      .qry_size_i          (qry_size_i),
      .qry_store_i         (qry_store_i),
      .qry_hit_o           (qry_hit_o),
      .dsp_pend_ld_i       (dsp_pend_ld),
      .dsp_pend_st_i       (dsp_pend_st),
      .stu_idle_o          (stu_idle)
  );

  kdy_axi u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ldu_ar_valid_i   (ldu_ar_valid),
      .axi_ar_ready_o   (axi_ar_ready),
      .ldu_ar_addr_i    (ldu_ar_addr),
      .ldu_ar_size_i    (ldu_ar_size),
      .ldu_ar_len_i     (ldu_ar_len),
      .ldu_ar_prot_i    (ldu_ar_prot),
      .axi_rd_valid_o   (axi_rd_valid),
      .axi_rd_data_o    (axi_rd_data),
      .axi_rd_last_o    (axi_rd_last),
      .ldu_rd_ready_i   (ldu_rd_ready),
      .adr_pf_valid_i   (adr_pf_valid),
      .adr_pf_line_i    (adr_pf_line),
      .adr_pf_priv_i    (adr_pf_priv),
      .axi_pf_ready_o   (axi_pf_ready),
      .dsp_pf_en_i      (dsp_pf_en),
      .dsp_pf_flush_i   (dsp_pf_flush),
      .stu_aw_valid_i   (stu_aw_valid),
      .axi_aw_ready_o   (axi_aw_ready),
      .stu_aw_addr_i    (stu_aw_addr),
      .stu_aw_len_i     (stu_aw_len),
      .stu_aw_prot_i    (stu_aw_prot),
      .stu_w_valid_i    (stu_w_valid),
      .axi_w_ready_o    (axi_w_ready),
      .stu_w_data_i     (stu_w_data),
      .stu_w_strb_i     (stu_w_strb),
      .stu_w_last_i     (stu_w_last),
      .axi_b_done_o     (axi_b_done),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_aruser_o   (m_axi_aruser_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .berr_valid_o     (berr_valid_o),
      .berr_addr_o      (berr_addr_o),
      .berr_write_o     (berr_write_o),
      .berr_pf_o        (berr_pf_o),
      .axi_idle_o       (axi_idle)
  );

endmodule
