// Permute pipe integer reduction datapath

module kdy_prm_red (
    clk_i,
    rst_ni,
    op_i,
    sew_i,
    wide_i,
    signed_i,
    init_i,
    init_data_i,
    mask_i,
    mask_active_i,
    step_i,
    step_data_i,
    fold_i,
    mask_valid_o,
    busy_o,
    acc_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_prm.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire [2:0] op_i;
  input wire [1:0] sew_i;
  input wire wide_i;
  input wire signed_i;
  input wire init_i;
  input wire [KDY_DLEN-1:0] init_data_i;
  input wire mask_i;
  input wire [KDY_EG_BYTES-1:0] mask_active_i;
  input wire step_i;
  input wire [KDY_DLEN-1:0] step_data_i;
  input wire fold_i;
  output wire mask_valid_o;
  output wire busy_o;
  output wire [KDY_DLEN-1:0] acc_o;

  localparam BYTES = KDY_EG_BYTES;

  integer j;

  wire [1:0] acc_width = sew_i + {1'b0, wide_i};
  wire [2:0] acc_op = wide_i ? KDY_PRM_RED_SUM : op_i;

  // Neutral element of the operation, byte by byte
  function [BYTES-1:0] top_of_width;
    input [1:0] width;
    reg [3:0] elem_mask;
    integer b;
    begin
      elem_mask = (4'd1 << width) - 4'd1;
      for (b = 0; b < BYTES; b = b + 1) begin
        top_of_width[b] = ((b[3:0] & elem_mask) == elem_mask);
      end
    end
  endfunction

  function [KDY_DLEN-1:0] identity;
    input [2:0] op;
    input [BYTES-1:0] top_bytes;
    reg top;
    integer b;
    begin
      for (b = 0; b < BYTES; b = b + 1) begin
        top = top_bytes[b];
        case (op)
          KDY_PRM_RED_AND, KDY_PRM_RED_MINU: identity[8*b+:8] = 8'hff;
          KDY_PRM_RED_MIN: identity[8*b+:8] = top ? 8'h7f : 8'hff;
          KDY_PRM_RED_MAX: identity[8*b+:8] = top ? 8'h80 : 8'h00;
          default: identity[8*b+:8] = 8'h00;
        endcase
      end
    end
  endfunction

  // Take the element-active mask of each source EG one cycle ahead of its
  // data, which keeps the v0 select and the bound compares off the pair sum
  reg m_valid_q;
  reg [BYTES-1:0] m_active_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else if (mask_i) begin
      m_valid_q <= 1'b1;
    end else if (step_i) begin
      m_valid_q <= 1'b0;
    end
  end

  // Expand the mask to bytes before it is registered
  reg [BYTES-1:0] byte_active;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      byte_active[j] = mask_active_i[j[3:0]>>sew_i];
    end
  end

  always @(posedge clk_i) begin
    if (mask_i) begin
      m_active_q <= byte_active;
    end
  end

  // Hold the operation controls from the scalar load on, which keeps the
  // wide decodes of the shared execute registers off the prepare and
  // accumulate paths
  reg [2:0] acc_op_q;
  reg [1:0] acc_width_q;
  // Mark the top byte of each element, and decode SEW into flags, so that
  // no SEW register fans out across the whole EG in front of the pair adder
  reg [BYTES-1:0] p_top_q;
  reg p_sew8_q;
  reg p_sew16_q;
  reg p_wide_q;
  reg p_signed_q;

  always @(posedge clk_i) begin
    if (init_i) begin
      acc_op_q    <= acc_op;
      acc_width_q <= acc_width;
      p_top_q     <= top_of_width(sew_i);
      p_sew8_q    <= (sew_i == 2'd0);
      p_sew16_q   <= (sew_i == 2'd1);
      p_wide_q    <= wide_i;
      p_signed_q  <= signed_i;
    end
  end

  // Replace inactive elements by the neutral element
  reg [KDY_DLEN-1:0] step_masked;

  always @* begin
    step_masked = identity(acc_op_q, p_top_q);
    for (j = 0; j < BYTES; j = j + 1) begin
      if (m_active_q[j]) step_masked[8*j+:8] = step_data_i[8*j+:8];
    end
  end

  // Extend the even and odd elements into double-width slots
  reg [KDY_DLEN-1:0] even_wide;
  reg [KDY_DLEN-1:0] odd_wide;
  reg [63:0] even_elem;
  reg [63:0] odd_elem;

  always @* begin
    even_wide = {KDY_DLEN{1'b0}};
    odd_wide  = {KDY_DLEN{1'b0}};
    even_elem = 64'd0;
    odd_elem  = 64'd0;
    if (p_sew8_q) begin
      for (j = 0; j < 8; j = j + 1) begin
        even_wide[16*j+:16] = {{8{p_signed_q & step_masked[16*j+7]}}, step_masked[16*j+:8]};
        odd_wide[16*j+:16]  = {{8{p_signed_q & step_masked[16*j+15]}}, step_masked[16*j+8+:8]};
      end
    end else if (p_sew16_q) begin
      for (j = 0; j < 4; j = j + 1) begin
        even_wide[32*j+:32] = {{16{p_signed_q & step_masked[32*j+15]}}, step_masked[32*j+:16]};
        odd_wide[32*j+:32]  = {{16{p_signed_q & step_masked[32*j+31]}}, step_masked[32*j+16+:16]};
      end
    end else begin
      for (j = 0; j < 2; j = j + 1) begin
        even_elem = {{32{p_signed_q & step_masked[64*j+31]}}, step_masked[64*j+:32]};
        odd_elem = {{32{p_signed_q & step_masked[64*j+63]}}, step_masked[64*j+32+:32]};
        even_wide[64*j+:64] = even_elem;
        odd_wide[64*j+:64] = odd_elem;
      end
    end
  end

  wire [KDY_DLEN-1:0] pair_sum;

  kdy_prm_simd u_pair (
      .op_i   (KDY_PRM_RED_SUM),
      .width_i(acc_width_q),
      .a_i    (even_wide),
      .b_i    (odd_wide),
      .res_o  (pair_sum)
  );

  // Accumulate element-wise, then fold the halves together. The B operand is
  // always p_data_q, which takes the prepared EG on a step and otherwise the
  // next accumulator shifted for the coming fold. The fold select thus sits
  // behind the adder, where its data arrives last, and not in front of it.
  reg p_valid_q;
  reg [KDY_DLEN-1:0] p_data_q;
  reg [KDY_DLEN-1:0] acc_q;
  reg [3:0] fold_at_q;
  wire [KDY_DLEN-1:0] acc_next;
  wire [3:0] fold_at_next = init_i ? 4'b0001 : (fold_i ? {fold_at_q[2:0], 1'b0} : fold_at_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
      fold_at_q <= 4'b0001;
    end else begin
      p_valid_q <= step_i;
      fold_at_q <= fold_at_next;
    end
  end

  wire [KDY_DLEN-1:0] fold_data = ({KDY_DLEN{fold_at_next[0]}} & (acc_next >> 64)) |
                                  ({KDY_DLEN{fold_at_next[1]}} & (acc_next >> 32)) |
                                  ({KDY_DLEN{fold_at_next[2]}} & (acc_next >> 16)) |
                                  ({KDY_DLEN{fold_at_next[3]}} & (acc_next >> 8));

  always @(posedge clk_i) begin
    if (step_i) begin
      p_data_q <= p_wide_q ? pair_sum : step_masked;
    end else if (p_valid_q || fold_i) begin
      p_data_q <= fold_data;
    end
  end

  kdy_prm_simd u_acc (
      .op_i   (acc_op_q),
      .width_i(acc_width_q),
      .a_i    (acc_q),
      .b_i    (p_data_q),
      .res_o  (acc_next)
  );

  // Start from the scalar operand in element 0
  reg [KDY_DLEN-1:0] init_acc;
  reg [3:0] width_bytes;

  always @* begin
    width_bytes = 4'd1 << acc_width;
    init_acc = identity(acc_op, top_of_width(acc_width));
    for (j = 0; j < 8; j = j + 1) begin
      if (j[3:0] < width_bytes) init_acc[8*j+:8] = init_data_i[8*j+:8];
    end
  end

  always @(posedge clk_i) begin
    if (init_i) begin
      acc_q <= init_acc;
    end else if (p_valid_q || fold_i) begin
      acc_q <= acc_next;
    end
  end

  assign mask_valid_o = m_valid_q;
  assign busy_o = p_valid_q;
  assign acc_o = acc_q;

endmodule
