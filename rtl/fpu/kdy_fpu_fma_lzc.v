// FMA leading-zero count

module kdy_fpu_fma_lzc (
    data_i,
    count_o
);

  parameter WIDTH = 53;
  parameter COUNT_W = 6;

  // Round up to a power of two with one spare bit for the stop marker
  localparam LEVELS = clog2(WIDTH + 1);
  localparam PADDED = 1 << LEVELS;

  input wire [WIDTH-1:0] data_i;
  output wire [COUNT_W-1:0] count_o;

  function integer clog2;
    input integer value;
    integer remain;
    begin
      clog2  = 0;
      remain = value - 1;
      while (remain > 0) begin
        clog2  = clog2 + 1;
        remain = remain >> 1;
      end
    end
  endfunction

  // Pad below the data with a one, so an all-zero input counts WIDTH
  wire [PADDED-1:0] padded;
  assign padded = {data_i, 1'b1, {(PADDED - WIDTH - 1) {1'b0}}};

  // Merge pairs of nodes, upper half first
  // Node n of level l covers 2^l bits, and found marks a one in that span.
  wire [PADDED-1:0] found[0:LEVELS];
  wire [PADDED*LEVELS-1:0] count[0:LEVELS];

  genvar level;
  genvar node;
  generate
    for (node = 0; node < PADDED; node = node + 1) begin : g_leaf
      assign found[0][node] = padded[PADDED-1-node];
    end
    assign count[0] = {(PADDED * LEVELS) {1'b0}};

    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = PADDED >> level;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire upper_found = found[level-1][2*node];
        wire lower_found = found[level-1][2*node+1];
        wire [LEVELS-1:0] upper_count = count[level-1][2*node*LEVELS+:LEVELS];
        wire [LEVELS-1:0] lower_count = count[level-1][(2*node+1)*LEVELS+:LEVELS];
        assign found[level][node] = upper_found | lower_found;
        assign count[level][node*LEVELS+:LEVELS] =
            upper_found ? upper_count : (lower_count | ({{(LEVELS - 1) {1'b0}}, 1'b1} << (level - 1)));
      end
      assign found[level][PADDED-1:NODES] = {(PADDED - NODES) {1'b0}};
      assign count[level][PADDED*LEVELS-1:NODES*LEVELS] = {((PADDED - NODES) * LEVELS) {1'b0}};
    end
  endgenerate

  assign count_o = count[LEVELS][COUNT_W-1:0];

endmodule
