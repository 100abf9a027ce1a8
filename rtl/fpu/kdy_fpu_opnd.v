// FP pipe operand selection

module kdy_fpu_opnd (
    opnd_a_head_i,
    opnd_b_head_i,
    opnd_c_head_i,
    opnd_scalar_i,
    opnd_idx_i,
    opnd_a_shift_i,
    opnd_b_shift_i,
    opnd_c_shift_i,
    opnd_a_narrow_i,
    opnd_b_narrow_i,
    opnd_vv_i,
    opnd_dbl_i,
    opnd_half_i,
    opnd_unit_i,
    opnd_route_i,
    opnd_neg_i,
    opnd_swap_i,
    opnd_a_o,
    opnd_b_o,
    opnd_c_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_fpu.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [KDY_DLEN-1:0] opnd_a_head_i;
  input wire [KDY_DLEN-1:0] opnd_b_head_i;
  input wire [KDY_DLEN-1:0] opnd_c_head_i;
  input wire [63:0] opnd_scalar_i;
  input wire [1:0] opnd_idx_i;
  input wire [1:0] opnd_a_shift_i;
  input wire [1:0] opnd_b_shift_i;
  input wire [1:0] opnd_c_shift_i;
  input wire opnd_a_narrow_i;
  input wire opnd_b_narrow_i;
  input wire opnd_vv_i;
  input wire opnd_dbl_i;
  input wire opnd_half_i;
  input wire [1:0] opnd_unit_i;
  input wire [1:0] opnd_route_i;
  input wire [1:0] opnd_neg_i;
  input wire opnd_swap_i;
  output reg [KDY_DLEN-1:0] opnd_a_o;
  output reg [KDY_DLEN-1:0] opnd_b_o;
  output reg [KDY_DLEN-1:0] opnd_c_o;

  // FMA operand routes, as kdy_fpu_dec encodes them
  localparam [1:0] ROUTE_MACC = 2'd1;
  localparam [1:0] ROUTE_MADD = 2'd2;

  // Spread the part of a source EG that one micro-op uses into its slots.
  // A source with a shift of one gives each micro-op half an EG, two shifts
  // a quarter, and its elements go to the low bits of the 64-bit lanes
  // (binary64 micro-ops) or of the 32-bit slots.
  function [127:0] spread;
    input [127:0] source;
    input [1:0] shift;
    input [1:0] idx;
    input dbl;
    reg [63:0] half;
    reg [31:0] quarter;
    begin
      half = idx[0] ? source[127:64] : source[63:0];
      case (idx)
        2'd0: quarter = source[31:0];
        2'd1: quarter = source[63:32];
        2'd2: quarter = source[95:64];
        default: quarter = source[127:96];
      endcase
      case (shift)
        2'd0: spread = source;
        2'd1: begin
          if (dbl) begin
            spread = {32'd0, half[63:32], 32'd0, half[31:0]};
          end else begin
            spread = {
              16'd0, half[63:48], 16'd0, half[47:32], 16'd0, half[31:16], 16'd0, half[15:0]
            };
          end
        end
        default: begin
          spread = {
            24'd0, quarter[31:24], 24'd0, quarter[23:16], 24'd0, quarter[15:8], 24'd0, quarter[7:0]
          };
        end
      endcase
    end
  endfunction

  // Take the lane operands
  wire [127:0] a_raw = spread(opnd_a_head_i, opnd_a_shift_i, opnd_idx_i, opnd_dbl_i);
  wire [127:0] b_vec = spread(opnd_b_head_i, opnd_b_shift_i, opnd_idx_i, opnd_dbl_i);
  wire [127:0] c_raw = spread(opnd_c_head_i, opnd_c_shift_i, opnd_idx_i, opnd_dbl_i);

  // Repeat the scalar in every slot. The pipe queue clears bits 31:16 of a
  // binary16 scalar, so its 32-bit copy already has the slot layout.
  wire [127:0] b_scalar = (opnd_dbl_i & ~opnd_b_narrow_i) ? {2{opnd_scalar_i}} :
                          opnd_dbl_i ? {2{32'd0, opnd_scalar_i[31:0]}} :
                                       {4{opnd_scalar_i[31:0]}};
  wire [127:0] b_raw = opnd_vv_i ? b_vec : b_scalar;

  // Widen narrow sources of the widening FMA forms
  wire [127:0] a_wide;
  wire [127:0] b_wide;

  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < 2; lane_gen = lane_gen + 1) begin : g_widen
      kdy_fpu_widen u_widen_a (
          .widen_half_i(~opnd_dbl_i),
          .widen_i     (a_raw[64*lane_gen+:64]),
          .widen_o     (a_wide[64*lane_gen+:64])
      );

      kdy_fpu_widen u_widen_b (
          .widen_half_i(~opnd_dbl_i),
          .widen_i     (b_raw[64*lane_gen+:64]),
          .widen_o     (b_wide[64*lane_gen+:64])
      );
    end
  endgenerate

  // Route and negate the FMA operands
  wire [127:0] fma_src_a = opnd_a_narrow_i ? a_wide : a_raw;
  wire [127:0] fma_src_b = opnd_b_narrow_i ? b_wide : b_raw;
  wire [127:0] sign_bits = opnd_dbl_i ? {1'b1, 63'd0, 1'b1, 63'd0} :
                           opnd_half_i ? {4{16'd0, 1'b1, 15'd0}} : {4{1'b1, 31'd0}};
  reg [127:0] fma_a;
  reg [127:0] fma_b;
  reg [127:0] fma_c;

  always @* begin
    case (opnd_route_i)
      ROUTE_MACC: begin
        fma_a = fma_src_b;
        fma_b = fma_src_a;
        fma_c = c_raw;
      end
      ROUTE_MADD: begin
        fma_a = fma_src_b;
        fma_b = c_raw;
        fma_c = fma_src_a;
      end
      default: begin
        fma_a = fma_src_a;
        fma_b = fma_src_b;
        fma_c = fma_src_b;
      end
    endcase
    if (opnd_neg_i[0]) fma_a = fma_a ^ sign_bits;
    if (opnd_neg_i[1]) fma_c = fma_c ^ sign_bits;
  end

  // Pick the operands of the unit; vfrdiv swaps the divider inputs
  always @* begin
    case (opnd_unit_i)
      KDY_FPU_UNIT_FMA: begin
        opnd_a_o = fma_a;
        opnd_b_o = fma_b;
        opnd_c_o = fma_c;
      end
      KDY_FPU_UNIT_DIV: begin
        opnd_a_o = opnd_swap_i ? b_raw : a_raw;
        opnd_b_o = opnd_swap_i ? a_raw : b_raw;
        opnd_c_o = c_raw;
      end
      default: begin
        opnd_a_o = a_raw;
        opnd_b_o = b_raw;
        opnd_c_o = c_raw;
      end
    endcase
  end

endmodule
