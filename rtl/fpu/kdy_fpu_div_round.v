// FP divide rounding and packing

module kdy_fpu_div_round (
    dbl_i,
    rm_i,
    sign_i,
    mant_i,
    sticky_i,
    exp_i,
    huge_i,
    below_min_i,
    res_o,
    flags_o
);

  // RISC-V rounding modes
  localparam [2:0] RM_RNE = 3'd0;
  localparam [2:0] RM_RTZ = 3'd1;
  localparam [2:0] RM_RDN = 3'd2;
  localparam [2:0] RM_RUP = 3'd3;
  localparam [2:0] RM_RMM = 3'd4;

  input wire dbl_i;
  input wire [2:0] rm_i;
  input wire sign_i;
  input wire [52:0] mant_i;
  input wire sticky_i;
  input wire [10:0] exp_i;
  input wire huge_i;
  input wire below_min_i;
  output reg [63:0] res_o;
  output wire [4:0] flags_o;

  function round_up;
    input [2:0] rm;
    input sign;
    input lsb;
    input round;
    input sticky;
    begin
      case (rm)
        RM_RNE:  round_up = round & (sticky | lsb);
        RM_RTZ:  round_up = 1'b0;
        RM_RDN:  round_up = sign & (round | sticky);
        RM_RUP:  round_up = ~sign & (round | sticky);
        RM_RMM:  round_up = round;
        default: round_up = 1'b0;
      endcase
    end
  endfunction

  // Pick the last kept bit, the round bit and the sticky bit
  wire lsb = dbl_i ? mant_i[1] : mant_i[30];
  wire round = dbl_i ? mant_i[0] : mant_i[29];
  wire sticky = dbl_i ? sticky_i : (sticky_i | (mant_i[28:0] != 29'd0));
  wire increment = round_up(rm_i, sign_i, lsb, round, sticky);

  // Round in the packed form so a carry moves into the exponent
  wire [62:0] packed_double = {exp_i, mant_i[52:1]} + {62'd0, increment};
  wire [30:0] packed_single = {exp_i[7:0], mant_i[52:30]} + {30'd0, increment};
  wire overflow = huge_i | (dbl_i ? (packed_double[62:52] == 11'h7ff) :
                                    (packed_single[30:23] == 8'hff));

  // Overflow goes to infinity or to the largest finite value
  wire to_inf = (rm_i == RM_RNE) | (rm_i == RM_RMM) | ((rm_i == RM_RDN) & sign_i) |
                ((rm_i == RM_RUP) & ~sign_i);

  always @* begin
    if (dbl_i) begin
      if (overflow) begin
        res_o = to_inf ? {sign_i, 11'h7ff, 52'd0} : {sign_i, 11'h7fe, {52{1'b1}}};
      end else begin
        res_o = {sign_i, packed_double};
      end
    end else begin
      if (overflow) begin
        res_o = to_inf ? {32'd0, sign_i, 8'hff, 23'd0} : {32'd0, sign_i, 8'hfe, {23{1'b1}}};
      end else begin
        res_o = {32'd0, sign_i, packed_single};
      end
    end
  end

  // Tininess after rounding equals tininess before it here. A quotient of two
  // p-bit significands can't lie less than an ulp below a power of two
  // unless it is exact, and a square root is never tiny.
  wire tiny = below_min_i;
  wire inexact = round | sticky | overflow;

  assign flags_o = {1'b0, 1'b0, overflow, tiny & inexact, inexact};

endmodule
