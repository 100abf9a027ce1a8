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

  // Add or subtract each byte for both carries in, then pick each byte's
  // carry in from a prefix over the lower bytes of its element, which keeps
  // the carry path to one byte adder and three select levels
  wire do_sub = (op_i != KDY_PRM_RED_SUM);
  wire op_signed = (op_i == KDY_PRM_RED_MIN) | (op_i == KDY_PRM_RED_MAX);
  reg [KDY_DLEN-1:0] b_add;
  reg [KDY_DLEN-1:0] sum_c0;
  reg [KDY_DLEN-1:0] sum_c1;
  reg [8:0] byte_c0;
  reg [8:0] byte_c1;
  reg [BYTES-1:0] span_c0;
  reg [BYTES-1:0] span_c1;
  reg [BYTES-1:0] next_c0;
  reg [BYTES-1:0] next_c1;
  reg [BYTES-1:0] carry_out;
  reg [BYTES-1:0] carry_in;
  integer level;
  reg [3:0] low;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      b_add[8*j+:8] = do_sub ? ~b_i[8*j+:8] : b_i[8*j+:8];
      byte_c0 = {1'b0, a_i[8*j+:8]} + {1'b0, b_add[8*j+:8]};
      byte_c1 = {1'b0, a_i[8*j+:8]} + {1'b0, b_add[8*j+:8]} + 9'd1;
      sum_c0[8*j+:8] = byte_c0[7:0];
      sum_c1[8*j+:8] = byte_c1[7:0];
      span_c0[j] = byte_c0[8];
      span_c1[j] = byte_c1[8];
    end

    // Extend each byte's carry out down to its element start, one level per
    // doubling of the span
    for (level = 0; level < 3; level = level + 1) begin
      next_c0 = span_c0;
      next_c1 = span_c1;
      for (j = 0; j < BYTES; j = j + 1) begin
        low = (j[3:0] & ~((4'd2 << level) - 4'd1)) | ((4'd1 << level) - 4'd1);
        if (((j & (1 << level)) != 0) && (width_i > level[1:0])) begin
          next_c0[j] = span_c0[low] ? span_c1[j] : span_c0[j];
          next_c1[j] = span_c1[low] ? span_c1[j] : span_c0[j];
        end
      end
      span_c0 = next_c0;
      span_c1 = next_c1;
    end

    for (j = 0; j < BYTES; j = j + 1) begin
      carry_out[j] = do_sub ? span_c1[j] : span_c0[j];
    end
    carry_in[0] = do_sub;
    for (j = 1; j < BYTES; j = j + 1) begin
      carry_in[j] = byte_start[j] ? do_sub : carry_out[j-1];
    end
  end

  // Compare each element from the carry out of its top byte
  reg [BYTES-1:0] top_ge;
  reg [BYTES-1:0] byte_ge;
  reg [3:0] top_idx;
  reg sign_a;
  reg sign_b;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      sign_a = a_i[8*j+7];
      sign_b = b_i[8*j+7];
      top_ge[j] = (op_signed && (sign_a != sign_b)) ? sign_b : carry_out[j];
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
      sum_byte = carry_in[j] ? sum_c1[8*j+:8] : sum_c0[8*j+:8];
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

endmodule
