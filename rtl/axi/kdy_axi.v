// AXI master

module kdy_axi (
    clk_i,
    rst_ni,
    ldu_ar_valid_i,
    axi_ar_ready_o,
    ldu_ar_addr_i,
    ldu_ar_size_i,
    ldu_ar_len_i,
    ldu_ar_prot_i,
    axi_rd_valid_o,
    axi_rd_data_o,
    axi_rd_last_o,
    ldu_rd_ready_i,
    adr_pf_valid_i,
    adr_pf_line_i,
    adr_pf_priv_i,
    axi_pf_ready_o,
    dsp_pf_en_i,
    dsp_pf_flush_i,
    stu_aw_valid_i,
    axi_aw_ready_o,
    stu_aw_addr_i,
    stu_aw_len_i,
    stu_aw_prot_i,
    stu_w_valid_i,
    axi_w_ready_o,
    stu_w_data_i,
    stu_w_strb_i,
    stu_w_last_i,
    axi_b_done_o,
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awcache_o,
    m_axi_awprot_o,
    m_axi_awvalid_o,
    m_axi_awready_i,
    m_axi_wdata_o,
    m_axi_wstrb_o,
    m_axi_wlast_o,
    m_axi_wvalid_o,
    m_axi_wready_i,
    m_axi_bid_i,
    m_axi_bresp_i,
    m_axi_bvalid_i,
    m_axi_bready_o,
    m_axi_arid_o,
    m_axi_araddr_o,
    m_axi_arlen_o,
    m_axi_arsize_o,
    m_axi_arburst_o,
    m_axi_arcache_o,
    m_axi_arprot_o,
    m_axi_aruser_o,
    m_axi_arvalid_o,
    m_axi_arready_i,
    m_axi_rid_i,
    m_axi_rdata_i,
    m_axi_rresp_i,
    m_axi_rlast_i,
    m_axi_rvalid_i,
    m_axi_rready_o,
    berr_valid_o,
    berr_addr_o,
    berr_write_o,
    berr_pf_o,
    axi_idle_o
);

  // Most shared constants are unused in this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;

  // Load unit
  input wire ldu_ar_valid_i;
  output wire axi_ar_ready_o;
  input wire [KDY_PA_W-1:0] ldu_ar_addr_i;
  input wire [2:0] ldu_ar_size_i;
  input wire [1:0] ldu_ar_len_i;
  input wire [2:0] ldu_ar_prot_i;
  output wire axi_rd_valid_o;
  output wire [KDY_AXI_DATA_W-1:0] axi_rd_data_o;
  output wire axi_rd_last_o;
  input wire ldu_rd_ready_i;

  // Prefetch lines from the address check, and the prefetch CSR
  input wire adr_pf_valid_i;
  input wire [KDY_LINE_W-1:0] adr_pf_line_i;
  input wire adr_pf_priv_i;
  output wire axi_pf_ready_o;
  input wire dsp_pf_en_i;
  input wire dsp_pf_flush_i;

  // Store unit
  input wire stu_aw_valid_i;
  output wire axi_aw_ready_o;
  input wire [KDY_PA_W-1:0] stu_aw_addr_i;
  input wire [1:0] stu_aw_len_i;
  input wire [2:0] stu_aw_prot_i;
  input wire stu_w_valid_i;
  output wire axi_w_ready_o;
  input wire [KDY_AXI_DATA_W-1:0] stu_w_data_i;
  input wire [KDY_AXI_STRB_W-1:0] stu_w_strb_i;
  input wire stu_w_last_i;
  output wire axi_b_done_o;

  // AXI4 master
  output wire [KDY_AXI_ID_W-1:0] m_axi_awid_o;
  output wire [KDY_PA_W-1:0] m_axi_awaddr_o;
  output wire [7:0] m_axi_awlen_o;
  output wire [2:0] m_axi_awsize_o;
  output wire [1:0] m_axi_awburst_o;
  output wire [3:0] m_axi_awcache_o;
  output wire [2:0] m_axi_awprot_o;
  output wire m_axi_awvalid_o;
  input wire m_axi_awready_i;
  output wire [KDY_AXI_DATA_W-1:0] m_axi_wdata_o;
  output wire [KDY_AXI_STRB_W-1:0] m_axi_wstrb_o;
  output wire m_axi_wlast_o;
  output wire m_axi_wvalid_o;
  input wire m_axi_wready_i;
  input wire [KDY_AXI_ID_W-1:0] m_axi_bid_i;
  input wire [1:0] m_axi_bresp_i;
  input wire m_axi_bvalid_i;
  output wire m_axi_bready_o;
  output wire [KDY_AXI_ID_W-1:0] m_axi_arid_o;
  output wire [KDY_PA_W-1:0] m_axi_araddr_o;
  output wire [7:0] m_axi_arlen_o;
  output wire [2:0] m_axi_arsize_o;
  output wire [1:0] m_axi_arburst_o;
  output wire [3:0] m_axi_arcache_o;
  output wire [2:0] m_axi_arprot_o;
  output wire m_axi_aruser_o;
  output wire m_axi_arvalid_o;
  input wire m_axi_arready_i;
  input wire [KDY_AXI_ID_W-1:0] m_axi_rid_i;
  input wire [KDY_AXI_DATA_W-1:0] m_axi_rdata_i;
  input wire [1:0] m_axi_rresp_i;
  input wire m_axi_rlast_i;
  input wire m_axi_rvalid_i;
  output wire m_axi_rready_o;

  // Bus error
  output wire berr_valid_o;
  output wire [KDY_PA_W-1:0] berr_addr_o;
  output wire berr_write_o;
  output wire berr_pf_o;

  output wire axi_idle_o;

  localparam AR_W = 1 + KDY_AXI_ID_W + KDY_PA_W + 2 + 3 + 3;
  localparam AXI_BURST_INCR = 2'b01;
  localparam AXI_CACHE_NORMAL = 4'b0011;
  localparam [2:0] AXI_SIZE_BEAT = 3'b100;
  localparam LINE_OFF_W = KDY_PA_W - KDY_LINE_W;

  wire [KDY_AXI_ID_W-1:0] rob_ar_id;
  wire                    rob_ar_open;
  wire [        AR_W-1:0] ar_out;
  wire [             1:0] ar_out_len;
  wire                    ar_out_load;
  wire                    ar_skid_empty;
  wire                    rob_err_valid;
  wire [    KDY_PA_W-1:0] rob_err_addr;
  wire                    rob_err_pf;
  wire                    rob_pf_room;
  wire                    rob_pf_pop;
  wire                    pf_valid;
  wire [  KDY_LINE_W-1:0] pf_line;
  wire                    pf_priv;
  wire [  KDY_LINE_W-1:0] pf_err_line;
  wire                    pf_issue;
  wire [        AR_W-1:0] ar_demand;
  wire [        AR_W-1:0] ar_prefetch;
  wire [    KDY_PA_W-1:0] read_err_addr;
  wire                    wr_err_valid;
  wire [    KDY_PA_W-1:0] wr_err_addr;
  wire                    rob_idle;
  wire                    wr_idle;
  wire                    berr_idle;

  // Send a held prefetch only into an empty AR buffer in a cycle without a
  // burst, so that a prefetch never waits behind the ready and a flush
  // finds every prefetch that AR has not taken.
  assign pf_issue = pf_valid & dsp_pf_en_i & ~dsp_pf_flush_i & ~ldu_ar_valid_i & rob_pf_room &
                    ~m_axi_arvalid_o & ar_skid_empty;

  // Form both requests
  assign ar_demand = {1'b0, rob_ar_id, ldu_ar_addr_i, ldu_ar_len_i, ldu_ar_size_i, ldu_ar_prot_i};
  assign ar_prefetch = {
    1'b1, KDY_PF_READ_ID, pf_line, {LINE_OFF_W{1'b0}}, 2'd0, AXI_SIZE_BEAT, {2'b01, pf_priv}
  };

  // Pass each burst to AR through the skid buffer, with its slot as ID
  kdy_axi_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_open_i   (rob_ar_open),
      .in_valid_i  (ldu_ar_valid_i),
      .in_ready_o  (axi_ar_ready_o),
      .in_data_i   (ldu_ar_valid_i ? ar_demand : ar_prefetch),
      .side_valid_i(pf_issue),
      .out_gate_i  (1'b1),
      .out_valid_o (m_axi_arvalid_o),
      .out_ready_i (m_axi_arready_i),
      .out_data_o  (ar_out),
      .out_load_o  (ar_out_load),
      .skid_empty_o(ar_skid_empty)
  );

  assign {m_axi_aruser_o, m_axi_arid_o, m_axi_araddr_o, ar_out_len, m_axi_arsize_o, m_axi_arprot_o} =
      ar_out;
  assign m_axi_arlen_o = {6'd0, ar_out_len};
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arcache_o = AXI_CACHE_NORMAL;

  kdy_axi_rob u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ldu_ar_valid_i (ldu_ar_valid_i),
      .ar_ready_i     (axi_ar_ready_o),
      .ldu_ar_addr_i  (ldu_ar_addr_i),
      .ldu_ar_len_i   (ldu_ar_len_i),
      .rob_ar_id_o    (rob_ar_id),
      .rob_ar_open_o  (rob_ar_open),
      .pf_issue_i     (pf_issue),
      .rob_pf_room_o  (rob_pf_room),
      .rob_pf_pop_o   (rob_pf_pop),
      .axi_rd_valid_o (axi_rd_valid_o),
      .axi_rd_data_o  (axi_rd_data_o),
      .axi_rd_last_o  (axi_rd_last_o),
      .ldu_rd_ready_i (ldu_rd_ready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_i (m_axi_rready_o),
      .rob_err_valid_o(rob_err_valid),
      .rob_err_addr_o (rob_err_addr),
      .rob_err_pf_o   (rob_err_pf),
      .rob_idle_o     (rob_idle)
  );

  kdy_axi_pf u_pf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .adr_pf_valid_i(adr_pf_valid_i),
      .adr_pf_line_i (adr_pf_line_i),
      .adr_pf_priv_i (adr_pf_priv_i),
      .axi_pf_ready_o(axi_pf_ready_o),
      .dsp_pf_flush_i(dsp_pf_flush_i),
      .pf_issue_i    (pf_issue),
      .rob_pf_pop_i  (rob_pf_pop),
      .pf_valid_o    (pf_valid),
      .pf_line_o     (pf_line),
      .pf_priv_o     (pf_priv),
      .pf_err_line_o (pf_err_line)
  );

  // Report a prefetch error with its line address
  assign read_err_addr = rob_err_pf ? {pf_err_line, {LINE_OFF_W{1'b0}}} : rob_err_addr;

  kdy_axi_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stu_aw_valid_i (stu_aw_valid_i),
      .axi_aw_ready_o (axi_aw_ready_o),
      .stu_aw_addr_i  (stu_aw_addr_i),
      .stu_aw_len_i   (stu_aw_len_i),
      .stu_aw_prot_i  (stu_aw_prot_i),
      .stu_w_valid_i  (stu_w_valid_i),
      .axi_w_ready_o  (axi_w_ready_o),
      .stu_w_data_i   (stu_w_data_i),
      .stu_w_strb_i   (stu_w_strb_i),
      .stu_w_last_i   (stu_w_last_i),
      .axi_b_done_o   (axi_b_done_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_i (m_axi_bready_o),
      .wr_err_valid_o (wr_err_valid),
      .wr_err_addr_o  (wr_err_addr),
      .wr_idle_o      (wr_idle)
  );

  kdy_axi_berr u_berr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rob_err_valid_i(rob_err_valid),
      .rob_err_addr_i (read_err_addr),
      .rob_err_pf_i   (rob_err_pf),
      .wr_err_valid_i (wr_err_valid),
      .wr_err_addr_i  (wr_err_addr),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_bready_o (m_axi_bready_o),
      .berr_valid_o   (berr_valid_o),
      .berr_addr_o    (berr_addr_o),
      .berr_write_o   (berr_write_o),
      .berr_pf_o      (berr_pf_o),
      .berr_idle_o    (berr_idle)
  );

  // The B ID is not checked because every write uses ID 0. A burst in the AR
  // buffer already holds its slot and a prefetch there is already counted, so
  // idle needs no state of the buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, m_axi_bid_i, ar_out_load};
  /* verilator lint_on UNUSEDSIGNAL */

  assign axi_idle_o = rob_idle & wr_idle & berr_idle & ~pf_valid;

endmodule
