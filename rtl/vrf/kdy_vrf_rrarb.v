// Register file round-robin arbiter

module kdy_vrf_rrarb #(
    parameter PORTS = 4
) (
    clk_i,
    rst_ni,
    req_i,
    gnt_o
);

  input wire clk_i;
  input wire rst_ni;
  input wire [PORTS-1:0] req_i;
  output wire [PORTS-1:0] gnt_o;

  // Ports above the last winner, which have the first turn
  reg     [PORTS-1:0] above_q;
  reg     [PORTS-1:0] below;
  reg     [PORTS-1:0] high_seen;
  reg     [PORTS-1:0] low_seen;
  integer             port;

  wire    [PORTS-1:0] high_req = req_i & above_q;
  wire                high_any = |high_req;

  // Find requests below each port, once among the masked ports and once among
  // all. Each bit is its own OR tree to keep a ripple through the ports off the path.
  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      below           = ~({PORTS{1'b1}} << port);
      high_seen[port] = |(high_req & below);
      low_seen[port]  = |(req_i & below);
    end
  end

  // Grant the lowest request, and mask the winner and every port below it
  wire [PORTS-1:0] high_gnt = high_req & ~high_seen;
  wire [PORTS-1:0] low_gnt = req_i & ~low_seen;
  wire [PORTS-1:0] above_next = high_any ? high_seen : low_seen;

  assign gnt_o = high_any ? high_gnt : low_gnt;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= {PORTS{1'b0}};
    end else if (|req_i) begin
      above_q <= above_next;
    end
  end

endmodule
