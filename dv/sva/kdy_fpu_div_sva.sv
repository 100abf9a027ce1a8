// FP divide and square root checker

module kdy_fpu_div_sva #(
    parameter BOUND = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        fdiv_valid_i,
    input logic        fdiv_ready_o,
    input logic        fdiv_sqrt_i,
    input logic        fdiv_dbl_i,
    input logic        fdiv_half_i,
    input logic [ 2:0] fdiv_rm_i,
    input logic        fdiv_valid_o,
    input logic        fdiv_ready_i,
    input logic [63:0] fdiv_res_o,
    input logic [ 4:0] fdiv_flags_o
);

  wire accept = fdiv_valid_i && fdiv_ready_o;

  // One operation at a time
  a_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fdiv_ready_o && fdiv_valid_o));
  a_busy_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> !fdiv_ready_o);

  // A result waits, unchanged, for its taker
  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fdiv_valid_o && !fdiv_ready_i |=>
                   fdiv_valid_o && $stable(
      fdiv_res_o
  ) && $stable(
      fdiv_flags_o
  ));
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_valid_o |-> !$isunknown(
      fdiv_res_o
  ) && !$isunknown(
      fdiv_flags_o
  ));
  a_free_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fdiv_valid_o && fdiv_ready_i |=> fdiv_ready_o);

  // Every operation finishes within the bound
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> ##[1:BOUND] fdiv_valid_o);

  // Requests carry known controls and a RISC-V static rounding mode
  a_known_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      fdiv_valid_i
  ) && !$isunknown(
      fdiv_ready_i
  ) && (fdiv_valid_i -> !$isunknown(
      {fdiv_sqrt_i, fdiv_dbl_i, fdiv_half_i, fdiv_rm_i}
  )));
  a_one_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_valid_i |-> !(fdiv_dbl_i && fdiv_half_i));
  a_rounding_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_valid_i |-> fdiv_rm_i <= 3'd4);

  // Division and square root never raise divide-by-zero together with another flag
  a_flag_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fdiv_valid_o && fdiv_flags_o[3] |-> fdiv_flags_o == 5'b01000);

endmodule

bind kdy_fpu_div kdy_fpu_div_sva u_fpu_div_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fdiv_valid_i(fdiv_valid_i),
    .fdiv_ready_o(fdiv_ready_o),
    .fdiv_sqrt_i(fdiv_sqrt_i),
    .fdiv_dbl_i(fdiv_dbl_i),
    .fdiv_half_i(fdiv_half_i),
    .fdiv_rm_i(fdiv_rm_i),
    .fdiv_valid_o(fdiv_valid_o),
    .fdiv_ready_i(fdiv_ready_i),
    .fdiv_res_o(fdiv_res_o),
    .fdiv_flags_o(fdiv_flags_o)
);
