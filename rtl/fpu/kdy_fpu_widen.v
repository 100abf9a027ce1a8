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

  // Count the leading zeros of a subnormal fraction in a tree
  wire [31:0] padded = {frac, 9'd0};
  reg [15:0] lz1_zero;
  reg [15:0] lz1_count;
  reg [7:0] lz2_zero;
  reg [15:0] lz2_count;
  reg [3:0] lz3_zero;
  reg [11:0] lz3_count;
  reg [1:0] lz4_zero;
  reg [7:0] lz4_count;
  integer group;

  always @* begin
    for (group = 0; group < 16; group = group + 1) begin
      lz1_zero[group]  = ~padded[2*group+1] & ~padded[2*group];
      lz1_count[group] = ~padded[2*group+1];
    end
    for (group = 0; group < 8; group = group + 1) begin
      lz2_zero[group] = lz1_zero[2*group+1] & lz1_zero[2*group];
      lz2_count[2*group+:2] = lz1_zero[2*group+1] ? {1'b1, lz1_count[2*group]} :
                                                    {1'b0, lz1_count[2*group+1]};
    end
    for (group = 0; group < 4; group = group + 1) begin
      lz3_zero[group] = lz2_zero[2*group+1] & lz2_zero[2*group];
      lz3_count[3*group+:3] = lz2_zero[2*group+1] ? {1'b1, lz2_count[4*group+:2]} :
                                                    {1'b0, lz2_count[4*group+2+:2]};
    end
    for (group = 0; group < 2; group = group + 1) begin
      lz4_zero[group] = lz3_zero[2*group+1] & lz3_zero[2*group];
      lz4_count[4*group+:4] = lz3_zero[2*group+1] ? {1'b1, lz3_count[6*group+:3]} :
                                                    {1'b0, lz3_count[6*group+3+:3]};
    end
  end

  wire [4:0] lead = lz4_zero[1] ? {1'b1, lz4_count[3:0]} : {1'b0, lz4_count[7:4]};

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

  // The zero fraction takes another branch, and the padding is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, lz4_zero[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
