// Multiplier lane

module kdy_mul_lane (
    clk_i,
    s1_en_i,
    s2_en_i,
    s3_en_i,
    s4_en_i,
    sew_i,
    x_i,
    y_i,
    addend_i,
    s1_sew_i,
    s1_x_signed_i,
    s1_y_signed_i,
    s1_wide_i,
    s1_round_i,
    s2_sew_i,
    s3_sew_i,
    s3_mode_i,
    s3_invert_i,
    s3_vxrm_i,
    data_o,
    sat_o
);

  localparam LANE_W = 64;
  localparam ACC_W = 128;
  localparam PARTS = 16;
  localparam ROWS = 7;
  localparam LEVELS = 4;

  // Result forms
  localparam [1:0] MODE_HIGH = 2'd1;
  localparam [1:0] MODE_WIDE = 2'd2;
  localparam [1:0] MODE_SMUL = 2'd3;

  input wire clk_i;
  input wire s1_en_i;
  input wire s2_en_i;
  input wire s3_en_i;
  input wire s4_en_i;
  input wire [1:0] sew_i;
  input wire [LANE_W-1:0] x_i;
  input wire [LANE_W-1:0] y_i;
  input wire [LANE_W-1:0] addend_i;
  input wire [1:0] s1_sew_i;
  input wire s1_x_signed_i;
  input wire s1_y_signed_i;
  input wire s1_wide_i;
  input wire s1_round_i;
  input wire [1:0] s2_sew_i;
  input wire [1:0] s3_sew_i;
  input wire [1:0] s3_mode_i;
  input wire s3_invert_i;
  input wire [1:0] s3_vxrm_i;
  output wire [LANE_W-1:0] data_o;
  output wire [7:0] sat_o;

  integer i;
  integer j;
  integer k;
  integer s;
  integer bit_idx;

  // Map each SEW 8 byte product to a multiplier, or -1 for an idle one
  function integer byte_of;
    input integer row;
    input integer col;
    begin
      case (4 * row + col)
        0: byte_of = 0;
        1: byte_of = 1;
        5: byte_of = 2;
        6: byte_of = 3;
        10: byte_of = 4;
        14: byte_of = 5;
        11: byte_of = 6;
        15: byte_of = 7;
        default: byte_of = -1;
      endcase
    end
  endfunction

  // Shift bytes 6 and 7 up by 8 bits in both operands. No free multiplier
  // sits at their own offsets, and the shift moves each product up 16 bits
  // from the (2,3) and (3,3) multipliers into its field.
  function integer byte_shifted;
    input integer row;
    input integer col;
    begin
      byte_shifted = (4 * row + col == 11 || 4 * row + col == 15) ? 1 : 0;
    end
  endfunction

  // Mark the multipliers in use at a SEW
  function integer part_active;
    input integer sew;
    input integer row;
    input integer col;
    begin
      case (sew)
        3: part_active = 1;
        2: part_active = ((row < 2) == (col < 2)) ? 1 : 0;
        1: part_active = (row == col) ? 1 : 0;
        default: part_active = (byte_of(row, col) >= 0) ? 1 : 0;
      endcase
    end
  endfunction

  // Select the 16-bit multiplier operands
  reg [15:0] x_part[0:PARTS-1];
  reg [15:0] y_part[0:PARTS-1];
  integer byte_sel;

  always @* begin
    byte_sel = 0;
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        x_part[4*i+j] = 16'd0;
        y_part[4*i+j] = 16'd0;
        if (sew_i == 2'd0) begin
          byte_sel = byte_of(i, j);
          if (byte_sel >= 0) begin
            if (byte_shifted(i, j) != 0) begin
              x_part[4*i+j] = {x_i[8*byte_sel+:8], 8'd0};
              y_part[4*i+j] = {y_i[8*byte_sel+:8], 8'd0};
            end else begin
              x_part[4*i+j] = {8'd0, x_i[8*byte_sel+:8]};
              y_part[4*i+j] = {8'd0, y_i[8*byte_sel+:8]};
            end
          end
        end else if (part_active({30'd0, sew_i}, i, j) != 0) begin
          x_part[4*i+j] = x_i[16*i+:16];
          y_part[4*i+j] = y_i[16*j+:16];
        end
      end
    end
  end

  // Compress the unsigned products without carry kills. Every bit is
  // non-negative and the bits of one field add up to less than the field,
  // so no carry leaves a field here.
  reg [16*PARTS-1:0] x_parts;
  reg [16*PARTS-1:0] y_parts;
  wire [ACC_W-1:0] part_sum;
  wire [ACC_W-1:0] part_carry;

  always @* begin
    for (k = 0; k < PARTS; k = k + 1) begin
      x_parts[16*k+:16] = x_part[k];
      y_parts[16*k+:16] = y_part[k];
    end
  end

  kdy_mul_heap u_heap (
      .x_i    (x_parts),
      .y_i    (y_parts),
      .sum_o  (part_sum),
      .carry_o(part_carry)
  );

  reg [ ACC_W-1:0] part_sum_q;
  reg [ ACC_W-1:0] part_carry_q;
  reg [LANE_W-1:0] x_q;
  reg [LANE_W-1:0] y_q;
  reg [LANE_W-1:0] addend_q;

  always @(posedge clk_i) begin
    if (s1_en_i) begin
      part_sum_q   <= part_sum;
      part_carry_q <= part_carry;
      x_q          <= x_i;
      y_q          <= y_i;
      addend_q     <= addend_i;
    end
  end

  // Build the rows of the product field
  reg [ACC_W-1:0] row_by_sew[0:3];
  reg [ACC_W-1:0] fix_x_by_sew[0:3];
  reg [ACC_W-1:0] fix_y_by_sew[0:3];
  reg [ACC_W-1:0] fix_one_by_sew[0:3];
  reg [ROWS*ACC_W-1:0] rows;
  reg [ACC_W-1:0] kill;
  reg x_negative;
  reg y_negative;
  integer field_w;
  integer elem_w;

  always @* begin
    rows[0+:ACC_W] = part_sum_q;
    rows[ACC_W+:ACC_W] = part_carry_q;

    // Subtract y and x times 2^SEW for each negative x and y element
    for (s = 0; s < 4; s = s + 1) begin
      elem_w = 8 << s;
      field_w = 2 * elem_w;
      fix_x_by_sew[s] = {ACC_W{1'b0}};
      fix_y_by_sew[s] = {ACC_W{1'b0}};
      fix_one_by_sew[s] = {ACC_W{1'b0}};
      for (k = 0; k < LANE_W / elem_w; k = k + 1) begin
        x_negative = s1_x_signed_i & x_q[elem_w*k+elem_w-1];
        y_negative = s1_y_signed_i & y_q[elem_w*k+elem_w-1];
        for (bit_idx = 0; bit_idx < elem_w; bit_idx = bit_idx + 1) begin
          fix_x_by_sew[s][field_w*k+elem_w+bit_idx] = x_negative & ~y_q[elem_w*k+bit_idx];
          fix_y_by_sew[s][field_w*k+elem_w+bit_idx] = y_negative & ~x_q[elem_w*k+bit_idx];
        end
        fix_one_by_sew[s][field_w*k+elem_w]   = x_negative ^ y_negative;
        fix_one_by_sew[s][field_w*k+elem_w+1] = x_negative & y_negative;
      end
    end
    rows[2*ACC_W+:ACC_W] = fix_x_by_sew[s1_sew_i];
    rows[3*ACC_W+:ACC_W] = fix_y_by_sew[s1_sew_i];
    rows[4*ACC_W+:ACC_W] = fix_one_by_sew[s1_sew_i];

    // Scatter the addend into the low half of each field
    for (s = 0; s < 4; s = s + 1) begin
      elem_w = 8 << s;
      field_w = 2 * elem_w;
      row_by_sew[s] = {ACC_W{1'b0}};
      for (bit_idx = 0; bit_idx < LANE_W; bit_idx = bit_idx + 1) begin
        row_by_sew[s][(bit_idx/elem_w)*field_w+bit_idx%elem_w] = addend_q[bit_idx];
      end
    end
    rows[5*ACC_W+:ACC_W] = s1_wide_i ? {64'd0, addend_q} : row_by_sew[s1_sew_i];

    // Add the rounding half
    for (s = 0; s < 4; s = s + 1) begin
      field_w = 16 << s;
      row_by_sew[s] = {ACC_W{1'b0}};
      for (k = 0; k < ACC_W; k = k + field_w) begin
        row_by_sew[s][k+field_w/2-2] = 1'b1;
      end
    end
    rows[6*ACC_W+:ACC_W] = s1_round_i ? row_by_sew[s1_sew_i] : {ACC_W{1'b0}};

    // Kill carries at field boundaries
    kill = {ACC_W{1'b0}};
    for (k = 16; k < ACC_W; k = k + 16) begin
      case (s1_sew_i)
        2'd3: kill[k] = 1'b0;
        2'd2: kill[k] = (k % 64 == 0);
        2'd1: kill[k] = (k % 32 == 0);
        default: kill[k] = 1'b1;
      endcase
    end
  end

  // Compress the field rows to two
  wire [ACC_W-1:0] field_sum;
  wire [ACC_W-1:0] field_carry;

  kdy_mul_tree #(
      .WIDTH (ACC_W),
      .ROWS  (ROWS),
      .LEVELS(LEVELS)
  ) u_field_tree (
      .rows_i (rows),
      .kill_i (kill),
      .sum_o  (field_sum),
      .carry_o(field_carry)
  );

  reg [ACC_W-1:0] sum_q;
  reg [ACC_W-1:0] carry_q;

  always @(posedge clk_i) begin
    if (s2_en_i) begin
      sum_q   <= field_sum;
      carry_q <= field_carry;
    end
  end

  // Add sum and carry with no carry across a field boundary
  reg  [ACC_W-1:0] field_kill;
  wire [ACC_W-1:0] total;

  always @* begin
    field_kill = {ACC_W{1'b0}};
    for (k = 16; k < ACC_W; k = k + 16) begin
      case (s2_sew_i)
        2'd3: field_kill[k] = 1'b0;
        2'd2: field_kill[k] = (k % 64 == 0);
        2'd1: field_kill[k] = (k % 32 == 0);
        default: field_kill[k] = 1'b1;
      endcase
    end
  end

  kdy_arith_seg_add #(
      .WIDTH(ACC_W)
  ) u_final_add (
      .a_i    (sum_q),
      .b_i    (carry_q),
      .carry_i(1'b0),
      .kill_i (field_kill),
      .sum_o  (total)
  );

  reg [ACC_W-1:0] acc_q;

  always @(posedge clk_i) begin
    if (s3_en_i) begin
      acc_q <= total;
    end
  end

  // Pick each element out of its field
  reg [LANE_W-1:0] low_by_sew[0:3];
  reg [LANE_W-1:0] high_by_sew[0:3];
  reg [LANE_W-1:0] smul_by_sew[0:3];
  reg [7:0] sat_by_sew[0:3];
  reg [LANE_W-1:0] quotient;
  reg below_zero;
  reg overflow;
  integer base;
  integer out_w;
  integer out_field_w;

  always @* begin
    for (s = 0; s < 4; s = s + 1) begin
      out_w = 8 << s;
      out_field_w = 2 * out_w;
      low_by_sew[s] = {LANE_W{1'b0}};
      high_by_sew[s] = {LANE_W{1'b0}};
      smul_by_sew[s] = {LANE_W{1'b0}};
      sat_by_sew[s] = 8'd0;
      for (k = 0; k < LANE_W / out_w; k = k + 1) begin
        base = out_field_w * k;
        quotient = {LANE_W{1'b0}};
        below_zero = 1'b1;
        for (bit_idx = 0; bit_idx < out_w; bit_idx = bit_idx + 1) begin
          low_by_sew[s][out_w*k+bit_idx] = acc_q[base+bit_idx] ^ s3_invert_i;
          high_by_sew[s][out_w*k+bit_idx] = acc_q[base+out_w+bit_idx];
          quotient[bit_idx] = acc_q[base+out_w-1+bit_idx];
          if (bit_idx < out_w - 1 && acc_q[base+bit_idx]) begin
            below_zero = 1'b0;
          end
        end

        // Fix the last bit for round-to-even ties and for jamming
        if (s3_vxrm_i == 2'd1 && below_zero) begin
          quotient[0] = 1'b0;
        end
        if (s3_vxrm_i == 2'd3 && !below_zero) begin
          quotient[0] = 1'b1;
        end

        // Only -2^(SEW-1) squared overflows, and always upwards
        overflow = acc_q[base+out_field_w-1] ^ acc_q[base+out_field_w-2];
        for (bit_idx = 0; bit_idx < out_w; bit_idx = bit_idx + 1) begin
          smul_by_sew[s][out_w*k+bit_idx] = overflow ? (bit_idx != out_w - 1) : quotient[bit_idx];
        end
        for (bit_idx = 0; bit_idx < out_w / 8; bit_idx = bit_idx + 1) begin
          sat_by_sew[s][(out_w/8)*k+bit_idx] = overflow;
        end
      end
    end
  end

  reg [LANE_W-1:0] data_q;
  reg [7:0] sat_q;

  always @(posedge clk_i) begin
    if (s4_en_i) begin
      case (s3_mode_i)
        MODE_HIGH: data_q <= high_by_sew[s3_sew_i];
        MODE_WIDE: data_q <= acc_q[LANE_W-1:0];
        MODE_SMUL: data_q <= smul_by_sew[s3_sew_i];
        default:   data_q <= low_by_sew[s3_sew_i];
      endcase
      sat_q <= (s3_mode_i == MODE_SMUL) ? sat_by_sew[s3_sew_i] : 8'd0;
    end
  end

  assign data_o = data_q;
  assign sat_o  = sat_q;

endmodule
