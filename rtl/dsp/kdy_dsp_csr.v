// Vector CSR state

module kdy_dsp_csr #(
    parameter VL_W = 9,
    parameter VSTART_W = 8
) (
    input  wire                clk_i,
    input  wire                rst_ni,
    input  wire                csr_vset_i,
    input  wire                csr_vset_vill_i,
    input  wire [         7:0] csr_vset_vtype_i,
    input  wire [    VL_W-1:0] csr_vset_vl_i,
    input  wire                csr_clear_vstart_i,
    input  wire                csr_access_i,
    input  wire [        11:0] csr_addr_i,
    input  wire [         1:0] csr_op_i,
    input  wire                csr_write_i,
    input  wire [        63:0] csr_operand_i,
    output reg  [        63:0] csr_rdata_o,
    input  wire                csr_xlt_done_i,
    input  wire                csr_xlt_trap_i,
    input  wire                csr_xlt_trim_i,
    input  wire [VSTART_W-1:0] csr_xlt_elem_i,
    input  wire                csr_vxsat_set_i,
    output reg                 csr_vill_o,
    output wire [         1:0] csr_sew_o,
    output wire [         2:0] csr_lmul_o,
    output reg  [    VL_W-1:0] csr_vl_o,
    output reg  [VSTART_W-1:0] csr_vstart_o,
    output reg  [         1:0] csr_vxrm_o,
    output reg                 csr_pf_en_o,
    output reg  [         1:0] csr_pf_dist_o,
    output reg  [         5:0] csr_pf_size_o,
    output reg  [        27:0] csr_pf_base_o,
    output wire                csr_pf_write_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"

  reg [7:0] vtype_q;
  reg vxsat_q;

  // Assemble kdypf from its legal fields
  wire [63:0] pf_value = {24'd0, csr_pf_base_o, 3'd0, csr_pf_size_o, csr_pf_dist_o, csr_pf_en_o};

  assign csr_sew_o  = vtype_q[4:3];
  assign csr_lmul_o = vtype_q[2:0];

  // Read the addressed CSR
  always @* begin
    case (csr_addr_i)
      KDY_CSR_VSTART: csr_rdata_o = {{(64 - VSTART_W) {1'b0}}, csr_vstart_o};
      KDY_CSR_VXSAT:  csr_rdata_o = {63'd0, vxsat_q};
      KDY_CSR_VXRM:   csr_rdata_o = {62'd0, csr_vxrm_o};
      KDY_CSR_VCSR:   csr_rdata_o = {61'd0, csr_vxrm_o, vxsat_q};
      KDY_CSR_VL:     csr_rdata_o = {{(64 - VL_W) {1'b0}}, csr_vl_o};
      KDY_CSR_VTYPE:  csr_rdata_o = {csr_vill_o, 55'd0, vtype_q};
      KDY_CSR_VLENB:  csr_rdata_o = KDY_VLENB;
      KDY_CSR_KDYPF:  csr_rdata_o = pf_value;
      default:        csr_rdata_o = 64'd0;
    endcase
  end

  // Apply CSRRW, CSRRS or CSRRC to the old value. Bits 63:40 of the result are
  // dropped by the kdypf legalization, and no vector CSR is wider than 8 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    case (csr_op_i)
      2'b01:   wdata = csr_operand_i;
      2'b10:   wdata = csr_rdata_o | csr_operand_i;
      default: wdata = csr_rdata_o & ~csr_operand_i;
    endcase
  end

  wire wr_en = csr_access_i && csr_write_i;
  wire wr_vstart = wr_en && (csr_addr_i == KDY_CSR_VSTART);
  wire wr_vxsat = wr_en && (csr_addr_i == KDY_CSR_VXSAT || csr_addr_i == KDY_CSR_VCSR);
  wire wr_vxrm = wr_en && (csr_addr_i == KDY_CSR_VXRM || csr_addr_i == KDY_CSR_VCSR);
  wire wr_vcsr = (csr_addr_i == KDY_CSR_VCSR);
  wire wr_pf = wr_en && (csr_addr_i == KDY_CSR_KDYPF);

  // Clamp the region size and clear the base bits below it
  wire [5:0] wr_size = wdata[KDY_KDYPF_SIZE_HI:KDY_KDYPF_SIZE_LO];
  wire [5:0] pf_size = (wr_size < KDY_KDYPF_SIZE_MIN) ? KDY_KDYPF_SIZE_MIN :
                       (wr_size > KDY_KDYPF_SIZE_MAX) ? KDY_KDYPF_SIZE_MAX : wr_size;
  reg [27:0] pf_base;
  integer bit_index;
  always @* begin
    for (bit_index = 0; bit_index < 28; bit_index = bit_index + 1) begin
      pf_base[bit_index] = wdata[KDY_KDYPF_BASE_LO+bit_index] &&
                           (bit_index + KDY_KDYPF_BASE_LO >= {26'd0, pf_size});
    end
  end

  assign csr_pf_write_o = wr_pf;

  // Update vtype and vl
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_vill_o <= 1'b1;
      vtype_q <= 8'd0;
      csr_vl_o <= {VL_W{1'b0}};
    end else if (csr_vset_i) begin
      csr_vill_o <= csr_vset_vill_i;
      vtype_q <= csr_vset_vtype_i;
      csr_vl_o <= csr_vset_vl_i;
    end else if (csr_xlt_done_i && csr_xlt_trim_i) begin
      csr_vl_o <= {1'b0, csr_xlt_elem_i};
    end
  end

  // Update vstart
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) csr_vstart_o <= {VSTART_W{1'b0}};
    else if (csr_xlt_done_i && csr_xlt_trap_i) csr_vstart_o <= csr_xlt_elem_i;
    else if (wr_vstart) csr_vstart_o <= wdata[VSTART_W-1:0];
    else if (csr_clear_vstart_i) csr_vstart_o <= {VSTART_W{1'b0}};
  end

  // Update vxrm and vxsat. A saturation report in the cycle of a CSR write still sets vxsat,
  // because it comes from an older instruction.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_vxrm_o <= 2'd0;
      vxsat_q <= 1'b0;
    end else begin
      if (wr_vxrm) csr_vxrm_o <= wr_vcsr ? wdata[2:1] : wdata[1:0];
      if (wr_vxsat) vxsat_q <= wdata[0] | csr_vxsat_set_i;
      else if (csr_vxsat_set_i) vxsat_q <= 1'b1;
    end
  end

  // Update kdypf
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_pf_en_o   <= 1'b0;
      csr_pf_dist_o <= 2'd0;
      csr_pf_size_o <= KDY_KDYPF_SIZE_MIN;
      csr_pf_base_o <= 28'd0;
    end else if (wr_pf) begin
      csr_pf_en_o   <= wdata[KDY_KDYPF_EN];
      csr_pf_dist_o <= wdata[KDY_KDYPF_DIST_HI:KDY_KDYPF_DIST_LO];
      csr_pf_size_o <= pf_size;
      csr_pf_base_o <= pf_base;
    end
  end

endmodule
