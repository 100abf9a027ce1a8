// One-read one-write RAM

module kdy_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 128,
    parameter ADDR_W = 6
) (
    clk_i,
    wr_en_i,
    wr_addr_i,
    wr_data_i,
    rd_en_i,
    rd_addr_i,
    rd_data_o
);

  input wire clk_i;

  input wire wr_en_i;
  input wire [ADDR_W-1:0] wr_addr_i;
  input wire [WIDTH-1:0] wr_data_i;

  input wire rd_en_i;
  input wire [ADDR_W-1:0] rd_addr_i;
  output wire [WIDTH-1:0] rd_data_o;

`ifdef KDY_ASAP7
  localparam MACRO_WIDTH = 64;
  localparam USE_MACRO = (DEPTH == 64) && (WIDTH == 2 * MACRO_WIDTH) && (ADDR_W == 6);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef KDY_ASAP7
      genvar half;

      // Split each row across two macros
      for (half = 0; half < 2; half = half + 1) begin : g_half
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i),
            .raddr_in (rd_addr_i),
            .rdata_out(rd_data_o[half*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (wr_en_i),
            .waddr_in (wr_addr_i),
            .wdata_in (wr_data_i[half*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write at the clock edge
      always @(posedge clk_i) begin
        if (wr_en_i) begin
          mem[wr_addr_i] <= wr_data_i;
        end
      end

      // Register the read data
      always @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_data_q <= mem[rd_addr_i];
        end
      end

      assign rd_data_o = rd_data_q;
    end
  endgenerate

endmodule
