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
    x_signed_i,
    y_signed_i,
    addend_i,
    s1_sew_i,
    s1_wide_i,
    s1_round_i,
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
  localparam ROWS = PARTS + 3;
  localparam LEVELS = 6;

  // Result forms
  localparam [1:0] MODE_HIGH = 2'd1;
  localparam [1:0] MODE_WIDE = 2'd2;
  localparam [1:0] MODE_SMUL = 2'd3;

  // Sign-extension constants of the product rows, per SEW
  localparam [ACC_W-1:0] SIGN_FIX_E64 = 128'hfffbfff9fff7fff9fffbfffe00000000;
  localparam [ACC_W-1:0] SIGN_FIX_E32 = 128'hfffbfffe00000000fffbfffe00000000;

  input wire clk_i;
  input wire s1_en_i;
  input wire s2_en_i;
  input wire s3_en_i;
  input wire s4_en_i;
  input wire [1:0] sew_i;
  input wire [LANE_W-1:0] x_i;
  input wire [LANE_W-1:0] y_i;
  input wire x_signed_i;
  input wire y_signed_i;
  input wire [LANE_W-1:0] addend_i;
  input wire [1:0] s1_sew_i;
  input wire s1_wide_i;
  input wire s1_round_i;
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
  integer n;
  integer r;
  integer level;
  integer bit_idx;

  // Byte product that a multiplier takes at SEW 8, or -1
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

  // Multipliers that hold their byte shifted up by 8 bits
  function integer byte_shifted;
    input integer row;
    input integer col;
    begin
      byte_shifted = (4 * row + col == 11 || 4 * row + col == 15) ? 1 : 0;
    end
  endfunction

  // Multiplier in use at a SEW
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

  // End bit of the product field that a multiplier adds into
  function integer field_end;
    input integer sew;
    input integer row;
    input integer col;
    begin
      case (sew)
        3: field_end = ACC_W;
        2: field_end = (row < 2) ? 64 : ACC_W;
        1: field_end = 32 * (row + 1);
        default: field_end = 16 * (byte_of(row, col) + 1);
      endcase
    end
  endfunction

  // Place one 34-bit product in its field. A product whose sign falls
  // inside the field carries an inverted sign bit instead of a sign
  // extension, and the per-SEW constant row pays the difference back.
  function [ACC_W-1:0] place;
    input [33:0] product;
    input integer sew;
    input integer row;
    input integer col;
    integer offset;
    integer top;
    reg [ACC_W-1:0] mask;
    begin
      offset = 16 * (row + col);
      top    = field_end(sew, row, col);
      mask   = {ACC_W{1'b1}} >> (ACC_W - top);
      if (part_active(sew, row, col) != 0 && offset + 34 <= top) begin
        place = {94'd0, ~product[33], product[32:0]} << offset;
      end else begin
        place = ({94'd0, product} << offset) & mask;
      end
    end
  endfunction

  // Select the 17-bit multiplier operands
  reg [16:0] x_part[0:PARTS-1];
  reg [16:0] y_part[0:PARTS-1];
  reg x_top;
  reg y_top;
  integer byte_sel;

  always @* begin
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        n = 4 * i + j;
        x_part[n] = 17'd0;
        y_part[n] = 17'd0;
        if (sew_i == 2'd0) begin
          byte_sel = byte_of(i, j);
          if (byte_sel >= 0) begin
            if (byte_shifted(i, j) != 0) begin
              x_part[n] = {x_signed_i & x_i[8*byte_sel+7], x_i[8*byte_sel+:8], 8'd0};
              y_part[n] = {y_signed_i & y_i[8*byte_sel+7], y_i[8*byte_sel+:8], 8'd0};
            end else begin
              x_part[n] = {{9{x_signed_i & x_i[8*byte_sel+7]}}, x_i[8*byte_sel+:8]};
              y_part[n] = {{9{y_signed_i & y_i[8*byte_sel+7]}}, y_i[8*byte_sel+:8]};
            end
          end
        end else if (part_active({30'd0, sew_i}, i, j) != 0) begin
          x_part[n] = {x_signed_i & x_i[16*i+15], x_i[16*i+:16]};
          y_part[n] = {y_signed_i & y_i[16*j+15], y_i[16*j+:16]};
          case (sew_i)
            2'd3: begin
              x_top = (i == 3);
              y_top = (j == 3);
            end
            2'd2: begin
              x_top = (i % 2 == 1);
              y_top = (j % 2 == 1);
            end
            default: begin
              x_top = 1'b1;
              y_top = 1'b1;
            end
          endcase
          x_part[n][16] = x_part[n][16] & x_top;
          y_part[n][16] = y_part[n][16] & y_top;
        end
      end
    end
  end

  // Multiply the 16x16 parts
  reg [33:0] prod_q[0:PARTS-1];
  reg [LANE_W-1:0] addend_q;

  always @(posedge clk_i) begin
    if (s1_en_i) begin
      for (n = 0; n < PARTS; n = n + 1) begin
        prod_q[n] <= $signed(x_part[n]) * $signed(y_part[n]);
      end
      addend_q <= addend_i;
    end
  end

  // Build the rows of the product field
  reg [ACC_W-1:0] row_by_sew[0:3];
  reg [ACC_W-1:0] rows[0:ROWS-1];
  reg [ACC_W-1:0] kill;
  integer field_w;
  integer elem_w;

  always @* begin
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        for (s = 0; s < 4; s = s + 1) begin
          row_by_sew[s] = place(prod_q[4*i+j], s, i, j);
        end
        rows[4*i+j] = row_by_sew[s1_sew_i];
      end
    end

    // Scatter the addend into the low half of each field
    for (s = 0; s < 4; s = s + 1) begin
      elem_w = 8 << s;
      field_w = 2 * elem_w;
      row_by_sew[s] = {ACC_W{1'b0}};
      for (bit_idx = 0; bit_idx < LANE_W; bit_idx = bit_idx + 1) begin
        row_by_sew[s][(bit_idx/elem_w)*field_w+bit_idx%elem_w] = addend_q[bit_idx];
      end
    end
    rows[PARTS] = s1_wide_i ? {64'd0, addend_q} : row_by_sew[s1_sew_i];

    // Add the rounding half and the sign constants
    for (s = 0; s < 4; s = s + 1) begin
      field_w = 16 << s;
      row_by_sew[s] = {ACC_W{1'b0}};
      for (k = 0; k < ACC_W; k = k + field_w) begin
        row_by_sew[s][k+field_w/2-2] = 1'b1;
      end
    end
    rows[PARTS+1] = s1_round_i ? row_by_sew[s1_sew_i] : {ACC_W{1'b0}};
    case (s1_sew_i)
      2'd3: rows[PARTS+2] = SIGN_FIX_E64;
      2'd2: rows[PARTS+2] = SIGN_FIX_E32;
      default: rows[PARTS+2] = {ACC_W{1'b0}};
    endcase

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

  // Compress the rows to two with 3:2 counters
  reg [ACC_W-1:0] tree[0:LEVELS][0:ROWS-1];
  integer count;
  integer next;
  integer group;
  reg [ACC_W-2:0] majority;

  always @* begin
    for (level = 0; level <= LEVELS; level = level + 1) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        tree[level][r] = {ACC_W{1'b0}};
      end
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      tree[0][r] = rows[r];
    end
    count = ROWS;
    for (level = 0; level < LEVELS; level = level + 1) begin
      next = 0;
      for (group = 0; group < ROWS; group = group + 3) begin
        if (group + 2 < count) begin
          tree[level+1][next] = tree[level][group] ^ tree[level][group+1] ^ tree[level][group+2];
          majority = tree[level][group][ACC_W-2:0] & tree[level][group+1][ACC_W-2:0] |
                     tree[level][group][ACC_W-2:0] & tree[level][group+2][ACC_W-2:0] |
                     tree[level][group+1][ACC_W-2:0] & tree[level][group+2][ACC_W-2:0];
          tree[level+1][next+1] = {majority, 1'b0} & ~kill;
          next = next + 2;
        end else begin
          for (r = group; r < count; r = r + 1) begin
            tree[level+1][next] = tree[level][r];
            next = next + 1;
          end
        end
      end
      count = next;
    end
  end

  reg [ACC_W-1:0] sum_q;
  reg [ACC_W-1:0] carry_q;

  always @(posedge clk_i) begin
    if (s2_en_i) begin
      sum_q   <= tree[LEVELS][0];
      carry_q <= tree[LEVELS][1];
    end
  end

  // Add each 16-bit segment for both carry-ins
  reg [16:0] segment_sum0[0:7];
  reg [16:0] segment_sum1[0:7];

  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      segment_sum0[k] = {1'b0, sum_q[16*k+:16]} + {1'b0, carry_q[16*k+:16]};
      segment_sum1[k] = {1'b0, sum_q[16*k+:16]} + {1'b0, carry_q[16*k+:16]} + 17'd1;
    end
  end

  reg [ACC_W-1:0] sum0_q;
  reg [ACC_W-1:0] sum1_q;
  reg [7:0] carry0_q;
  reg [7:0] carry1_q;

  always @(posedge clk_i) begin
    if (s3_en_i) begin
      for (k = 0; k < 8; k = k + 1) begin
        sum0_q[16*k+:16] <= segment_sum0[k][15:0];
        sum1_q[16*k+:16] <= segment_sum1[k][15:0];
        carry0_q[k] <= segment_sum0[k][16];
        carry1_q[k] <= segment_sum1[k][16];
      end
    end
  end

  // Select the segments, passing carries only inside a field
  reg [ACC_W-1:0] acc;
  reg carry_in;

  always @* begin
    carry_in = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      acc[16*k+:16] = carry_in ? sum1_q[16*k+:16] : sum0_q[16*k+:16];
      case (s3_sew_i)
        2'd3: carry_in = carry_in ? carry1_q[k] : carry0_q[k];
        2'd2: carry_in = (k % 4 != 3) && (carry_in ? carry1_q[k] : carry0_q[k]);
        2'd1: carry_in = (k % 2 != 1) && (carry_in ? carry1_q[k] : carry0_q[k]);
        default: carry_in = 1'b0;
      endcase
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
          low_by_sew[s][out_w*k+bit_idx] = acc[base+bit_idx] ^ s3_invert_i;
          high_by_sew[s][out_w*k+bit_idx] = acc[base+out_w+bit_idx];
          quotient[bit_idx] = acc[base+out_w-1+bit_idx];
          if (bit_idx < out_w - 1 && acc[base+bit_idx]) begin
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
        overflow = acc[base+out_field_w-1] ^ acc[base+out_field_w-2];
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
        MODE_WIDE: data_q <= acc[LANE_W-1:0];
        MODE_SMUL: data_q <= smul_by_sew[s3_sew_i];
        default:   data_q <= low_by_sew[s3_sew_i];
      endcase
      sat_q <= (s3_mode_i == MODE_SMUL) ? sat_by_sew[s3_sew_i] : 8'd0;
    end
  end

  assign data_o = data_q;
  assign sat_o  = sat_q;

endmodule
