// Register file read arbiter

module kdy_vrf_rdarb #(
    parameter PORTS = 4,
    parameter PTR_W = 2
) (
    clk_i,
    rst_ni,
    req_i,
    gnt_o
);

  input wire clk_i;
  input wire rst_ni;
  input wire [PORTS-1:0] req_i;
  output reg [PORTS-1:0] gnt_o;

  reg     [PTR_W-1:0] last_q;
  reg     [PTR_W-1:0] winner;
  reg                 found;
  integer             offset;
  integer             cand;
  integer             port;

  // Pick the first request after the last winner
  always @* begin
    gnt_o  = {PORTS{1'b0}};
    winner = last_q;
    found  = 1'b0;
    for (offset = 1; offset <= PORTS; offset = offset + 1) begin
      cand = {{(32 - PTR_W) {1'b0}}, last_q} + offset;
      if (cand >= PORTS) begin
        cand = cand - PORTS;
      end
      for (port = 0; port < PORTS; port = port + 1) begin
        if (!found && port == cand && req_i[port]) begin
          gnt_o[port] = 1'b1;
          winner      = cand[PTR_W-1:0];
          found       = 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= PORTS[PTR_W-1:0] - 1'b1;
    end else if (found) begin
      last_q <= winner;
    end
  end

endmodule
