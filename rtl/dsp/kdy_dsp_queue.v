// Dispatch instruction queue

module kdy_dsp_queue #(
    parameter WIDTH = 184
) (
    input  wire             clk_i,
    input  wire             rst_ni,
    input  wire             dq_flush_i,
    input  wire             dq_push_i,
    input  wire [WIDTH-1:0] dq_push_data_i,
    input  wire             dq_push_load_i,
    input  wire             dq_push_store_i,
    input  wire             dq_pop_i,
    output wire [WIDTH-1:0] dq_head_data_o,
    output wire             dq_empty_o,
    output wire             dq_full_o,
    output wire             dq_any_load_o,
    output wire             dq_any_store_o
);

  `include "kdy_cfg.vh"

  localparam PTR_W = 3;

  reg [WIDTH-1:0] entry_q[0:KDY_DQ_DEPTH-1];
  reg [KDY_DQ_DEPTH-1:0] load_q;
  reg [KDY_DQ_DEPTH-1:0] store_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W:0] count_q;
  reg [WIDTH-1:0] head_q;

  wire push = dq_push_i && !dq_full_o;
  wire pop = dq_pop_i && !dq_empty_o;

  // Store the payload, which needs no reset
  always @(posedge clk_i) begin
    if (push) entry_q[wr_ptr_q] <= dq_push_data_i;
  end

  // Keep a registered copy of the head entry to take the read mux off the decode path.
  // A push that becomes the head goes straight into the copy, which keeps the port to
  // issue stage latency at two cycles.
  wire [PTR_W-1:0] rd_next = rd_ptr_q + 1'b1;
  wire last_left = (count_q == {{PTR_W{1'b0}}, 1'b1});
  wire head_from_push = push && (dq_empty_o || (pop && last_left));
  wire head_from_next = pop && !last_left;

  always @(posedge clk_i) begin
    if (head_from_push) head_q <= dq_push_data_i;
    else if (head_from_next) head_q <= entry_q[rd_next];
  end

  // Advance pointers and memory-kind tags
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {(PTR_W + 1) {1'b0}};
      load_q   <= {KDY_DQ_DEPTH{1'b0}};
      store_q  <= {KDY_DQ_DEPTH{1'b0}};
    end else if (dq_flush_i) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {(PTR_W + 1) {1'b0}};
      load_q   <= {KDY_DQ_DEPTH{1'b0}};
      store_q  <= {KDY_DQ_DEPTH{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        load_q[wr_ptr_q] <= dq_push_load_i;
        store_q[wr_ptr_q] <= dq_push_store_i;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        load_q[rd_ptr_q] <= 1'b0;
        store_q[rd_ptr_q] <= 1'b0;
      end
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  assign dq_head_data_o = head_q;
  assign dq_empty_o = (count_q == {(PTR_W + 1) {1'b0}});
  assign dq_full_o = count_q[PTR_W];
  assign dq_any_load_o = |load_q;
  assign dq_any_store_o = |store_q;

endmodule
