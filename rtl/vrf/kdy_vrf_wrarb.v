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
  output reg [EXE-1:0] exe_gnt_o;
  output wire ldu_gnt_o;

  reg     [  EXE-1:0] last_q;
  reg     [  EXE-1:0] pick;
  reg                 found;
  reg     [AGE_W-1:0] age_q;
  integer             offset;
  integer             cand;

  // Let the load unit win once it has lost AGE times in a row
  assign ldu_gnt_o = ldu_req_i & (~(|exe_req_i) | (age_q >= AGE[AGE_W-1:0]));

  // Rotate among the execution pipes, starting after the last winner
  always @* begin
    pick  = {EXE{1'b0}};
    found = 1'b0;
    for (offset = 1; offset <= EXE; offset = offset + 1) begin
      for (cand = 0; cand < EXE; cand = cand + 1) begin
        if (!found && last_q[(cand+EXE-offset)%EXE] && exe_req_i[cand]) begin
          pick[cand] = 1'b1;
          found      = 1'b1;
        end
      end
    end
    exe_gnt_o = ldu_gnt_o ? {EXE{1'b0}} : pick;
  end

  // Remember the last execution winner as a one-hot pointer
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= {1'b1, {(EXE - 1) {1'b0}}};
    end else if (|exe_gnt_o) begin
      last_q <= exe_gnt_o;
    end
  end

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
