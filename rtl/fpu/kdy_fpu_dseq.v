// FP divide element sequencer

module kdy_fpu_dseq (
    clk_i,
    rst_ni,
    dseq_load_i,
    dseq_dbl_i,
    dseq_half_i,
    dseq_sqrt_i,
    dseq_rm_i,
    dseq_active_i,
    dseq_a_i,
    dseq_b_i,
    dseq_busy_o,
    dseq_done_o,
    dseq_take_i,
    dseq_res_o,
    dseq_flags_o,
    fdiv_valid_o,
    fdiv_ready_i,
    fdiv_sqrt_o,
    fdiv_dbl_o,
    fdiv_half_o,
    fdiv_rm_o,
    fdiv_a_o,
    fdiv_b_o,
    fdiv_valid_i,
    fdiv_ready_o,
    fdiv_res_i,
    fdiv_flags_i
);

  input wire clk_i;
  input wire rst_ni;
  input wire dseq_load_i;
  input wire dseq_dbl_i;
  input wire dseq_half_i;
  input wire dseq_sqrt_i;
  input wire [2:0] dseq_rm_i;
  input wire [3:0] dseq_active_i;
  input wire [127:0] dseq_a_i;
  input wire [127:0] dseq_b_i;
  output wire dseq_busy_o;
  output wire dseq_done_o;
  input wire dseq_take_i;
  output wire [127:0] dseq_res_o;
  output wire [4:0] dseq_flags_o;
  output wire fdiv_valid_o;
  input wire fdiv_ready_i;
  output wire fdiv_sqrt_o;
  output wire fdiv_dbl_o;
  output wire fdiv_half_o;
  output wire [2:0] fdiv_rm_o;
  output wire [63:0] fdiv_a_o;
  output wire [63:0] fdiv_b_o;
  input wire fdiv_valid_i;
  output wire fdiv_ready_o;
  input wire [63:0] fdiv_res_i;
  input wire [4:0] fdiv_flags_i;

  reg busy_q;
  reg wait_q;
  reg [3:0] todo_q;
  reg [1:0] elem_q;
  reg [4:0] flags_q;
  reg dbl_q;
  reg half_q;
  reg sqrt_q;
  reg [2:0] rm_q;
  reg [127:0] a_q;
  reg [127:0] b_q;
  reg [127:0] res_q;

  // Pick the lowest element still to send
  wire [1:0] next_elem = todo_q[0] ? 2'd0 : todo_q[1] ? 2'd1 : todo_q[2] ? 2'd2 : 2'd3;
  wire send = busy_q & ~wait_q & (todo_q != 4'd0);
  wire send_fire = send & fdiv_ready_i;
  wire recv_fire = wait_q & fdiv_valid_i;

  assign dseq_busy_o = busy_q;
  assign dseq_done_o = busy_q & ~wait_q & (todo_q == 4'd0);
  assign dseq_res_o = res_q;
  assign dseq_flags_o = flags_q;

  assign fdiv_valid_o = send;
  assign fdiv_sqrt_o = sqrt_q;
  assign fdiv_dbl_o = dbl_q;
  assign fdiv_half_o = half_q;
  assign fdiv_rm_o = rm_q;
  assign fdiv_a_o = dbl_q ? a_q[64*next_elem[0]+:64] : {32'd0, a_q[32*next_elem+:32]};
  assign fdiv_b_o = dbl_q ? b_q[64*next_elem[0]+:64] : {32'd0, b_q[32*next_elem+:32]};
  assign fdiv_ready_o = wait_q;

  // Track the element in flight
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      wait_q  <= 1'b0;
      todo_q  <= 4'd0;
      elem_q  <= 2'd0;
      flags_q <= 5'd0;
    end else begin
      if (dseq_load_i) begin
        busy_q  <= 1'b1;
        todo_q  <= dseq_active_i & (dseq_dbl_i ? 4'b0011 : 4'b1111);
        flags_q <= 5'd0;
      end else if (dseq_take_i) begin
        busy_q <= 1'b0;
      end
      if (send_fire) begin
        wait_q <= 1'b1;
        elem_q <= next_elem;
        todo_q[next_elem] <= 1'b0;
      end else if (recv_fire) begin
        wait_q  <= 1'b0;
        flags_q <= flags_q | fdiv_flags_i;
      end
    end
  end

  // Hold the operands and collect results
  always @(posedge clk_i) begin
    if (dseq_load_i) begin
      dbl_q  <= dseq_dbl_i;
      half_q <= dseq_half_i;
      sqrt_q <= dseq_sqrt_i;
      rm_q   <= dseq_rm_i;
      a_q    <= dseq_a_i;
      b_q    <= dseq_b_i;
    end
    if (recv_fire) begin
      if (dbl_q) begin
        res_q[64*elem_q[0]+:64] <= fdiv_res_i;
      end else begin
        res_q[32*elem_q+:32] <= fdiv_res_i[31:0];
      end
    end
  end

endmodule
