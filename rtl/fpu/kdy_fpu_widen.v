// Exact binary32 to binary64 widening

module kdy_fpu_widen (
    widen_i,
    widen_o
);

  input wire [31:0] widen_i;
  output reg [63:0] widen_o;

  wire sign = widen_i[31];
  wire [7:0] exp = widen_i[30:23];
  wire [22:0] frac = widen_i[22:0];

  // Count the leading zeros of a subnormal fraction
  reg [4:0] lead;
  integer bit_idx;

  always @* begin
    lead = 5'd23;
    for (bit_idx = 0; bit_idx < 23; bit_idx = bit_idx + 1) begin
      if (frac[bit_idx]) lead = 5'd22 - bit_idx[4:0];
    end
  end

  wire [22:0] sub_frac = frac << (lead + 5'd1);

  // Keep NaN payloads as they are, so a signaling NaN stays signaling
  always @* begin
    if (exp == 8'hff) begin
      widen_o = {sign, 11'h7ff, frac, 29'd0};
    end else if (exp != 8'd0) begin
      widen_o = {sign, {3'd0, exp} + 11'd896, frac, 29'd0};
    end else if (frac == 23'd0) begin
      widen_o = {sign, 63'd0};
    end else begin
      widen_o = {sign, 11'd896 - {6'd0, lead}, sub_frac, 29'd0};
    end
  end

endmodule
