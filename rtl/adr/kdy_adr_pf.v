// Address check, prefetch lookup

module kdy_adr_pf (
    clk_i,
    rst_ni,
    flush_i,
    en_i,
    walk_look_i,
    tlb_asid_i,
    pfq_valid_i,
    pfq_va_i,
    pfq_priv_i,
    pfq_sum_i,
    pfq_mxr_i,
    pfq_asid_i,
    pfq_xlate_i,
    pfq_take_o,
    tlb_vpn_o,
    tlb_hit_i,
    tlb_ppn_i,
    tlb_r_i,
    tlb_x_i,
    tlb_u_i,
    tlb_a_i,
    region_size_i,
    region_base_i,
    pf_valid_o,
    pf_line_o,
    pf_priv_o,
    pf_ready_i,
    idle_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire flush_i;
  input wire en_i;
  input wire walk_look_i;
  input wire [KDY_ASID_W-1:0] tlb_asid_i;

  // Queue head
  input wire pfq_valid_i;
  input wire [KDY_PF_VLINE_W-1:0] pfq_va_i;
  input wire [1:0] pfq_priv_i;
  input wire pfq_sum_i;
  input wire pfq_mxr_i;
  input wire [KDY_ASID_W-1:0] pfq_asid_i;
  input wire pfq_xlate_i;
  output wire pfq_take_o;

  // Micro-TLB compare port
  output wire [KDY_VPN_W-1:0] tlb_vpn_o;
  input wire tlb_hit_i;
  input wire [KDY_PPN_W-1:0] tlb_ppn_i;
  input wire tlb_r_i;
  input wire tlb_x_i;
  input wire tlb_u_i;
  input wire tlb_a_i;

  // Region
  input wire [KDY_PF_SIZE_W-1:0] region_size_i;
  input wire [KDY_PF_BASE_W-1:0] region_base_i;

  // Checked line
  output wire pf_valid_o;
  output wire [KDY_LINE_W-1:0] pf_line_o;
  output wire pf_priv_o;
  input wire pf_ready_i;
  output wire idle_o;

  // Lookup stage
  reg                      look_valid_q;
  reg                      look_ok_q;
  reg  [   KDY_LINE_W-1:0] look_line_q;
  reg                      look_priv_q;

  // Check stage
  reg                      out_valid_q;
  reg  [   KDY_LINE_W-1:0] out_line_q;
  reg                      out_priv_q;

  wire                     out_free;
  wire                     look_free;
  wire                     canonical;
  wire                     asid_match;
  wire                     perm_fault;
  wire                     xlate_ok;
  wire                     bare_ok;
  wire                     head_ok;
  wire [   KDY_LINE_W-1:0] head_line;
  wire [KDY_PF_SIZE_W-1:0] region_shift;
  wire [KDY_PF_BASE_W-1:0] region_keep;
  wire                     region_hit;
  wire                     pass;

  // Take the head when the walk leaves the lookup idle and the lookup stage can move on
  assign out_free   = ~out_valid_q | pf_ready_i;
  assign look_free  = ~look_valid_q | out_free;
  assign pfq_take_o = pfq_valid_i & en_i & ~walk_look_i & look_free & ~flush_i;

  // Look up the head's page
  assign tlb_vpn_o  = pfq_va_i[32:6];

  // Check the translation in the cycle of the lookup
  // The ASID is compared now, because an instruction with another ASID empties the
  // micro-TLB and moves its ASID at the next edge.
  assign canonical  = (&pfq_va_i[57:32]) | ~(|pfq_va_i[57:32]);
  assign asid_match = (pfq_asid_i == tlb_asid_i);

  kdy_adr_perm u_perm (
      .store_i(1'b0),
      .priv_i (pfq_priv_i),
      .sum_i  (pfq_sum_i),
      .mxr_i  (pfq_mxr_i),
      .r_i    (tlb_r_i),
      .w_i    (1'b0),
      .x_i    (tlb_x_i),
      .u_i    (tlb_u_i),
      .a_i    (tlb_a_i),
      .d_i    (1'b0),
      .fault_o(perm_fault)
  );

  assign xlate_ok  = canonical & asid_match & tlb_hit_i & ~perm_fault;
  assign bare_ok   = ~(|pfq_va_i[57:34]);
  assign head_ok   = pfq_xlate_i ? xlate_ok : bare_ok;
  assign head_line = pfq_xlate_i ? {tlb_ppn_i, pfq_va_i[5:0]} : pfq_va_i[33:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_ok_q    <= 1'b0;
    end else if (flush_i) begin
      look_valid_q <= 1'b0;
      look_ok_q    <= 1'b0;
    end else if (look_free) begin
      look_valid_q <= pfq_take_o;
      look_ok_q    <= pfq_take_o & head_ok;
    end
  end

  always @(posedge clk_i) begin
    if (pfq_take_o) begin
      look_line_q <= head_line;
      look_priv_q <= (pfq_priv_i != KDY_PRIV_U);
    end
  end

  // Keep the line only inside the region
  assign region_shift = region_size_i - KDY_KDYPF_SIZE_MIN;
  assign region_keep  = {KDY_PF_BASE_W{1'b1}} << region_shift;
  assign region_hit   = ~(|((look_line_q[KDY_LINE_W-1:6] ^ region_base_i) & region_keep));
  assign pass         = look_valid_q & look_ok_q & region_hit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= pass;
    end
  end

  always @(posedge clk_i) begin
    if (out_free & pass) begin
      out_line_q <= look_line_q;
      out_priv_q <= look_priv_q;
    end
  end

  assign pf_valid_o = out_valid_q;
  assign pf_line_o  = out_line_q;
  assign pf_priv_o  = out_priv_q;
  assign idle_o     = ~look_valid_q & ~out_valid_q;

endmodule
