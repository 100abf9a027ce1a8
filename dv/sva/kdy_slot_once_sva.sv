// Pipe queue slot checker

module kdy_slot_once_sva (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       fill_valid_i,
    input logic       fill_slot_i,
    input logic [1:0] slot_valid_i,
    input logic       exec_slot_i,
    input logic       start_i,
    input logic       end_i
);

  // Mark each slot from the end of its work until the queue fills it again
  logic [1:0] spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= 2'b00;
    end else begin
      if (end_i) spent_q[exec_slot_i] <= 1'b1;
      if (fill_valid_i) spent_q[fill_slot_i] <= 1'b0;
    end
  end

  // The execute stage works on each queued instruction exactly once
  a_slot_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> slot_valid_i[exec_slot_i] && !spent_q[exec_slot_i]);

endmodule
