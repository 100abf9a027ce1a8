// Fixed-point rounding and saturation stage

module kdy_alu_round (
    clk_i,
    load_i,
    val_i,
    inc_i,
    sat_hi_i,
    sat_lo_i,
    act_i,
    sew_i,
    signed_i,
    clip_i,
    res_o,
    sat_o
);

  `include "kdy_cfg.vh"

  input wire clk_i;
  input wire load_i;
  input wire [KDY_DLEN-1:0] val_i;
  input wire [KDY_EG_BYTES-1:0] inc_i;
  input wire [KDY_EG_BYTES-1:0] sat_hi_i;
  input wire [KDY_EG_BYTES-1:0] sat_lo_i;
  input wire [KDY_EG_BYTES-1:0] act_i;
  input wire [1:0] sew_i;
  input wire signed_i;
  input wire clip_i;
  output reg [KDY_DLEN-1:0] res_o;
  output wire sat_o;

  localparam BYTES = KDY_EG_BYTES;

  // Stage registers
  reg [KDY_DLEN-1:0] val_q;
  reg [BYTES-1:0] inc_q;
  reg [BYTES-1:0] sat_hi_q;
  reg [BYTES-1:0] sat_lo_q;
  reg [BYTES-1:0] act_q;
  reg [1:0] sew_q;
  reg signed_q;
  reg clip_q;

  always @(posedge clk_i) begin
    if (load_i) begin
      val_q    <= val_i;
      inc_q    <= inc_i;
      sat_hi_q <= sat_hi_i;
      sat_lo_q <= sat_lo_i;
      act_q    <= act_i;
      sew_q    <= sew_i;
      signed_q <= signed_i;
      clip_q   <= clip_i;
    end
  end

  integer j;
  integer k;

  // Element layout per byte
  reg [3:0] elem_mask;
  reg [3:0] narrow_mask;
  reg [BYTES-1:0] byte_start;

  always @* begin
    elem_mask   = (4'd1 << sew_q) - 4'd1;
    narrow_mask = elem_mask >> 1;
    for (j = 0; j < BYTES; j = j + 1) begin
      byte_start[j] = ((j[3:0] & elem_mask) == 4'd0);
    end
  end

  // Add the rounding increment at the bottom of each element
  reg [143:0] inc_x;
  reg [143:0] inc_y;
  reg [144:0] inc_sum;
  reg [KDY_DLEN-1:0] rounded;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      inc_x[9*j]      = byte_start[j] ? inc_q[j] : 1'b1;
      inc_y[9*j]      = byte_start[j] ? inc_q[j] : 1'b0;
      inc_x[9*j+1+:8] = val_q[8*j+:8];
      inc_y[9*j+1+:8] = 8'd0;
    end
    inc_sum = {1'b0, inc_x} + {1'b0, inc_y};
    for (j = 0; j < BYTES; j = j + 1) begin
      rounded[8*j+:8] = inc_sum[9*j+1+:8];
    end
  end

  // Check the narrow range of a clip. The low half of each wide element is
  // kept, and its upper half must repeat the narrow sign, or be zero when
  // unsigned.
  reg [BYTES-1:0] clip_hi;
  reg [BYTES-1:0] clip_lo;
  reg [3:0] base;
  reg [3:0] narrow_top;
  reg [3:0] wide_top;
  reg narrow_sign;
  reg wide_sign;
  reg out_of_range;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      base = j[3:0] & ~elem_mask;
      narrow_top = base | narrow_mask;
      wide_top = base | elem_mask;
      narrow_sign = rounded[{narrow_top, 3'd7}];
      wide_sign = rounded[{wide_top, 3'd7}];
      out_of_range = 1'b0;
      for (k = 0; k < BYTES; k = k + 1) begin
        if (((k[3:0] & ~elem_mask) == base) && ((k[3:0] & elem_mask) > narrow_mask)) begin
          if (rounded[8*k+:8] != {8{signed_q & narrow_sign}}) out_of_range = 1'b1;
        end
      end
      clip_hi[j] = clip_q & out_of_range & ~(signed_q & wide_sign);
      clip_lo[j] = clip_q & out_of_range & signed_q & wide_sign;
    end
  end

  // Replace saturated elements by the limit of their result width
  reg [BYTES-1:0] hi;
  reg [BYTES-1:0] lo;
  reg [3:0] limit_mask;
  reg limit_top;

  always @* begin
    hi = sat_hi_q | clip_hi;
    lo = sat_lo_q | clip_lo;
    limit_mask = clip_q ? narrow_mask : elem_mask;
    for (j = 0; j < BYTES; j = j + 1) begin
      limit_top = ((j[3:0] & limit_mask) == limit_mask);
      if (hi[j]) begin
        res_o[8*j+:8] = (signed_q & limit_top) ? 8'h7f : 8'hff;
      end else if (lo[j]) begin
        res_o[8*j+:8] = (signed_q & limit_top) ? 8'h80 : 8'h00;
      end else begin
        res_o[8*j+:8] = rounded[8*j+:8];
      end
    end
  end

  assign sat_o = |((hi | lo) & act_q);

endmodule
