// Micro-TLB

module kdy_adr_tlb (
    clk_i,
    rst_ni,
    flush_i,
    look_vpn_i,
    look_hit_o,
    look_ppn_o,
    look_r_o,
    look_w_o,
    look_x_o,
    look_u_o,
    look_a_o,
    look_d_o,
    pf_vpn_i,
    pf_hit_o,
    pf_ppn_o,
    pf_r_o,
    pf_x_o,
    pf_u_o,
    pf_a_o,
    fill_i,
    fill_vpn_i,
    fill_size_i,
    fill_ppn_i,
    fill_perm_i
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire flush_i;
  input wire [KDY_VPN_W-1:0] look_vpn_i;
  output wire look_hit_o;
  output wire [KDY_PPN_W-1:0] look_ppn_o;
  output wire look_r_o;
  output wire look_w_o;
  output wire look_x_o;
  output wire look_u_o;
  output wire look_a_o;
  output wire look_d_o;
  input wire [KDY_VPN_W-1:0] pf_vpn_i;
  output wire pf_hit_o;
  output wire [KDY_PPN_W-1:0] pf_ppn_o;
  output wire pf_r_o;
  output wire pf_x_o;
  output wire pf_u_o;
  output wire pf_a_o;
  input wire fill_i;
  input wire [KDY_VPN_W-1:0] fill_vpn_i;
  input wire [1:0] fill_size_i;
  input wire [KDY_PPN_W-1:0] fill_ppn_i;
  input wire [5:0] fill_perm_i;

  localparam ENTRIES = KDY_UTLB_ENTRIES;
  localparam PTR_W = 4;
  localparam PERM_W = 6;

  reg     [ENTRIES-1:0] valid_q;
  reg     [  PTR_W-1:0] fill_ptr_q;
  reg     [       26:0] vpn_q      [0:ENTRIES-1];
  reg     [        1:0] size_q     [0:ENTRIES-1];
  reg     [       27:0] ppn_q      [0:ENTRIES-1];
  reg     [ PERM_W-1:0] perm_q     [0:ENTRIES-1];

  reg     [ENTRIES-1:0] hits;
  reg     [        1:0] hit_size;
  reg     [       27:0] hit_ppn;
  reg     [ PERM_W-1:0] hit_perm;
  reg     [ENTRIES-1:0] pf_hits;
  reg     [        1:0] pf_size;
  reg     [       27:0] pf_ppn;
  reg     [        3:0] pf_perm;
  integer               entry;

  // Match tags by page size
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      hits[entry] = valid_q[entry]
                  & (look_vpn_i[26:18] == vpn_q[entry][26:18])
                  & ((size_q[entry] != KDY_PAGE_4K && size_q[entry] != KDY_PAGE_2M)
                     | (look_vpn_i[17:9] == vpn_q[entry][17:9]))
                  & ((size_q[entry] != KDY_PAGE_4K) | (look_vpn_i[8:0] == vpn_q[entry][8:0]));
    end
  end

  // Read out the hit entry
  always @* begin
    hit_size = 2'd0;
    hit_ppn  = 28'd0;
    hit_perm = {PERM_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      hit_size = hit_size | ({2{hits[entry]}} & size_q[entry]);
      hit_ppn  = hit_ppn | ({28{hits[entry]}} & ppn_q[entry]);
      hit_perm = hit_perm | ({PERM_W{hits[entry]}} & perm_q[entry]);
    end
  end

  assign look_hit_o = |hits;
  assign look_ppn_o  = (hit_size == KDY_PAGE_4K) ? hit_ppn
                     : (hit_size == KDY_PAGE_2M) ? {hit_ppn[27:9], look_vpn_i[8:0]}
                     : {hit_ppn[27:18], look_vpn_i[17:0]};
  assign {look_r_o, look_w_o, look_x_o, look_u_o, look_a_o, look_d_o} = hit_perm;

  // Match the prefetch line on a compare port of its own
  // The walk's compare keeps its own port, so that no select sits between the
  // page register and its tags.
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      pf_hits[entry] = valid_q[entry]
                     & (pf_vpn_i[26:18] == vpn_q[entry][26:18])
                     & ((size_q[entry] != KDY_PAGE_4K && size_q[entry] != KDY_PAGE_2M)
                        | (pf_vpn_i[17:9] == vpn_q[entry][17:9]))
                     & ((size_q[entry] != KDY_PAGE_4K) | (pf_vpn_i[8:0] == vpn_q[entry][8:0]));
    end
  end

  always @* begin
    pf_size = 2'd0;
    pf_ppn  = 28'd0;
    pf_perm = 4'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      pf_size = pf_size | ({2{pf_hits[entry]}} & size_q[entry]);
      pf_ppn  = pf_ppn | ({28{pf_hits[entry]}} & ppn_q[entry]);
      pf_perm = pf_perm | ({4{pf_hits[entry]}} & {perm_q[entry][5], perm_q[entry][3:1]});
    end
  end

  assign pf_hit_o = |pf_hits;
  assign pf_ppn_o  = (pf_size == KDY_PAGE_4K) ? pf_ppn
                   : (pf_size == KDY_PAGE_2M) ? {pf_ppn[27:9], pf_vpn_i[8:0]}
                   : {pf_ppn[27:18], pf_vpn_i[17:0]};
  assign {pf_r_o, pf_x_o, pf_u_o, pf_a_o} = pf_perm;

  // Track valid entries and the FIFO fill pointer
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= {ENTRIES{1'b0}};
      fill_ptr_q <= {PTR_W{1'b0}};
    end else if (flush_i) begin
      valid_q <= {ENTRIES{1'b0}};
    end else if (fill_i) begin
      valid_q[fill_ptr_q] <= 1'b1;
      fill_ptr_q          <= fill_ptr_q + 1'b1;
    end
  end

  // Write the entry contents
  always @(posedge clk_i) begin
    if (fill_i) begin
      vpn_q[fill_ptr_q]  <= fill_vpn_i;
      size_q[fill_ptr_q] <= fill_size_i;
      ppn_q[fill_ptr_q]  <= fill_ppn_i;
      perm_q[fill_ptr_q] <= fill_perm_i;
    end
  end

endmodule
