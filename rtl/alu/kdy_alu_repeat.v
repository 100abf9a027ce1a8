// Integer pipe scalar repeat

module kdy_alu_repeat (
    scalar_i,
    sew_i,
    extend_i,
    signed_i,
    data_o
);

  `include "kdy_cfg.vh"

  input wire [KDY_ELEN-1:0] scalar_i;
  input wire [1:0] sew_i;
  input wire extend_i;
  input wire signed_i;
  output reg [KDY_DLEN-1:0] data_o;

  // Extend a narrow scalar to the lane SEW first
  reg [63:0] scalar_wide;

  always @* begin
    scalar_wide = scalar_i;
    if (extend_i) begin
      case (sew_i)
        2'd1: scalar_wide = {{56{signed_i & scalar_i[7]}}, scalar_i[7:0]};
        2'd2: scalar_wide = {{48{signed_i & scalar_i[15]}}, scalar_i[15:0]};
        default: scalar_wide = {{32{signed_i & scalar_i[31]}}, scalar_i[31:0]};
      endcase
    end
  end

  // Repeat it over every element of the EG
  always @* begin
    case (sew_i)
      2'd0: data_o = {16{scalar_wide[7:0]}};
      2'd1: data_o = {8{scalar_wide[15:0]}};
      2'd2: data_o = {4{scalar_wide[31:0]}};
      default: data_o = {2{scalar_wide}};
    endcase
  end

endmodule
