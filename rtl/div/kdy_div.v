// Integer divider

module kdy_div (
    clk_i,
    rst_ni,
    div_valid_i,
    div_ready_o,
    div_sew_i,
    div_signed_i,
    div_rem_i,
    div_active_i,
    div_a_i,
    div_b_i,
    div_valid_o,
    div_ready_i,
    div_data_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ELEMS = KDY_EG_BYTES;
  localparam ELEM_IDX_W = 4;
  localparam STEP_W = 5;
  localparam ELEN_BYTES = KDY_ELEN / 8;

  // Element walk
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_TRIPLE = 3'd2;
  localparam [2:0] ST_STEP = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  input wire clk_i;
  input wire rst_ni;
  input wire div_valid_i;
  output wire div_ready_o;
  input wire [1:0] div_sew_i;
  input wire div_signed_i;
  input wire div_rem_i;
  input wire [KDY_EG_BYTES-1:0] div_active_i;
  input wire [KDY_DLEN-1:0] div_a_i;
  input wire [KDY_DLEN-1:0] div_b_i;
  output wire div_valid_o;
  input wire div_ready_i;
  output wire [KDY_DLEN-1:0] div_data_o;

  integer e;
  integer bit_idx;

  reg [2:0] state_q;
  reg [ELEMS-1:0] pending_q;
  reg [STEP_W-1:0] step_q;
  reg [1:0] sew_q;
  reg signed_q;
  reg want_rem_q;
  reg [KDY_DLEN-1:0] a_q;
  reg [KDY_DLEN-1:0] b_q;

  wire accept = div_valid_i & div_ready_o;

  // Mark the elements whose first byte is active
  reg [ELEMS-1:0] active_elems;

  always @* begin
    active_elems = {ELEMS{1'b0}};
    for (e = 0; e < ELEMS; e = e + 1) begin
      case (div_sew_i)
        2'd0: active_elems[e] = div_active_i[e];
        2'd1: active_elems[e] = (e < 8) && div_active_i[2*(e%8)];
        2'd2: active_elems[e] = (e < 4) && div_active_i[4*(e%4)];
        default: active_elems[e] = (e < 2) && div_active_i[8*(e%2)];
      endcase
    end
  end

  // Pick the lowest pending element a cycle ahead of its load
  reg [ELEMS-1:0] pending_d;
  reg [ELEM_IDX_W-1:0] next_elem;
  reg [ELEM_IDX_W-1:0] pick_q;

  always @* begin
    pending_d = pending_q;
    if (accept) begin
      pending_d = active_elems;
    end else if (state_q == ST_LOAD) begin
      pending_d[pick_q] = 1'b0;
    end
    next_elem = {ELEM_IDX_W{1'b0}};
    for (e = ELEMS - 1; e >= 0; e = e - 1) begin
      if (pending_d[e]) begin
        next_elem = e[ELEM_IDX_W-1:0];
      end
    end
  end

  // Extract the dividend at the top and the sign-extended divisor
  reg [KDY_ELEN-1:0] dividend;
  reg [KDY_ELEN-1:0] divisor;

  always @* begin
    case (sew_q)
      2'd0: begin
        dividend = {a_q[8*pick_q+:8], 56'd0};
        divisor  = {{56{signed_q & b_q[8*pick_q+7]}}, b_q[8*pick_q+:8]};
      end
      2'd1: begin
        dividend = {a_q[16*pick_q[2:0]+:16], 48'd0};
        divisor  = {{48{signed_q & b_q[16*pick_q[2:0]+15]}}, b_q[16*pick_q[2:0]+:16]};
      end
      2'd2: begin
        dividend = {a_q[32*pick_q[1:0]+:32], 32'd0};
        divisor  = {{32{signed_q & b_q[32*pick_q[1:0]+31]}}, b_q[32*pick_q[1:0]+:32]};
      end
      default: begin
        dividend = a_q[64*pick_q[0]+:64];
        divisor  = b_q[64*pick_q[0]+:64];
      end
    endcase
  end

  // Take the divisor magnitude. The dividend is negated a cycle later in
  // place, because its low bits are zero and the top-aligned negation
  // equals the aligned magnitude.
  wire dividend_neg = signed_q & dividend[KDY_ELEN-1];
  wire divisor_neg = signed_q & divisor[KDY_ELEN-1];
  wire [KDY_ELEN-1:0] divisor_negated;

  kdy_arith_add #(
      .WIDTH(KDY_ELEN)
  ) u_negate_divisor (
      .a_i    (~divisor),
      .b_i    ({KDY_ELEN{1'b0}}),
      .carry_i(1'b1),
      .sum_o  (divisor_negated)
  );

  wire [KDY_ELEN-1:0] divisor_mag = divisor_neg ? divisor_negated : divisor;

  // Try three, two and one times the divisor in one radix-4 step
  reg [KDY_ELEN-1:0] part_rem_q;
  reg [KDY_ELEN-1:0] quo_q;
  reg [KDY_ELEN+1:0] dvs1_q;
  reg [KDY_ELEN+1:0] dvs3_q;
  reg quo_neg_q;
  reg rem_neg_q;
  reg by_zero_q;
  reg [ELEM_IDX_W-1:0] elem_q;

  wire [KDY_ELEN+1:0] trial = {part_rem_q, quo_q[KDY_ELEN-1-:2]};
  // A kept difference is below the divisor, so its top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KDY_ELEN+2:0] diff3;
  wire [KDY_ELEN+2:0] diff2;
  wire [KDY_ELEN+2:0] diff1;
  /* verilator lint_on UNUSEDSIGNAL */

  kdy_arith_add #(
      .WIDTH(KDY_ELEN + 3)
  ) u_try3 (
      .a_i    ({1'b0, trial}),
      .b_i    ({1'b1, ~dvs3_q}),
      .carry_i(1'b1),
      .sum_o  (diff3)
  );

  kdy_arith_add #(
      .WIDTH(KDY_ELEN + 3)
  ) u_try2 (
      .a_i    ({1'b0, trial}),
      .b_i    ({1'b1, ~dvs1_q[KDY_ELEN:0], 1'b1}),
      .carry_i(1'b1),
      .sum_o  (diff2)
  );

  kdy_arith_add #(
      .WIDTH(KDY_ELEN + 3)
  ) u_try1 (
      .a_i    ({1'b0, trial}),
      .b_i    ({1'b1, ~dvs1_q}),
      .carry_i(1'b1),
      .sum_o  (diff1)
  );

  // Select on the two-times difference first. The differences fall with
  // the multiple, so its sign alone splits the digits into {3, 2} and
  // {1, 0}, and every remainder bit passes two muxes after the signs.
  wire below3 = diff3[KDY_ELEN+2];
  wire below2 = diff2[KDY_ELEN+2];
  wire below1 = diff1[KDY_ELEN+2];
  wire [1:0] digit = {~below2, below2 ? ~below1 : ~below3};
  wire [KDY_ELEN-1:0] rem_high = below3 ? diff2[KDY_ELEN-1:0] : diff3[KDY_ELEN-1:0];
  wire [KDY_ELEN-1:0] rem_low = below1 ? trial[KDY_ELEN-1:0] : diff1[KDY_ELEN-1:0];
  wire [KDY_ELEN-1:0] rem_next = below2 ? rem_low : rem_high;

  reg [STEP_W-1:0] last_step;

  always @* begin
    case (sew_q)
      2'd0: last_step = 5'd3;
      2'd1: last_step = 5'd7;
      2'd2: last_step = 5'd15;
      default: last_step = 5'd31;
    endcase
  end

  wire step_done = (state_q == ST_STEP) && (step_q == last_step);

  wire [KDY_ELEN+1:0] triple;

  kdy_arith_add #(
      .WIDTH(KDY_ELEN + 2)
  ) u_triple (
      .a_i    (dvs1_q),
      .b_i    ({dvs1_q[KDY_ELEN:0], 1'b0}),
      .carry_i(1'b0),
      .sum_o  (triple)
  );

  // Walk the elements
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      pending_q  <= {ELEMS{1'b0}};
      pick_q     <= {ELEM_IDX_W{1'b0}};
      step_q     <= {STEP_W{1'b0}};
      sew_q      <= 2'd0;
      signed_q   <= 1'b0;
      want_rem_q <= 1'b0;
      elem_q     <= {ELEM_IDX_W{1'b0}};
    end else begin
      pending_q <= pending_d;
      pick_q    <= next_elem;
      case (state_q)
        ST_IDLE: begin
          if (accept) begin
            sew_q      <= div_sew_i;
            signed_q   <= div_signed_i;
            want_rem_q <= div_rem_i;
            state_q    <= (active_elems == {ELEMS{1'b0}}) ? ST_DONE : ST_LOAD;
          end
        end
        ST_LOAD: begin
          elem_q  <= pick_q;
          state_q <= ST_TRIPLE;
        end
        ST_TRIPLE: begin
          step_q  <= {STEP_W{1'b0}};
          state_q <= ST_STEP;
        end
        ST_STEP: begin
          step_q <= step_q + 1'b1;
          if (step_done) begin
            state_q <= (pending_q == {ELEMS{1'b0}}) ? ST_DRAIN : ST_LOAD;
          end
        end
        ST_DRAIN: begin
          state_q <= ST_DONE;
        end
        ST_DONE: begin
          if (div_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Hold the operand EGs
  always @(posedge clk_i) begin
    if (accept) begin
      a_q <= div_a_i;
      b_q <= div_b_i;
    end
  end

  // Negate a negative dividend in place. A bit flips when any bit below it
  // is set. The load marks the nonzero bytes, so the triple cycle only
  // combines the bytes below and the bits below in the same byte, and no
  // carry ripples through the word.
  reg [ELEN_BYTES-1:0] dividend_bytes;
  reg [ELEN_BYTES-1:0] dividend_bytes_q;
  reg [ELEN_BYTES-1:0] bytes_below;
  reg [  KDY_ELEN-1:0] any_below;

  always @* begin
    for (e = 0; e < ELEN_BYTES; e = e + 1) begin
      dividend_bytes[e] = |dividend[8*e+:8];
      bytes_below[e] = |(dividend_bytes_q & ((8'd1 << e) - 8'd1));
    end
    for (bit_idx = 0; bit_idx < KDY_ELEN; bit_idx = bit_idx + 1) begin
      any_below[bit_idx] = bytes_below[bit_idx/8] |
                           (|(quo_q[8*(bit_idx/8)+:8] & ((8'd1 << (bit_idx % 8)) - 8'd1)));
    end
  end

  wire [KDY_ELEN-1:0] dividend_negated = quo_q ^ any_below;

  // Load, triple and iterate one element
  always @(posedge clk_i) begin
    if (state_q == ST_LOAD) begin
      quo_q            <= dividend;
      dividend_bytes_q <= dividend_bytes;
      dvs1_q           <= {2'b00, divisor_mag};
      quo_neg_q        <= dividend_neg ^ divisor_neg;
      rem_neg_q        <= dividend_neg;
      by_zero_q        <= (divisor == {KDY_ELEN{1'b0}});
    end
    if (state_q == ST_TRIPLE) begin
      dvs3_q     <= triple;
      part_rem_q <= {KDY_ELEN{1'b0}};
      if (rem_neg_q) begin
        quo_q <= dividend_negated;
      end
    end
    if (state_q == ST_STEP) begin
      part_rem_q <= rem_next;
      quo_q      <= {quo_q[KDY_ELEN-3:0], digit};
    end
  end

  // Finish an element while the next one loads
  reg finish_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= step_done;
    end
  end

  wire [KDY_ELEN-1:0] magnitude = want_rem_q ? part_rem_q : quo_q;
  wire negate = want_rem_q ? rem_neg_q : quo_neg_q;
  wire [KDY_ELEN-1:0] magnitude_negated;

  kdy_arith_add #(
      .WIDTH(KDY_ELEN)
  ) u_negate_result (
      .a_i    (~magnitude),
      .b_i    ({KDY_ELEN{1'b0}}),
      .carry_i(1'b1),
      .sum_o  (magnitude_negated)
  );

  wire [KDY_ELEN-1:0] signed_value = negate ? magnitude_negated : magnitude;

  // Division by zero returns an all-ones quotient whatever the signs
  wire [KDY_ELEN-1:0] value = (!want_rem_q && by_zero_q) ? {KDY_ELEN{1'b1}} : signed_value;

  reg [KDY_DLEN-1:0] spread;
  reg [KDY_EG_BYTES-1:0] byte_sel;

  always @* begin
    byte_sel = {KDY_EG_BYTES{1'b0}};
    case (sew_q)
      2'd0: begin
        spread = {16{value[7:0]}};
        byte_sel[elem_q] = 1'b1;
      end
      2'd1: begin
        spread = {8{value[15:0]}};
        byte_sel[2*elem_q[2:0]+:2] = 2'b11;
      end
      2'd2: begin
        spread = {4{value[31:0]}};
        byte_sel[4*elem_q[1:0]+:4] = 4'hf;
      end
      default: begin
        spread = {2{value}};
        byte_sel[8*elem_q[0]+:8] = 8'hff;
      end
    endcase
  end

  reg [KDY_DLEN-1:0] result_q;

  always @(posedge clk_i) begin
    if (accept) begin
      result_q <= {KDY_DLEN{1'b0}};
    end else if (finish_q) begin
      for (bit_idx = 0; bit_idx < KDY_DLEN; bit_idx = bit_idx + 1) begin
        if (byte_sel[bit_idx/8]) begin
          result_q[bit_idx] <= spread[bit_idx];
        end
      end
    end
  end

  assign div_ready_o = (state_q == ST_IDLE);
  assign div_valid_o = (state_q == ST_DONE);
  assign div_data_o  = result_q;

endmodule
