// Prefetch line queue

module kdy_pfu_queue #(
    parameter WIDTH = 56
) (
    clk_i,
    rst_ni,
    pfq_flush_i,
    pfq_push_i,
    pfq_push_data_i,
    pfq_pop_i,
    pfq_head_valid_o,
    pfq_head_data_o
);

  `include "kdy_cfg.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire pfq_flush_i;
  input wire pfq_push_i;
  input wire [WIDTH-1:0] pfq_push_data_i;
  input wire pfq_pop_i;
  output wire pfq_head_valid_o;
  output wire [WIDTH-1:0] pfq_head_data_o;

  reg  [         WIDTH-1:0] entry_q                            [0:KDY_PF_QUEUE-1];
  reg  [KDY_PF_QUEUE_W-1:0] wr_ptr_q;
  reg  [KDY_PF_QUEUE_W-1:0] rd_ptr_q;
  reg  [  KDY_PF_QUEUE_W:0] count_q;

  // A line that finds every entry taken is dropped, even when the head leaves in
  // the same cycle, so that no path runs from the address check to the push.
  wire                      full = count_q[KDY_PF_QUEUE_W];
  wire                      push = pfq_push_i & ~full;
  wire                      pop = pfq_pop_i & pfq_head_valid_o;

  // Store the payload, which needs no reset
  always @(posedge clk_i) begin
    if (push) entry_q[wr_ptr_q] <= pfq_push_data_i;
  end

  // Advance the pointers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {KDY_PF_QUEUE_W{1'b0}};
      rd_ptr_q <= {KDY_PF_QUEUE_W{1'b0}};
      count_q  <= {(KDY_PF_QUEUE_W + 1) {1'b0}};
    end else if (pfq_flush_i) begin
      wr_ptr_q <= {KDY_PF_QUEUE_W{1'b0}};
      rd_ptr_q <= {KDY_PF_QUEUE_W{1'b0}};
      count_q  <= {(KDY_PF_QUEUE_W + 1) {1'b0}};
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  assign pfq_head_valid_o = (count_q != {(KDY_PF_QUEUE_W + 1) {1'b0}});
  assign pfq_head_data_o  = entry_q[rd_ptr_q];

endmodule
