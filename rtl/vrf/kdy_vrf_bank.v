// Register file bank

module kdy_vrf_bank #(
    parameter ROWS   = 16,
    parameter ROW_W  = 4,
    parameter DATA_W = 128,
    parameter BE_W   = 16
) (
    clk_i,
    rd_en_i,
    rd_row_i,
    rd_data_o,
    wr_en_i,
    wr_row_i,
    wr_data_i,
    wr_be_i,
    row0_o
);

  input wire clk_i;
  input wire rd_en_i;
  input wire [ROW_W-1:0] rd_row_i;
  output reg [DATA_W-1:0] rd_data_o;
  input wire wr_en_i;
  input wire [ROW_W-1:0] wr_row_i;
  input wire [DATA_W-1:0] wr_data_i;
  input wire [BE_W-1:0] wr_be_i;
  output wire [DATA_W-1:0] row0_o;

  reg [DATA_W-1:0] mem[0:ROWS-1];
  integer byte_idx;

  // Read the granted row. A write to the same row in the same cycle is not
  // seen, which the scoreboard rules out before it can matter.
  always @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem[rd_row_i];
    end
  end

  // Write enabled bytes
  always @(posedge clk_i) begin
    if (wr_en_i) begin
      for (byte_idx = 0; byte_idx < BE_W; byte_idx = byte_idx + 1) begin
        if (wr_be_i[byte_idx]) begin
          mem[wr_row_i][8*byte_idx+:8] <= wr_data_i[8*byte_idx+:8];
        end
      end
    end
  end

  assign row0_o = mem[0];

endmodule
