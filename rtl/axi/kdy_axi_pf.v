// Prefetch line register and queue

module kdy_axi_pf (
    clk_i,
    rst_ni,
    adr_pf_valid_i,
    adr_pf_line_i,
    adr_pf_priv_i,
    axi_pf_ready_o,
    dsp_pf_flush_i,
    pf_issue_i,
    rob_pf_pop_i,
    pf_valid_o,
    pf_line_o,
    pf_priv_o,
    pf_err_line_o
);

  // Most shared constants are unused in this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;

  // Checked line from the address check
  input wire adr_pf_valid_i;
  input wire [KDY_LINE_W-1:0] adr_pf_line_i;
  input wire adr_pf_priv_i;
  output wire axi_pf_ready_o;

  input wire dsp_pf_flush_i;

  // AR take and returned prefetch beats
  input wire pf_issue_i;
  input wire rob_pf_pop_i;

  // Held line
  output wire pf_valid_o;
  output wire [KDY_LINE_W-1:0] pf_line_o;
  output wire pf_priv_o;

  // Line of the oldest outstanding prefetch
  output wire [KDY_LINE_W-1:0] pf_err_line_o;

  localparam PTR_W = $clog2(KDY_PF_OUTSTANDING);

  reg                   hold_valid_q;
  reg                   hold_ready_q;
  reg  [KDY_LINE_W-1:0] hold_line_q;
  reg                   hold_priv_q;
  reg  [     PTR_W-1:0] line_head_q;
  reg  [     PTR_W-1:0] line_tail_q;
  reg  [KDY_LINE_W-1:0] line_q       [0:KDY_PF_OUTSTANDING-1];

  wire                  take;
  wire                  hold_valid_d;

  // Take a line only into the empty register. A flush also drops a line
  // handed over in its own cycle, so no line checked before it can issue.
  assign take = adr_pf_valid_i & hold_ready_q;
  assign hold_valid_d = ~dsp_pf_flush_i & (take | (hold_valid_q & ~pf_issue_i));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_ready_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      hold_ready_q <= ~hold_valid_d;
    end
  end

  always @(posedge clk_i) begin
    if (take) begin
      hold_line_q <= adr_pf_line_i;
      hold_priv_q <= adr_pf_priv_i;
    end
  end

  // Queue the line of each issued prefetch until its beat returns
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_head_q <= {PTR_W{1'b0}};
      line_tail_q <= {PTR_W{1'b0}};
    end else begin
      if (pf_issue_i) begin
        line_tail_q <= line_tail_q + 1'b1;
      end
      if (rob_pf_pop_i) begin
        line_head_q <= line_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (pf_issue_i) begin
      line_q[line_tail_q] <= hold_line_q;
    end
  end

  assign axi_pf_ready_o = hold_ready_q;
  assign pf_valid_o = hold_valid_q;
  assign pf_line_o = hold_line_q;
  assign pf_priv_o = hold_priv_q;
  assign pf_err_line_o = line_q[line_head_q];

endmodule
