// AXI request skid buffer

module kdy_axi_skid #(
    parameter WIDTH = 8
) (
    clk_i,
    rst_ni,
    in_open_i,
    in_valid_i,
    in_ready_o,
    in_data_i,
    side_valid_i,
    out_gate_i,
    out_valid_o,
    out_ready_i,
    out_data_o,
    out_load_o,
    skid_empty_o
);

  input wire clk_i;
  input wire rst_ni;

  // Unit side
  input wire in_open_i;
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [WIDTH-1:0] in_data_i;

  // Entry that bypasses the ready, only while the buffer is empty
  input wire side_valid_i;

  // AXI side
  input wire out_gate_i;
  output wire out_valid_o;
  input wire out_ready_i;
  output wire [WIDTH-1:0] out_data_o;
  output wire out_load_o;

  output wire skid_empty_o;

  reg              ready_q;
  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;

  wire             in_fire;
  wire             out_load;
  wire             skid_valid_d;

  // Move the older entry into the output register when it frees
  assign in_fire = in_valid_i & ready_q;
  assign out_load = (skid_valid_q | in_fire | side_valid_i) & (~out_valid_q | out_ready_i) & out_gate_i;

  // Park an accepted entry that the output register cannot take
  assign skid_valid_d = (skid_valid_q | in_fire) & ~out_load;

  // Register the ready, so that no AXI input reaches the unit
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= in_open_i & ~skid_valid_d;
      out_valid_q  <= out_load | (out_valid_q & ~out_ready_i);
      skid_valid_q <= skid_valid_d;
    end
  end

  always @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (in_fire & ~out_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o   = ready_q;
  assign out_valid_o  = out_valid_q;
  assign out_data_o   = out_data_q;
  assign out_load_o   = out_load;
  assign skid_empty_o = ~skid_valid_q;

endmodule
