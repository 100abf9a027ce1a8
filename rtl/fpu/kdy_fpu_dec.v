// FP pipe instruction decoder

module kdy_fpu_dec (
    dec_f6_i,
    dec_code_i,
    dec_vv_i,
    dec_vm_i,
    dec_unit_o,
    dec_op_o,
    dec_mode_o,
    dec_route_o,
    dec_neg_a_o,
    dec_neg_c_o,
    dec_swap_o,
    dec_sqrt_o,
    dec_a_narrow_o,
    dec_b_narrow_o,
    dec_wide_o,
    dec_dst_narrow_o,
    dec_mask_dst_o,
    dec_need_a_o,
    dec_need_b_o,
    dec_need_c_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  `include "kdy_fpu.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [5:0] dec_f6_i;
  input wire [4:0] dec_code_i;
  input wire dec_vv_i;
  input wire dec_vm_i;
  output reg [1:0] dec_unit_o;
  output reg [3:0] dec_op_o;
  output reg [1:0] dec_mode_o;
  output reg [1:0] dec_route_o;
  output reg dec_neg_a_o;
  output reg dec_neg_c_o;
  output reg dec_swap_o;
  output reg dec_sqrt_o;
  output reg dec_a_narrow_o;
  output reg dec_b_narrow_o;
  output reg dec_wide_o;
  output reg dec_dst_narrow_o;
  output reg dec_mask_dst_o;
  output wire dec_need_a_o;
  output wire dec_need_b_o;
  output wire dec_need_c_o;

  // FMA operand routes, as kdy_fpu encodes them
  localparam [1:0] ROUTE_AB = 2'd0;
  localparam [1:0] ROUTE_MACC = 2'd1;
  localparam [1:0] ROUTE_MADD = 2'd2;

  reg unary;
  reg use_c;

  // Decode funct6, and vs1 for the unary groups
  always @* begin
    dec_unit_o = KDY_FPU_UNIT_MISC;
    dec_op_o = KDY_FPU_SGNJ;
    dec_mode_o = KDY_FMA_ADD;
    dec_route_o = ROUTE_AB;
    dec_neg_a_o = 1'b0;
    dec_neg_c_o = 1'b0;
    dec_swap_o = 1'b0;
    dec_sqrt_o = 1'b0;
    dec_a_narrow_o = 1'b0;
    dec_b_narrow_o = 1'b0;
    dec_wide_o = 1'b0;
    dec_dst_narrow_o = 1'b0;
    dec_mask_dst_o = 1'b0;
    unary = 1'b0;
    use_c = 1'b0;
    casez (dec_f6_i)
      6'b000000: dec_unit_o = KDY_FPU_UNIT_FMA;
      6'b000010: begin
        dec_unit_o  = KDY_FPU_UNIT_FMA;
        dec_neg_c_o = 1'b1;
      end
      6'b000100: dec_op_o = KDY_FPU_MIN;
      6'b000110: dec_op_o = KDY_FPU_MAX;
      6'b001000: dec_op_o = KDY_FPU_SGNJ;
      6'b001001: dec_op_o = KDY_FPU_SGNJN;
      6'b001010: dec_op_o = KDY_FPU_SGNJX;
      6'b010010: begin
        dec_op_o = KDY_FPU_CVT;
        unary = 1'b1;
        dec_wide_o = (dec_code_i[4:3] != 2'b00);
        dec_a_narrow_o = (dec_code_i[4:3] == 2'b01);
        dec_dst_narrow_o = dec_code_i[4];
      end
      6'b010011: begin
        unary = 1'b1;
        case (dec_code_i)
          5'b00000: begin
            dec_unit_o = KDY_FPU_UNIT_DIV;
            dec_sqrt_o = 1'b1;
          end
          5'b00100: dec_op_o = KDY_FPU_RSQRT7;
          5'b00101: dec_op_o = KDY_FPU_REC7;
          default:  dec_op_o = KDY_FPU_CLASS;
        endcase
      end
      6'b010111: dec_op_o = KDY_FPU_MERGE;
      6'b011000: begin
        dec_op_o = KDY_FPU_FEQ;
        dec_mask_dst_o = 1'b1;
      end
      6'b011001: begin
        dec_op_o = KDY_FPU_FLE;
        dec_mask_dst_o = 1'b1;
      end
      6'b011011: begin
        dec_op_o = KDY_FPU_FLT;
        dec_mask_dst_o = 1'b1;
      end
      6'b011100: begin
        dec_op_o = KDY_FPU_FNE;
        dec_mask_dst_o = 1'b1;
      end
      6'b011101: begin
        dec_op_o = KDY_FPU_FGT;
        dec_mask_dst_o = 1'b1;
      end
      6'b011111: begin
        dec_op_o = KDY_FPU_FGE;
        dec_mask_dst_o = 1'b1;
      end
      6'b100000: dec_unit_o = KDY_FPU_UNIT_DIV;
      6'b100001: begin
        dec_unit_o = KDY_FPU_UNIT_DIV;
        dec_swap_o = 1'b1;
      end
      6'b100100: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_mode_o = KDY_FMA_MUL;
      end
      6'b100111: begin
        dec_unit_o  = KDY_FPU_UNIT_FMA;
        dec_neg_a_o = 1'b1;
      end
      6'b1010??: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_mode_o = KDY_FMA_MADD;
        dec_route_o = ROUTE_MADD;
        dec_neg_a_o = dec_f6_i[0];
        dec_neg_c_o = dec_f6_i[0] ^ dec_f6_i[1];
        use_c = 1'b1;
      end
      6'b1011??: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_mode_o = KDY_FMA_MADD;
        dec_route_o = ROUTE_MACC;
        dec_neg_a_o = dec_f6_i[0];
        dec_neg_c_o = dec_f6_i[0] ^ dec_f6_i[1];
        use_c = 1'b1;
      end
      6'b1100?0: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_neg_c_o = dec_f6_i[1];
        dec_wide_o = 1'b1;
        dec_a_narrow_o = 1'b1;
        dec_b_narrow_o = 1'b1;
      end
      6'b1101?0: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_neg_c_o = dec_f6_i[1];
        dec_wide_o = 1'b1;
        dec_b_narrow_o = 1'b1;
      end
      6'b111000: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_mode_o = KDY_FMA_MUL;
        dec_wide_o = 1'b1;
        dec_a_narrow_o = 1'b1;
        dec_b_narrow_o = 1'b1;
      end
      6'b1111??: begin
        dec_unit_o = KDY_FPU_UNIT_FMA;
        dec_mode_o = KDY_FMA_MADD;
        dec_route_o = ROUTE_MACC;
        dec_neg_a_o = dec_f6_i[0];
        dec_neg_c_o = dec_f6_i[0] ^ dec_f6_i[1];
        use_c = 1'b1;
        dec_wide_o = 1'b1;
        dec_a_narrow_o = 1'b1;
        dec_b_narrow_o = 1'b1;
      end
      default:   ;
    endcase
  end


  // Pick the register sources
  wire merge = (dec_op_o == KDY_FPU_MERGE) & (dec_unit_o == KDY_FPU_UNIT_MISC);

  assign dec_need_a_o = ~(merge & dec_vm_i);
  assign dec_need_b_o = dec_vv_i & ~unary;
  assign dec_need_c_o = use_c | dec_mask_dst_o;

endmodule
