// Register file write arbiter

module kdy_vrf_wrarb #(
    parameter AGE   = 3,
    parameter AGE_W = 2
) (
    clk_i,
    rst_ni,
    alu_req_i,
    ldu_req_i,
    alu_gnt_o,
    ldu_gnt_o
);

  input wire clk_i;
  input wire rst_ni;
  input wire alu_req_i;
  input wire ldu_req_i;
  output wire alu_gnt_o;
  output wire ldu_gnt_o;

  reg [AGE_W-1:0] age_q;

  // Let the load unit win once it has lost AGE times in a row
  assign ldu_gnt_o = ldu_req_i & (~alu_req_i | (age_q >= AGE[AGE_W-1:0]));
  assign alu_gnt_o = alu_req_i & ~ldu_gnt_o;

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
