// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 200;
  localparam int CONTROL_COUNT = 13;

  logic         clk_i;
  logic         rst_ni;

  // Inputs held idle
  logic         dsp_valid_i;
  logic [ 31:0] dsp_insn_i;
  logic [ 63:0] dsp_rs1_i;
  logic [ 63:0] dsp_rs2_i;
  logic [  1:0] dsp_priv_i;
  logic         dsp_xlate_i;
  logic [ 15:0] dsp_asid_i;
  logic         dsp_sum_i;
  logic         dsp_mxr_i;
  logic [  2:0] dsp_frm_i;
  logic         kill_i;
  logic         rsp_ready_i;
  logic         ptw_req_ready_i;
  logic         ptw_rsp_valid_i;
  logic [ 27:0] ptw_rsp_ppn_i;
  logic [  1:0] ptw_rsp_size_i;
  logic         ptw_rsp_r_i;
  logic         ptw_rsp_w_i;
  logic         ptw_rsp_x_i;
  logic         ptw_rsp_u_i;
  logic         ptw_rsp_a_i;
  logic         ptw_rsp_d_i;
  logic         ptw_rsp_pf_i;
  logic         ptw_rsp_af_i;
  logic         qry_valid_i;
  logic [ 39:0] qry_addr_i;
  logic [  1:0] qry_size_i;
  logic         qry_store_i;
  logic         m_axi_awready_i;
  logic         m_axi_wready_i;
  logic [  3:0] m_axi_bid_i;
  logic [  1:0] m_axi_bresp_i;
  logic         m_axi_bvalid_i;
  logic         m_axi_arready_i;
  logic [  3:0] m_axi_rid_i;
  logic [127:0] m_axi_rdata_i;
  logic [  1:0] m_axi_rresp_i;
  logic         m_axi_rlast_i;
  logic         m_axi_rvalid_i;

  // Control outputs under check
  wire          dsp_ready_o;
  wire          rsp_valid_o;
  wire  [  1:0] rsp_kind_o;
  wire          ptw_req_valid_o;
  wire          qry_hit_o;
  wire          idle_o;
  wire          m_axi_awvalid_o;
  wire          m_axi_wvalid_o;
  wire          m_axi_bready_o;
  wire          m_axi_arvalid_o;
  wire          m_axi_rready_o;
  wire          berr_valid_o;

  // Data outputs, not checked
  wire  [ 63:0] rsp_scalar_o;
  wire  [  4:0] rsp_fflags_o;
  wire          rsp_vxsat_o;
  wire  [  4:0] rsp_cause_o;
  wire  [ 63:0] rsp_tval_o;
  wire  [  7:0] rsp_vstart_o;
  wire  [ 26:0] ptw_req_vpn_o;
  wire  [  3:0] m_axi_awid_o;
  wire  [ 39:0] m_axi_awaddr_o;
  wire  [  7:0] m_axi_awlen_o;
  wire  [  2:0] m_axi_awsize_o;
  wire  [  1:0] m_axi_awburst_o;
  wire  [  3:0] m_axi_awcache_o;
  wire  [  2:0] m_axi_awprot_o;
  wire  [127:0] m_axi_wdata_o;
  wire  [ 15:0] m_axi_wstrb_o;
  wire          m_axi_wlast_o;
  wire  [  3:0] m_axi_arid_o;
  wire  [ 39:0] m_axi_araddr_o;
  wire  [  7:0] m_axi_arlen_o;
  wire  [  2:0] m_axi_arsize_o;
  wire  [  1:0] m_axi_arburst_o;
  wire  [  3:0] m_axi_arcache_o;
  wire  [  2:0] m_axi_arprot_o;
  wire  [ 39:0] berr_addr_o;
  wire          berr_write_o;

  kdy_vpu u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dsp_valid_i    (dsp_valid_i),
      .dsp_ready_o    (dsp_ready_o),
      .dsp_insn_i     (dsp_insn_i),
      .dsp_rs1_i      (dsp_rs1_i),
      .dsp_rs2_i      (dsp_rs2_i),
      .dsp_priv_i     (dsp_priv_i),
      .dsp_xlate_i    (dsp_xlate_i),
      .dsp_asid_i     (dsp_asid_i),
      .dsp_sum_i      (dsp_sum_i),
      .dsp_mxr_i      (dsp_mxr_i),
      .dsp_frm_i      (dsp_frm_i),
      .kill_i         (kill_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_kind_o     (rsp_kind_o),
      .rsp_scalar_o   (rsp_scalar_o),
      .rsp_fflags_o   (rsp_fflags_o),
      .rsp_vxsat_o    (rsp_vxsat_o),
      .rsp_cause_o    (rsp_cause_o),
      .rsp_tval_o     (rsp_tval_o),
      .rsp_vstart_o   (rsp_vstart_o),
      .ptw_req_valid_o(ptw_req_valid_o),
      .ptw_req_ready_i(ptw_req_ready_i),
      .ptw_req_vpn_o  (ptw_req_vpn_o),
      .ptw_rsp_valid_i(ptw_rsp_valid_i),
      .ptw_rsp_ppn_i  (ptw_rsp_ppn_i),
      .ptw_rsp_size_i (ptw_rsp_size_i),
      .ptw_rsp_r_i    (ptw_rsp_r_i),
      .ptw_rsp_w_i    (ptw_rsp_w_i),
      .ptw_rsp_x_i    (ptw_rsp_x_i),
      .ptw_rsp_u_i    (ptw_rsp_u_i),
      .ptw_rsp_a_i    (ptw_rsp_a_i),
      .ptw_rsp_d_i    (ptw_rsp_d_i),
      .ptw_rsp_pf_i   (ptw_rsp_pf_i),
      .ptw_rsp_af_i   (ptw_rsp_af_i),
      .qry_valid_i    (qry_valid_i),
      .qry_addr_i     (qry_addr_i),
      .qry_size_i     (qry_size_i),
      .qry_store_i    (qry_store_i),
      .qry_hit_o      (qry_hit_o),
      .idle_o         (idle_o),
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
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .berr_valid_o   (berr_valid_o),
      .berr_addr_o    (berr_addr_o),
      .berr_write_o   (berr_write_o)
  );

  // Pack the control outputs
  wire [CONTROL_COUNT-1:0] control = {
    dsp_ready_o,
    rsp_valid_o,
    rsp_kind_o,
    ptw_req_valid_o,
    qry_hit_o,
    idle_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    m_axi_arvalid_o,
    m_axi_rready_o,
    berr_valid_o
  };

  // Name each bit of the packed word
  function automatic string control_name(int bit_index);
    case (bit_index)
      12: return "dsp_ready_o";
      11: return "rsp_valid_o";
      10: return "rsp_kind_o[1]";
      9: return "rsp_kind_o[0]";
      8: return "ptw_req_valid_o";
      7: return "qry_hit_o";
      6: return "idle_o";
      5: return "m_axi_awvalid_o";
      4: return "m_axi_wvalid_o";
      3: return "m_axi_bready_o";
      2: return "m_axi_arvalid_o";
      1: return "m_axi_rready_o";
      default: return "berr_valid_o";
    endcase
  endfunction

  // Valid and ready bits that reset must hold low
  wire [CONTROL_COUNT-1:0] low_in_reset = 13'b1_1_00_1_0_0_1_1_1_1_1_1;

  int errors = 0;
  int checked = 0;
  int unknown_cycles[CONTROL_COUNT];

  // Count every unknown bit of one cycle and report the first of each bit
  task automatic check_known(input int cycle);
    for (int bit_index = 0; bit_index < CONTROL_COUNT; bit_index++) begin
      if ($isunknown(control[bit_index])) begin
        errors++;
        if (unknown_cycles[bit_index] == 0) begin
          $display("[gate-reset] ERROR cycle %0d after reset: %s is %b", cycle, control_name(
                   bit_index), control[bit_index]);
        end
        unknown_cycles[bit_index]++;
      end
    end
  endtask

  // Clock at 400 MHz
  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  initial begin
    // Hold every input idle and known
    rst_ni          = 1'b0;
    dsp_valid_i     = 1'b0;
    dsp_insn_i      = '0;
    dsp_rs1_i       = '0;
    dsp_rs2_i       = '0;
    dsp_priv_i      = '0;
    dsp_xlate_i     = 1'b0;
    dsp_asid_i      = '0;
    dsp_sum_i       = 1'b0;
    dsp_mxr_i       = 1'b0;
    dsp_frm_i       = '0;
    kill_i          = 1'b0;
    rsp_ready_i     = 1'b0;
    ptw_req_ready_i = 1'b0;
    ptw_rsp_valid_i = 1'b0;
    ptw_rsp_ppn_i   = '0;
    ptw_rsp_size_i  = '0;
    ptw_rsp_r_i     = 1'b0;
    ptw_rsp_w_i     = 1'b0;
    ptw_rsp_x_i     = 1'b0;
    ptw_rsp_u_i     = 1'b0;
    ptw_rsp_a_i     = 1'b0;
    ptw_rsp_d_i     = 1'b0;
    ptw_rsp_pf_i    = 1'b0;
    ptw_rsp_af_i    = 1'b0;
    qry_valid_i     = 1'b0;
    qry_addr_i      = '0;
    qry_size_i      = '0;
    qry_store_i     = 1'b0;
    m_axi_awready_i = 1'b0;
    m_axi_wready_i  = 1'b0;
    m_axi_bid_i     = '0;
    m_axi_bresp_i   = '0;
    m_axi_bvalid_i  = 1'b0;
    m_axi_arready_i = 1'b0;
    m_axi_rid_i     = '0;
    m_axi_rdata_i   = '0;
    m_axi_rresp_i   = '0;
    m_axi_rlast_i   = 1'b0;
    m_axi_rvalid_i  = 1'b0;
    for (int bit_index = 0; bit_index < CONTROL_COUNT; bit_index++) begin
      unknown_cycles[bit_index] = 0;
    end
    $display("[gate-reset] reset low for %0d cycles from unknown state", RESET_CYCLES);

    // Check valid and ready low before each edge of the reset
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk_i);
      for (int bit_index = 0; bit_index < CONTROL_COUNT; bit_index++) begin
        if (low_in_reset[bit_index] && control[bit_index] !== 1'b0) begin
          errors++;
          $display("[gate-reset] ERROR reset cycle %0d: %s is %b, expected 0", cycle, control_name(
                   bit_index), control[bit_index]);
        end
      end
    end

    // Release the reset away from the edge
    rst_ni = 1'b1;
    $display("[gate-reset] reset released, checking %0d control bits for %0d cycles",
             CONTROL_COUNT, CHECK_CYCLES);

    // Check every control bit once per cycle, sampled before each rising edge
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk_i);
      check_known(cycle);
      checked++;
      if (cycle % 50 == 0) $display("[gate-reset] %0d cycles checked, %0d errors", cycle, errors);
    end

    // Check the reset values the interface gives
    if (dsp_ready_o !== 1'b1) begin
      errors++;
      $display("[gate-reset] ERROR dsp_ready_o is %b after reset, expected 1", dsp_ready_o);
    end
    if (idle_o !== 1'b1) begin
      errors++;
      $display("[gate-reset] ERROR idle_o is %b after reset, expected 1", idle_o);
    end

    // Sum up the bits that were ever unknown
    for (int bit_index = 0; bit_index < CONTROL_COUNT; bit_index++) begin
      if (unknown_cycles[bit_index] != 0) begin
        $display("[gate-reset] %s unknown in %0d of %0d cycles", control_name(bit_index),
                 unknown_cycles[bit_index], CHECK_CYCLES);
      end
    end

    if (errors == 0) begin
      $display("[gate-reset] PASS %0d cycles, %0d control bits", checked, CONTROL_COUNT);
    end else begin
      $error("[gate-reset] FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
