// AXI write channels

module kdy_axi_wr (
    clk_i,
    rst_ni,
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
    m_axi_bresp_i,
    m_axi_bvalid_i,
    m_axi_bready_i,
    wr_err_valid_o,
    wr_err_addr_o,
    wr_idle_o
);

  // Most shared constants are unused in this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;

  // Store unit bursts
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

  // AXI write address
  output wire [KDY_AXI_ID_W-1:0] m_axi_awid_o;
  output wire [KDY_PA_W-1:0] m_axi_awaddr_o;
  output wire [7:0] m_axi_awlen_o;
  output wire [2:0] m_axi_awsize_o;
  output wire [1:0] m_axi_awburst_o;
  output wire [3:0] m_axi_awcache_o;
  output wire [2:0] m_axi_awprot_o;
  output wire m_axi_awvalid_o;
  input wire m_axi_awready_i;

  // AXI write data
  output wire [KDY_AXI_DATA_W-1:0] m_axi_wdata_o;
  output wire [KDY_AXI_STRB_W-1:0] m_axi_wstrb_o;
  output wire m_axi_wlast_o;
  output wire m_axi_wvalid_o;
  input wire m_axi_wready_i;

  // AXI write response
  input wire [1:0] m_axi_bresp_i;
  input wire m_axi_bvalid_i;
  input wire m_axi_bready_i;

  // Error response towards the bus-error capture
  output wire wr_err_valid_o;
  output wire [KDY_PA_W-1:0] wr_err_addr_o;

  output wire wr_idle_o;

  localparam PTR_W = 3;
  localparam COUNT_W = PTR_W + 1;
  localparam LEN_W = 2;
  localparam [COUNT_W-1:0] WRITES_FULL = KDY_WR_OUTSTANDING;
  localparam AXI_SIZE_16B = 3'b100;
  localparam AXI_BURST_INCR = 2'b01;
  localparam AXI_CACHE_NORMAL = 4'b0011;
  localparam AXI_RESP_SLVERR = 2'b10;
  localparam AXI_RESP_DECERR = 2'b11;

  localparam AW_W = KDY_PA_W + LEN_W + 3;
  localparam W_W = KDY_AXI_DATA_W + KDY_AXI_STRB_W + 1;

  // Outstanding writes
  reg  [ COUNT_W-1:0] write_count_q;
  reg  [ COUNT_W-1:0] aw_lead_q;
  reg  [   PTR_W-1:0] addr_wr_ptr_q;
  reg  [   PTR_W-1:0] addr_rd_ptr_q;
  reg  [KDY_PA_W-1:0] write_addr_q  [0:KDY_WR_OUTSTANDING-1];

  wire [ COUNT_W-1:0] write_count_d;
  wire                aw_accept;
  wire                aw_open;
  wire [    AW_W-1:0] aw_out;
  wire [   LEN_W-1:0] aw_out_len;
  wire                aw_out_load;
  wire                aw_skid_empty;
  wire                w_open;
  wire                w_out_valid;
  wire                w_out_load;
  wire                w_skid_empty;
  wire                w_last_sent;
  wire                b_fire;
  wire                b_error;

  // Accept a burst below the outstanding limit
  assign aw_accept = stu_aw_valid_i & axi_aw_ready_o;
  assign write_count_d = write_count_q + {{(COUNT_W-1){1'b0}}, aw_accept}
                         - {{(COUNT_W-1){1'b0}}, b_fire};
  assign aw_open = write_count_d != WRITES_FULL;

  kdy_axi_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_open_i   (aw_open),
      .in_valid_i  (stu_aw_valid_i),
      .in_ready_o  (axi_aw_ready_o),
      .side_valid_i(1'b0),
      .in_data_i   ({stu_aw_addr_i, stu_aw_len_i, stu_aw_prot_i}),
      .out_gate_i  (1'b1),
      .out_valid_o (m_axi_awvalid_o),
      .out_ready_i (m_axi_awready_i),
      .out_data_o  (aw_out),
      .out_load_o  (aw_out_load),
      .skid_empty_o(aw_skid_empty)
  );

  assign {m_axi_awaddr_o, aw_out_len, m_axi_awprot_o} = aw_out;
  assign m_axi_awid_o = {KDY_AXI_ID_W{1'b0}};
  assign m_axi_awlen_o = {{(8 - LEN_W) {1'b0}}, aw_out_len};
  assign m_axi_awsize_o = AXI_SIZE_16B;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = AXI_CACHE_NORMAL;

  // Show a W beat only with or after the AW of its burst. The store unit's
  // write data is taken ahead of its AW when the W buffer has room, so that W
  // ready does not wait for AW valid. A last beat in the output register no
  // longer counts its burst, so the next burst waits for its own AW.
  assign w_last_sent = w_out_valid & m_axi_wready_i & m_axi_wlast_o;
  assign w_open = aw_out_load | (aw_lead_q > {{(COUNT_W - 1) {1'b0}}, w_out_valid & m_axi_wlast_o});

  kdy_axi_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_open_i   (1'b1),
      .in_valid_i  (stu_w_valid_i),
      .in_ready_o  (axi_w_ready_o),
      .side_valid_i(1'b0),
      .in_data_i   ({stu_w_data_i, stu_w_strb_i, stu_w_last_i}),
      .out_gate_i  (w_open),
      .out_valid_o (w_out_valid),
      .out_ready_i (m_axi_wready_i),
      .out_data_o  ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}),
      .out_load_o  (w_out_load),
      .skid_empty_o(w_skid_empty)
  );

  assign m_axi_wvalid_o = w_out_valid;

  // Complete the oldest write on B
  assign b_fire         = m_axi_bvalid_i & m_axi_bready_i;
  assign b_error        = (m_axi_bresp_i == AXI_RESP_SLVERR) | (m_axi_bresp_i == AXI_RESP_DECERR);
  assign axi_b_done_o   = b_fire;

  assign wr_err_valid_o = b_fire & b_error;
  assign wr_err_addr_o  = write_addr_q[addr_rd_ptr_q];

  // Count bursts and keep their addresses in issue order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= {COUNT_W{1'b0}};
      aw_lead_q     <= {COUNT_W{1'b0}};
      addr_wr_ptr_q <= {PTR_W{1'b0}};
      addr_rd_ptr_q <= {PTR_W{1'b0}};
    end else begin
      write_count_q <= write_count_d;
      aw_lead_q <= aw_lead_q + {{(COUNT_W-1){1'b0}}, aw_out_load}
                   - {{(COUNT_W-1){1'b0}}, w_last_sent};
      if (aw_accept) begin
        addr_wr_ptr_q <= addr_wr_ptr_q + 1'b1;
      end
      if (b_fire) begin
        addr_rd_ptr_q <= addr_rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (aw_accept) begin
      write_addr_q[addr_wr_ptr_q] <= stu_aw_addr_i;
    end
  end

  // A burst in the AW buffer is counted from its acceptance, but write data
  // can wait in the W buffer before its AW is taken.
  assign wr_idle_o = (write_count_q == {COUNT_W{1'b0}}) & ~w_out_valid & w_skid_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, aw_skid_empty, w_out_load};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
