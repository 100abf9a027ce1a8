// Multiplier checker

module kdy_mul_sva #(
    parameter LAT = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         mul_valid_i,
    input logic         mul_hold_i,
    input logic         mul_valid_o,
    input logic [127:0] mul_data_o,
    input logic [ 15:0] mul_sat_o,
    input logic [  3:0] mul_op_i,
    input logic [  1:0] mul_sew_i
);

  // Track issues through the moving cycles
  logic [LAT-1:0] issued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued <= '0;
    end else if (!mul_hold_i) begin
      issued <= {issued[LAT-2:0], mul_valid_i};
    end
  end

  // Each result leaves after exactly the fixed number of moving cycles
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid_o == issued[LAT-1]);

  // A held result stays put
  a_hold_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_hold_i |=> $stable(mul_valid_o));
  a_hold_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_hold_i && mul_valid_o |=> $stable(
      mul_data_o
  ) && $stable(
      mul_sat_o
  ));

  // Results carry known values
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid_o |-> !$isunknown(
      mul_data_o
  ) && !$isunknown(
      mul_sat_o
  ));
  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      mul_valid_i
  ) && !$isunknown(
      mul_hold_i
  ));
  a_known_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid_i |-> !$isunknown(
      mul_op_i
  ) && !$isunknown(
      mul_sew_i
  ));

endmodule

bind kdy_mul kdy_mul_sva #(
    .LAT(KDY_MUL_LAT)
) u_mul_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mul_valid_i(mul_valid_i),
    .mul_hold_i(mul_hold_i),
    .mul_valid_o(mul_valid_o),
    .mul_data_o(mul_data_o),
    .mul_sat_o(mul_sat_o),
    .mul_op_i(mul_op_i),
    .mul_sew_i(mul_sew_i)
);
