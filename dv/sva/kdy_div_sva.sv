// Divider checker

module kdy_div_sva #(
    parameter BOUND = 100
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         div_valid_i,
    input logic         div_ready_o,
    input logic [  1:0] div_sew_i,
    input logic         div_valid_o,
    input logic         div_ready_i,
    input logic [127:0] div_data_o
);

  wire accept = div_valid_i && div_ready_o;

  // One EG at a time
  a_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(div_ready_o && div_valid_o));
  a_busy_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> !div_ready_o);

  // A result waits, unchanged, for its taker
  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   div_valid_o && !div_ready_i |=> div_valid_o && $stable(
      div_data_o
  ));
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_valid_o |-> !$isunknown(div_data_o));
  a_free_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_valid_o && div_ready_i |=> div_ready_o);

  // Every EG finishes within the bound
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> ##[1:BOUND] div_valid_o);

  // Requests carry known controls
  a_known_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      div_valid_i
  ) && !$isunknown(
      div_ready_i
  ) && (div_valid_i -> !$isunknown(
      div_sew_i
  )));

endmodule

bind kdy_div kdy_div_sva u_div_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .div_valid_i(div_valid_i),
    .div_ready_o(div_ready_o),
    .div_sew_i(div_sew_i),
    .div_valid_o(div_valid_o),
    .div_ready_i(div_ready_i),
    .div_data_o(div_data_o)
);
