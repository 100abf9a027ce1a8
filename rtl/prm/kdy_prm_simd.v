// Permute pipe element-wise reduction step

module kdy_prm_simd (
    op_i,
    width_i,
    a_i,
    b_i,
    res_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_prm.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [2:0] op_i;
  input wire [1:0] width_i;
  input wire [KDY_DLEN-1:0] a_i;
  input wire [KDY_DLEN-1:0] b_i;
  output reg [KDY_DLEN-1:0] res_o;

  localparam BYTES = KDY_EG_BYTES;

  integer j;

  // Mark the first and last byte of every element
  reg [3:0] elem_mask;
  reg [BYTES-1:0] byte_start;

  always @* begin
    elem_mask = (4'd1 << width_i) - 4'd1;
    for (j = 0; j < BYTES; j = j + 1) begin
      byte_start[j] = ((j[3:0] & elem_mask) == 4'd0);
    end
  end

  // Add or subtract with a spacer bit below each byte that cuts, injects or
  // passes the carry. The lanes add apart, because no element spans them,
  // and the spacer at the upper lane's start takes the lower lane's carry.
  localparam LANE_W = 9 * BYTES / 2;
  wire do_sub = (op_i != KDY_PRM_RED_SUM);
  reg [9*BYTES-1:0] add_x;
  reg [9*BYTES-1:0] add_y;
  reg [9*BYTES:0] add_sum;
  reg [LANE_W:0] add_lo;
  reg [LANE_W:0] add_hi;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      add_x[9*j]      = byte_start[j] ? do_sub : 1'b1;
      add_y[9*j]      = byte_start[j] ? do_sub : 1'b0;
      add_x[9*j+1+:8] = a_i[8*j+:8];
      add_y[9*j+1+:8] = do_sub ? ~b_i[8*j+:8] : b_i[8*j+:8];
    end
    add_lo  = {1'b0, add_x[0+:LANE_W]} + {1'b0, add_y[0+:LANE_W]};
    add_hi  = {1'b0, add_x[LANE_W+:LANE_W]} + {1'b0, add_y[LANE_W+:LANE_W]};
    add_sum = {add_hi[LANE_W:1], add_lo};
  end

  // Compare each element from the carry out of its top byte
  wire op_signed = (op_i == KDY_PRM_RED_MIN) | (op_i == KDY_PRM_RED_MAX);
  reg [BYTES-1:0] top_ge;
  reg [BYTES-1:0] byte_ge;
  reg [3:0] top_idx;
  reg carry;
  reg sign_a;
  reg sign_b;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      carry = add_sum[9*j+9];
      sign_a = a_i[8*j+7];
      sign_b = b_i[8*j+7];
      top_ge[j] = (op_signed && (sign_a != sign_b)) ? sign_b : carry;
    end
    for (j = 0; j < BYTES; j = j + 1) begin
      top_idx = j[3:0] | elem_mask;
      byte_ge[j] = top_ge[top_idx];
    end
  end

  // Select the result bytes
  reg [7:0] sum_byte;
  reg [7:0] a_byte;
  reg [7:0] b_byte;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      sum_byte = add_sum[9*j+1+:8];
      a_byte   = a_i[8*j+:8];
      b_byte   = b_i[8*j+:8];
      case (op_i)
        KDY_PRM_RED_SUM: res_o[8*j+:8] = sum_byte;
        KDY_PRM_RED_AND: res_o[8*j+:8] = a_byte & b_byte;
        KDY_PRM_RED_OR: res_o[8*j+:8] = a_byte | b_byte;
        KDY_PRM_RED_XOR: res_o[8*j+:8] = a_byte ^ b_byte;
        KDY_PRM_RED_MINU, KDY_PRM_RED_MIN: res_o[8*j+:8] = byte_ge[j] ? b_byte : a_byte;
        default: res_o[8*j+:8] = byte_ge[j] ? a_byte : b_byte;
      endcase
    end
  end

  // The upper lane's spacer sum repeats the lower lane's carry out
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, add_hi[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
