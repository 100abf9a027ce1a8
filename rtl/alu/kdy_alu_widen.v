// Integer pipe operand widening

module kdy_alu_widen (
    a_i,
    b_i,
    scalar_i,
    vv_i,
    sew_i,
    a_log_i,
    a_signed_i,
    a_part_i,
    b_half_i,
    b_signed_i,
    b_part_i,
    a_o,
    b_o
);

  `include "kdy_cfg.vh"

  input wire [KDY_DLEN-1:0] a_i;
  input wire [KDY_DLEN-1:0] b_i;
  input wire [KDY_DLEN-1:0] scalar_i;
  input wire vv_i;
  input wire [1:0] sew_i;
  input wire [1:0] a_log_i;
  input wire a_signed_i;
  input wire [2:0] a_part_i;
  input wire b_half_i;
  input wire b_signed_i;
  input wire b_part_i;
  output reg [KDY_DLEN-1:0] a_o;
  output reg [KDY_DLEN-1:0] b_o;

  integer lane;
  integer elem;

  // Extend the narrow elements of one 64-bit slice to the lane SEW
  function [127:0] extend;
    input [63:0] bits;
    input [1:0] factor_log;
    input [1:0] sew;
    input sign;
    reg [127:0] wide;
    begin
      wide = 128'd0;
      for (lane = 0; lane < 2; lane = lane + 1) begin
        case ({
          factor_log, sew
        })
          {
            2'd1, 2'd1
          } : begin
            for (elem = 0; elem < 4; elem = elem + 1) begin
              wide[64*lane+16*elem+:16] = {
                {8{sign & bits[32*lane+8*elem+7]}}, bits[32*lane+8*elem+:8]
              };
            end
          end
          {
            2'd1, 2'd2
          } : begin
            for (elem = 0; elem < 2; elem = elem + 1) begin
              wide[64*lane+32*elem+:32] = {
                {16{sign & bits[32*lane+16*elem+15]}}, bits[32*lane+16*elem+:16]
              };
            end
          end
          {
            2'd1, 2'd3
          } : begin
            wide[64*lane+:64] = {{32{sign & bits[32*lane+31]}}, bits[32*lane+:32]};
          end
          {
            2'd2, 2'd2
          } : begin
            for (elem = 0; elem < 2; elem = elem + 1) begin
              wide[64*lane+32*elem+:32] = {
                {24{sign & bits[16*lane+8*elem+7]}}, bits[16*lane+8*elem+:8]
              };
            end
          end
          {
            2'd2, 2'd3
          } : begin
            wide[64*lane+:64] = {{48{sign & bits[16*lane+15]}}, bits[16*lane+:16]};
          end
          {
            2'd3, 2'd3
          } : begin
            wide[64*lane+:64] = {{56{sign & bits[8*lane+7]}}, bits[8*lane+:8]};
          end
          default: wide[64*lane+:64] = 64'd0;
        endcase
      end
      extend = wide;
    end
  endfunction

  // Pick the part of vs2 that feeds this micro-op
  reg [63:0] a_slice;

  always @* begin
    case (a_log_i)
      2'd1: a_slice = a_part_i[0] ? a_i[127:64] : a_i[63:0];
      2'd2: a_slice = {32'd0, a_i[32*a_part_i[1:0]+:32]};
      default: a_slice = {48'd0, a_i[16*a_part_i+:16]};
    endcase
    a_o = (a_log_i == 2'd0) ? a_i : extend(a_slice, a_log_i, sew_i, a_signed_i);
  end

  // Pick the second operand
  always @* begin
    if (vv_i) begin
      if (b_half_i) begin
        b_o = extend(b_part_i ? b_i[127:64] : b_i[63:0], 2'd1, sew_i, b_signed_i);
      end else begin
        b_o = b_i;
      end
    end else begin
      b_o = scalar_i;
    end
  end

endmodule
