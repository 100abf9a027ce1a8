// FMA carry prefix tree

module kdy_fpu_fma_prefix (
    gen_i,
    prop_i,
    gen_o,
    prop_o
);

  parameter WIDTH = 161;

  // DOWN 0 groups each bit with the bits below it, and DOWN 1 with the bits
  // above it
  parameter DOWN = 0;

  localparam LEVELS = clog2(WIDTH);
  localparam STEPS = 2 * LEVELS;

  input wire [WIDTH-1:0] gen_i;
  input wire [WIDTH-1:0] prop_i;
  output wire [WIDTH-1:0] gen_o;
  output wire [WIDTH-1:0] prop_o;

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

  // Order the nodes from the start of the scan
  wire [WIDTH-1:0] group_gen [0:STEPS-1];
  wire [WIDTH-1:0] group_prop[0:STEPS-1];

  genvar step;
  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      localparam BIT = DOWN ? WIDTH - 1 - node : node;
      assign group_gen[0][node]  = gen_i[BIT];
      assign group_prop[0][node] = prop_i[BIT];
    end

    // Build a Brent-Kung tree, up and then back down
    // Up the tree a node closes a span of 2^step nodes, and down the tree it
    // fills the gap between two spans that the upward pass left open. The
    // depth stays logarithmic and no node drives more than two others.
    for (step = 1; step < STEPS; step = step + 1) begin : g_step
      localparam UP = (step <= LEVELS);
      localparam SPAN = UP ? (1 << step) : (1 << (STEPS - step));
      localparam REACH = SPAN / 2;

      for (node = 0; node < WIDTH; node = node + 1) begin : g_node
        localparam MERGE = UP ? ((node + 1) % SPAN == 0) :
                                (((node + 1) % SPAN == REACH) && (node >= SPAN));
        if (MERGE) begin : g_merge
          // Let the more significant group pass or absorb the other one
          wire high_gen = DOWN ? group_gen[step-1][node-REACH] : group_gen[step-1][node];
          wire high_prop = DOWN ? group_prop[step-1][node-REACH] : group_prop[step-1][node];
          wire low_gen = DOWN ? group_gen[step-1][node] : group_gen[step-1][node-REACH];
          assign group_gen[step][node] = high_gen | (high_prop & low_gen);
          assign group_prop[step][node] = group_prop[step-1][node] & group_prop[step-1][node-REACH];
        end else begin : g_pass
          assign group_gen[step][node]  = group_gen[step-1][node];
          assign group_prop[step][node] = group_prop[step-1][node];
        end
      end
    end

    for (node = 0; node < WIDTH; node = node + 1) begin : g_out
      localparam BIT = DOWN ? WIDTH - 1 - node : node;
      assign gen_o[BIT]  = group_gen[STEPS-1][node];
      assign prop_o[BIT] = group_prop[STEPS-1][node];
    end
  endgenerate

endmodule
