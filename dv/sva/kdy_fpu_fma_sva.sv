// FMA checker

module kdy_fpu_fma_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        fma_valid_i,
    input logic        fma_hold_i,
    input logic        fma_dbl_i,
    input logic        fma_half_i,
    input logic        fma_valid_o,
    input logic [63:0] fma_res_o,
    input logic [ 9:0] fma_flags_o
);

  wire accept = fma_valid_i && !fma_hold_i;
  wire deliver = fma_valid_o && !fma_hold_i;

  // Track the operations in flight and the format of each
  logic [4:0] model_valid;
  logic [4:0] model_dbl;
  logic [4:0] model_half;
  logic [2:0] in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid <= 5'd0;
      model_dbl   <= 5'd0;
      model_half  <= 5'd0;
      in_flight   <= 3'd0;
    end else if (!fma_hold_i) begin
      model_valid <= {model_valid[3:0], fma_valid_i};
      model_dbl   <= {model_dbl[3:0], fma_dbl_i};
      model_half  <= {model_half[3:0], fma_half_i & ~fma_dbl_i};
      in_flight   <= in_flight + 3'(accept) - 3'(deliver);
    end
  end

  // Deliver exactly five unheld cycles after acceptance
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept ##1 !fma_hold_i [* 4] |=> fma_valid_o);
  a_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !fma_valid_i && !fma_hold_i ##1 !fma_hold_i [* 4] |=> !fma_valid_o);
  a_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_valid_o == model_valid[4]);
  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= 3'd5);
  a_deliver_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_valid_o |-> in_flight != 3'd0);

  // Freeze the outputs under hold
  a_hold_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_hold_i |=> $stable(fma_valid_o));
  a_hold_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_hold_i && fma_valid_o |=> $stable(
      fma_res_o
  ) && $stable(
      fma_flags_o
  ));

  // Allow no divide-by-zero and only canonical NaNs
  a_no_dz :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o |-> !fma_flags_o[3] && !fma_flags_o[8]);
  a_dbl_high_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && model_dbl[4] |-> fma_flags_o[9:5] == 5'd0);
  a_nan_dbl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && model_dbl[4] && fma_res_o[62:52] == 11'h7ff && fma_res_o[51:0] != 52'd0
                   |-> fma_res_o == 64'h7ff8_0000_0000_0000);
  a_nan_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && !model_dbl[4] && fma_res_o[30:23] == 8'hff && fma_res_o[22:0] != 23'd0
                   |-> fma_res_o[31:0] == 32'h7fc0_0000);
  a_nan_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && !model_dbl[4] && fma_res_o[62:55] == 8'hff && fma_res_o[54:32] != 23'd0
                   |-> fma_res_o[63:32] == 32'h7fc0_0000);

  // Keep binary16 results in the low bits of each half, with canonical NaNs
  a_half_upper_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && model_half[4] |-> fma_res_o[31:16] == 16'd0 && fma_res_o[63:48] == 16'd0);
  a_nan_half_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && model_half[4] && fma_res_o[14:10] == 5'h1f && fma_res_o[9:0] != 10'd0
                   |-> fma_res_o[15:0] == 16'h7e00);
  a_nan_half_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && model_half[4] && fma_res_o[46:42] == 5'h1f && fma_res_o[41:32] != 10'd0
                   |-> fma_res_o[47:32] == 16'h7e00);

  // Require inexact with overflow and underflow
  a_flags_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && (fma_flags_o[2] || fma_flags_o[1]) |-> fma_flags_o[0]);
  a_flags_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fma_valid_o && (fma_flags_o[7] || fma_flags_o[6]) |-> fma_flags_o[5]);

endmodule

bind kdy_fpu_fma kdy_fpu_fma_sva u_kdy_fpu_fma_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fma_valid_i(fma_valid_i),
    .fma_hold_i (fma_hold_i),
    .fma_dbl_i  (fma_dbl_i),
    .fma_half_i (fma_half_i),
    .fma_valid_o(fma_valid_o),
    .fma_res_o  (fma_res_o),
    .fma_flags_o(fma_flags_o)
);
