// Integer multiplier

module kdy_mul (
    clk_i,
    rst_ni,
    mul_valid_i,
    mul_hold_i,
    mul_op_i,
    mul_sew_i,
    mul_vxrm_i,
    mul_half_i,
    mul_a_i,
    mul_b_i,
    mul_c_i,
    mul_valid_o,
    mul_data_o,
    mul_sat_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 2;
  localparam LANE_W = KDY_DLEN / LANES;

  // Result forms
  localparam [1:0] MODE_LOW = 2'd0;
  localparam [1:0] MODE_HIGH = 2'd1;
  localparam [1:0] MODE_WIDE = 2'd2;
  localparam [1:0] MODE_SMUL = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire mul_valid_i;
  input wire mul_hold_i;
  input wire [KDY_MUL_OP_W-1:0] mul_op_i;
  input wire [1:0] mul_sew_i;
  input wire [1:0] mul_vxrm_i;
  input wire mul_half_i;
  input wire [KDY_DLEN-1:0] mul_a_i;
  input wire [KDY_DLEN-1:0] mul_b_i;
  input wire [KDY_DLEN-1:0] mul_c_i;
  output wire mul_valid_o;
  output wire [KDY_DLEN-1:0] mul_data_o;
  output wire [KDY_EG_BYTES-1:0] mul_sat_o;

  // Decode the operation
  wire op_wide = (mul_op_i == KDY_MUL_WMUL) | (mul_op_i == KDY_MUL_WMULU) |
                 (mul_op_i == KDY_MUL_WMULSU) | (mul_op_i == KDY_MUL_WMACC) |
                 (mul_op_i == KDY_MUL_WMACCU) | (mul_op_i == KDY_MUL_WMACCSU) |
                 (mul_op_i == KDY_MUL_WMACCUS);
  wire op_high = (mul_op_i == KDY_MUL_MULH) | (mul_op_i == KDY_MUL_MULHU) |
                 (mul_op_i == KDY_MUL_MULHSU);
  wire op_smul = (mul_op_i == KDY_MUL_SMUL);
  wire op_swap = (mul_op_i == KDY_MUL_MADD) | (mul_op_i == KDY_MUL_NMSUB);
  wire op_negate = (mul_op_i == KDY_MUL_NMSAC) | (mul_op_i == KDY_MUL_NMSUB);
  wire op_accumulate = (mul_op_i == KDY_MUL_MACC) | op_swap | op_negate |
                       (mul_op_i == KDY_MUL_WMACC) | (mul_op_i == KDY_MUL_WMACCU) |
                       (mul_op_i == KDY_MUL_WMACCSU) | (mul_op_i == KDY_MUL_WMACCUS);
  wire x_signed = (mul_op_i == KDY_MUL_MULH) | (mul_op_i == KDY_MUL_MULHSU) |
                  (mul_op_i == KDY_MUL_WMUL) | (mul_op_i == KDY_MUL_WMULSU) |
                  (mul_op_i == KDY_MUL_WMACC) | (mul_op_i == KDY_MUL_WMACCUS) | op_smul;
  wire y_signed = (mul_op_i == KDY_MUL_MULH) | (mul_op_i == KDY_MUL_WMUL) |
                  (mul_op_i == KDY_MUL_WMACC) | (mul_op_i == KDY_MUL_WMACCSU) | op_smul;
  wire op_round = op_smul & ~mul_vxrm_i[1];

  reg [1:0] op_mode;

  always @* begin
    if (op_wide) begin
      op_mode = MODE_WIDE;
    end else if (op_high) begin
      op_mode = MODE_HIGH;
    end else if (op_smul) begin
      op_mode = MODE_SMUL;
    end else begin
      op_mode = MODE_LOW;
    end
  end

  // Advance every stage together unless held
  reg  s1_valid_q;
  reg  s2_valid_q;
  reg  s3_valid_q;
  reg  s4_valid_q;

  wire s1_en = ~mul_hold_i & mul_valid_i;
  wire s2_en = ~mul_hold_i & s1_valid_q;
  wire s3_en = ~mul_hold_i & s2_valid_q;
  wire s4_en = ~mul_hold_i & s3_valid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (!mul_hold_i) begin
      s1_valid_q <= mul_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  // Carry the controls down the stages
  reg [1:0] s1_sew_q;
  reg       s1_wide_q;
  reg       s1_round_q;
  reg       s1_x_signed_q;
  reg       s1_y_signed_q;
  reg [1:0] s1_mode_q;
  reg       s1_invert_q;
  reg [1:0] s1_vxrm_q;
  reg [1:0] s2_sew_q;
  reg [1:0] s2_mode_q;
  reg       s2_invert_q;
  reg [1:0] s2_vxrm_q;
  reg [1:0] s3_sew_q;
  reg [1:0] s3_mode_q;
  reg       s3_invert_q;
  reg [1:0] s3_vxrm_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_sew_q    <= 2'd0;
      s1_wide_q   <= 1'b0;
      s1_round_q  <= 1'b0;
      s1_x_signed_q <= 1'b0;
      s1_y_signed_q <= 1'b0;
      s1_mode_q   <= MODE_LOW;
      s1_invert_q <= 1'b0;
      s1_vxrm_q   <= 2'd0;
    end else if (s1_en) begin
      s1_sew_q    <= mul_sew_i;
      s1_wide_q   <= op_wide;
      s1_round_q  <= op_round;
      s1_x_signed_q <= x_signed;
      s1_y_signed_q <= y_signed;
      s1_mode_q   <= op_mode;
      s1_invert_q <= op_negate;
      s1_vxrm_q   <= mul_vxrm_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_sew_q    <= 2'd0;
      s2_mode_q   <= MODE_LOW;
      s2_invert_q <= 1'b0;
      s2_vxrm_q   <= 2'd0;
    end else if (s2_en) begin
      s2_sew_q    <= s1_sew_q;
      s2_mode_q   <= s1_mode_q;
      s2_invert_q <= s1_invert_q;
      s2_vxrm_q   <= s1_vxrm_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_sew_q    <= 2'd0;
      s3_mode_q   <= MODE_LOW;
      s3_invert_q <= 1'b0;
      s3_vxrm_q   <= 2'd0;
    end else if (s3_en) begin
      s3_sew_q    <= s2_sew_q;
      s3_mode_q   <= s2_mode_q;
      s3_invert_q <= s2_invert_q;
      s3_vxrm_q   <= s2_vxrm_q;
    end
  end

  // Route the operands of each lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LANE_W-1:0] a_lane = mul_a_i[LANE_W*lane+:LANE_W];
      wire [LANE_W-1:0] b_lane = mul_b_i[LANE_W*lane+:LANE_W];
      wire [LANE_W-1:0] c_lane = mul_c_i[LANE_W*lane+:LANE_W];

      // A widening lane takes the quarter EG that fills its double-width half
      wire [LANE_W/2-1:0] a_quarter = mul_a_i[LANE_W*mul_half_i+LANE_W/2*lane+:LANE_W/2];
      wire [LANE_W/2-1:0] b_quarter = mul_b_i[LANE_W*mul_half_i+LANE_W/2*lane+:LANE_W/2];

      wire [LANE_W-1:0] x_lane = op_wide ? {{(LANE_W / 2) {1'b0}}, a_quarter} :
                                 op_swap ? c_lane : a_lane;
      wire [LANE_W-1:0] y_lane = op_wide ? {{(LANE_W / 2) {1'b0}}, b_quarter} : b_lane;
      wire [LANE_W-1:0] addend = !op_accumulate ? {LANE_W{1'b0}} : op_swap ? a_lane : c_lane;

      // Negated forms add the inverted addend and invert the sum
      wire [LANE_W-1:0] addend_lane = op_negate ? ~addend : addend;

      kdy_mul_lane u_lane (
          .clk_i        (clk_i),
          .s1_en_i      (s1_en),
          .s2_en_i      (s2_en),
          .s3_en_i      (s3_en),
          .s4_en_i      (s4_en),
          .sew_i        (mul_sew_i),
          .x_i          (x_lane),
          .y_i          (y_lane),
          .addend_i     (addend_lane),
          .s1_sew_i     (s1_sew_q),
          .s1_x_signed_i(s1_x_signed_q),
          .s1_y_signed_i(s1_y_signed_q),
          .s1_wide_i    (s1_wide_q),
          .s1_round_i   (s1_round_q),
          .s2_sew_i     (s2_sew_q),
          .s3_sew_i     (s3_sew_q),
          .s3_mode_i    (s3_mode_q),
          .s3_invert_i  (s3_invert_q),
          .s3_vxrm_i    (s3_vxrm_q),
          .data_o       (mul_data_o[LANE_W*lane+:LANE_W]),
          .sat_o        (mul_sat_o[KDY_EG_BYTES/LANES*lane+:KDY_EG_BYTES/LANES])
      );
    end
  endgenerate

  assign mul_valid_o = s4_valid_q;

endmodule
