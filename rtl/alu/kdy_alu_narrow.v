// Integer pipe narrowing assembly

module kdy_alu_narrow (
    clk_i,
    rst_ni,
    push_i,
    narrow_i,
    half_i,
    write_i,
    sew_i,
    data_i,
    be_i,
    data_o,
    be_o
);

  `include "kdy_cfg.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire push_i;
  input wire narrow_i;
  input wire half_i;
  input wire write_i;
  input wire [1:0] sew_i;
  input wire [KDY_DLEN-1:0] data_i;
  input wire [KDY_EG_BYTES-1:0] be_i;
  output reg [KDY_DLEN-1:0] data_o;
  output reg [KDY_EG_BYTES-1:0] be_o;

  integer elem;

  // Keep the low half of every wide element
  reg [63:0] packed_data;

  always @* begin
    packed_data = 64'd0;
    case (sew_i)
      2'd1: begin
        for (elem = 0; elem < 8; elem = elem + 1) begin
          packed_data[8*elem+:8] = data_i[16*elem+:8];
        end
      end
      2'd2: begin
        for (elem = 0; elem < 4; elem = elem + 1) begin
          packed_data[16*elem+:16] = data_i[32*elem+:16];
        end
      end
      default: begin
        for (elem = 0; elem < 2; elem = elem + 1) begin
          packed_data[32*elem+:32] = data_i[64*elem+:32];
        end
      end
    endcase
  end

  // Hold the low half of a destination EG until its high half arrives
  reg [63:0] hold_data_q;
  reg [ 7:0] hold_be_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_be_q <= 8'd0;
    end else if (push_i & narrow_i) begin
      hold_be_q <= write_i ? 8'd0 : be_i[7:0];
    end
  end

  always @(posedge clk_i) begin
    if (push_i & narrow_i & ~write_i) begin
      hold_data_q <= packed_data;
    end
  end

  // Place this micro-op in its half
  always @* begin
    if (!narrow_i) begin
      data_o = data_i;
      be_o   = be_i;
    end else if (half_i) begin
      data_o = {packed_data, hold_data_q};
      be_o   = {be_i[7:0], hold_be_q};
    end else begin
      data_o = {64'd0, packed_data};
      be_o   = {8'd0, be_i[7:0]};
    end
  end

endmodule
