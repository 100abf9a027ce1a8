// AXI write channels

module kdy_axi_wr (
    clk_i,
    rst_ni,
    active_i,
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
  input wire active_i;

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

  // Outstanding writes
  reg  [       COUNT_W-1:0] write_count_q;
  reg  [       COUNT_W-1:0] w_burst_count_q;
  reg  [         PTR_W-1:0] addr_wr_ptr_q;
  reg  [         PTR_W-1:0] addr_rd_ptr_q;
  reg  [      KDY_PA_W-1:0] write_addr_q    [0:KDY_WR_OUTSTANDING-1];

  // AW register
  reg                       aw_valid_q;
  reg  [      KDY_PA_W-1:0] aw_addr_q;
  reg  [         LEN_W-1:0] aw_len_q;
  reg  [               2:0] aw_prot_q;

  // W register
  reg                       w_valid_q;
  reg  [KDY_AXI_DATA_W-1:0] w_data_q;
  reg  [KDY_AXI_STRB_W-1:0] w_strb_q;
  reg                       w_last_q;

  wire                      aw_accept;
  wire                      aw_sent;
  wire                      w_accept;
  wire                      w_sent;
  wire                      w_allowed;
  wire                      b_fire;
  wire                      b_error;

  // Accept a burst below the outstanding limit
  assign axi_aw_ready_o = active_i & (write_count_q != WRITES_FULL)
                          & (~aw_valid_q | m_axi_awready_i);
  assign aw_accept = stu_aw_valid_i & axi_aw_ready_o;
  assign aw_sent = aw_valid_q & m_axi_awready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_accept) begin
      aw_valid_q <= 1'b1;
    end else if (aw_sent) begin
      aw_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (aw_accept) begin
      aw_addr_q <= stu_aw_addr_i;
      aw_len_q  <= stu_aw_len_i;
      aw_prot_q <= stu_aw_prot_i;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = {KDY_AXI_ID_W{1'b0}};
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = {{(8 - LEN_W) {1'b0}}, aw_len_q};
  assign m_axi_awsize_o  = AXI_SIZE_16B;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = AXI_CACHE_NORMAL;
  assign m_axi_awprot_o  = aw_prot_q;

  // Accept write data only for bursts whose AW has been taken
  assign w_allowed       = (w_burst_count_q != {COUNT_W{1'b0}}) | aw_accept;
  assign axi_w_ready_o   = active_i & w_allowed & (~w_valid_q | m_axi_wready_i);
  assign w_accept        = stu_w_valid_i & axi_w_ready_o;
  assign w_sent          = w_valid_q & m_axi_wready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_accept) begin
      w_valid_q <= 1'b1;
    end else if (w_sent) begin
      w_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (w_accept) begin
      w_data_q <= stu_w_data_i;
      w_strb_q <= stu_w_strb_i;
      w_last_q <= stu_w_last_i;
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

  // Complete the oldest write on B
  assign b_fire         = m_axi_bvalid_i & m_axi_bready_i;
  assign b_error        = (m_axi_bresp_i == AXI_RESP_SLVERR) | (m_axi_bresp_i == AXI_RESP_DECERR);
  assign axi_b_done_o   = b_fire;

  assign wr_err_valid_o = b_fire & b_error;
  assign wr_err_addr_o  = write_addr_q[addr_rd_ptr_q];

  // Count bursts and keep their addresses in issue order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q   <= {COUNT_W{1'b0}};
      w_burst_count_q <= {COUNT_W{1'b0}};
      addr_wr_ptr_q   <= {PTR_W{1'b0}};
      addr_rd_ptr_q   <= {PTR_W{1'b0}};
    end else begin
      write_count_q <= write_count_q + {{(COUNT_W-1){1'b0}}, aw_accept}
                       - {{(COUNT_W-1){1'b0}}, b_fire};
      w_burst_count_q <= w_burst_count_q + {{(COUNT_W-1){1'b0}}, aw_accept}
                         - {{(COUNT_W-1){1'b0}}, w_accept & stu_w_last_i};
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

  assign wr_idle_o = (write_count_q == {COUNT_W{1'b0}}) & ~aw_valid_q & ~w_valid_q
                     & (w_burst_count_q == {COUNT_W{1'b0}});

endmodule
