// Prefetch target generation

module kdy_pfu_gen (
    clk_i,
    rst_ni,
    gen_cancel_i,
    gen_start_i,
    gen_steady_i,
    gen_dist_i,
    gen_stride_i,
    gen_last_i,
    gen_ext_i,
    gen_offset_i,
    gen_base_line_i,
    gen_xlate_i,
    gen_hold_i,
    gen_push_o,
    gen_push_va_o,
    gen_push_ok_o,
    gen_busy_o
);

  `include "kdy_cfg.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire gen_cancel_i;
  input wire gen_start_i;
  input wire gen_steady_i;
  input wire [KDY_PF_DIST_W-1:0] gen_dist_i;
  input wire [KDY_PF_STRIDE_W-1:0] gen_stride_i;
  input wire [KDY_PF_LEN_W-2:0] gen_last_i;
  input wire [KDY_PF_LEN_W-2:0] gen_ext_i;
  input wire [5:0] gen_offset_i;
  input wire [KDY_PF_VLINE_W-1:0] gen_base_line_i;
  input wire gen_xlate_i;
  input wire gen_hold_i;
  output wire gen_push_o;
  output wire [KDY_LINE_W-1:0] gen_push_va_o;
  output wire gen_push_ok_o;
  output wire gen_busy_o;

  // Byte offsets from the training line reach four strides and a footprint
  localparam OFF_W = KDY_PF_STRIDE_W + 3;
  localparam REL_W = OFF_W - 6;
  localparam LOW_W = 32;
  localparam HIGH_W = KDY_PF_VLINE_W - LOW_W;
  localparam K_W = KDY_PF_DIST_W + 1;

  // Walk state
  reg walk_q;
  reg steady_q;
  reg [K_W-1:0] k_q;
  reg [OFF_W-1:0] start_q;
  reg [REL_W-1:0] line_q;
  reg [REL_W-1:0] prev_lo_q;
  reg [REL_W-1:0] prev_hi_q;
  reg [KDY_PF_LEN_W-1:0] reach_q;


  // Widen the stride and the footprint figures. Stride, length and distance stay
  // steady during a walk, because only a new event or a flush changes them, and
  // both end the walk.
  wire [OFF_W-1:0] stride = {
    {(OFF_W - KDY_PF_STRIDE_W) {gen_stride_i[KDY_PF_STRIDE_W-1]}}, gen_stride_i
  };
  wire [OFF_W-1:0] last = {{(OFF_W - KDY_PF_LEN_W + 1) {1'b0}}, gen_last_i};
  wire [K_W-1:0] k_last = {1'b0, gen_dist_i} + 1'b1;

  // Waive the byte bits of the sums, of which only the line is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OFF_W-1:0] end_byte = start_q + last;
  wire [OFF_W-1:0] prev_end = start_q + {{(OFF_W - KDY_PF_LEN_W) {1'b0}}, reach_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // Filter the current line against footprint k - 1. Footprint k - 1 lies between the
  // training footprint and footprint k, so it holds every line that the two share,
  // and the training footprint needs no test of its own.
  wire in_prev = ($signed(line_q) >= $signed(prev_lo_q)) && ($signed(line_q) <= $signed(prev_hi_q));
  wire below = steady_q ? (k_q < k_last) : (k_q == {K_W{1'b0}});
  wire step = walk_q && !gen_hold_i;
  wire emit = step && !below && !in_prev && !gen_cancel_i;

  // Step to the next footprint after its last line, or at once below the first one
  wire footprint_end = below || (line_q == end_byte[OFF_W-1:6]);
  wire [OFF_W-1:0] next_start = start_q + stride;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
    end else if (gen_cancel_i) begin
      walk_q <= 1'b0;
    end else if (gen_start_i) begin
      walk_q <= 1'b1;
    end else if (step && footprint_end && (k_q == k_last)) begin
      walk_q <= 1'b0;
    end
  end

  // Hold the walk without reset, because walk_q qualifies it. The filter of a
  // footprint reaches the end of the previous one, widened by the extension.
  always @(posedge clk_i) begin
    if (gen_start_i) begin
      steady_q <= gen_steady_i;
      k_q      <= {K_W{1'b0}};
      start_q  <= {{(OFF_W - 6) {1'b0}}, gen_offset_i};
      line_q   <= {REL_W{1'b0}};
      reach_q  <= {1'b0, gen_last_i} + {1'b0, gen_ext_i};
    end else if (step && footprint_end) begin
      k_q       <= k_q + 1'b1;
      start_q   <= next_start;
      line_q    <= next_start[OFF_W-1:6];
      prev_lo_q <= start_q[OFF_W-1:6];
      prev_hi_q <= prev_end[OFF_W-1:6];
    end else if (step) begin
      line_q <= line_q + 1'b1;
    end
  end

  // Add the low half of the line address, and keep the carry or borrow for the high half
  wire [LOW_W:0] low_sum = {1'b0, gen_base_line_i[LOW_W-1:0]} +
                           {1'b0, {(LOW_W - REL_W) {line_q[REL_W-1]}}, line_q};
  wire low_carry = low_sum[LOW_W];
  wire high_inc = low_carry && !line_q[REL_W-1];
  wire high_dec = !low_carry && line_q[REL_W-1];

  // Classify the upper bits without adding them. The high half of the line number
  // is the training line's plus the carry or borrow, and the base stays through the
  // walk, so the tests read it directly. With translation the line must be
  // canonical for Sv39, and without it the address must lie below 2^40.
  localparam PA_HIGH_W = KDY_PA_W - 6 - LOW_W;
  wire [PA_HIGH_W-1:0] base_pa = gen_base_line_i[LOW_W+:PA_HIGH_W];
  wire [HIGH_W-PA_HIGH_W-1:0] base_upper = gen_base_line_i[KDY_PF_VLINE_W-1:LOW_W+PA_HIGH_W];
  wire upper_zero = !(|base_upper);
  wire upper_ones = &base_upper;
  wire upper_one = (base_upper == {{(HIGH_W - PA_HIGH_W - 1) {1'b0}}, 1'b1});
  wire pa_zero = !(|base_pa);
  wire pa_ones = &base_pa;

  reg canonical;
  reg below_pa;
  always @* begin
    if (high_inc) begin
      canonical = upper_ones && base_pa[PA_HIGH_W-1];
      below_pa  = (upper_zero && !pa_ones) || (upper_ones && pa_ones);
    end else if (high_dec) begin
      canonical = upper_zero && !base_pa[PA_HIGH_W-1];
      below_pa  = (upper_zero && !pa_zero) || (upper_one && pa_zero);
    end else begin
      canonical = (upper_zero && pa_zero) || (upper_ones && pa_ones);
      below_pa  = upper_zero;
    end
  end

  wire [PA_HIGH_W-1:0] pa_high = base_pa + {high_dec, high_inc | high_dec};

  // Push each line in the cycle that emits it
  assign gen_push_o    = emit;
  assign gen_push_va_o = {pa_high, low_sum[LOW_W-1:0]};
  assign gen_push_ok_o = gen_xlate_i ? canonical : below_pa;
  assign gen_busy_o    = walk_q;

endmodule
