// Register file write arbiter

module kdy_vrf_wrarb #(
    parameter EXE   = 3,
    parameter AGE   = 3,
    parameter AGE_W = 2
) (
    clk_i,
    rst_ni,
    exe_req_i,
    ldu_req_i,
    exe_gnt_o,
    ldu_gnt_o
);

  input wire clk_i;
  input wire rst_ni;
  input wire [EXE-1:0] exe_req_i;
  input wire ldu_req_i;
  output wire [EXE-1:0] exe_gnt_o;
  output wire ldu_gnt_o;

  reg [AGE_W-1:0] age_q;

  // Let the load unit win once it has lost AGE times in a row
  assign ldu_gnt_o = ldu_req_i & (~(|exe_req_i) | (age_q >= AGE[AGE_W-1:0]));

  // Rotate among the execution pipes. A cycle the load unit wins is hidden
  // from the rotation, so its turn order stays as it was.
  kdy_vrf_rrarb #(
      .PORTS(EXE)
  ) u_exe_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (exe_req_i & {EXE{~ldu_gnt_o}}),
      .gnt_o (exe_gnt_o)
  );

  // Count consecutive losses
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= {AGE_W{1'b0}};
    end else if (ldu_req_i && !ldu_gnt_o) begin
      age_q <= age_q + 1'b1;
    end else begin
      age_q <= {AGE_W{1'b0}};
    end
  end

endmodule
