// Youngest matching table entry

module kdy_lsu_youngest #(
    parameter integer ENTRIES = 16,
    parameter integer INDEX_W = 4
) (
    match_i,
    tail_i,
    youngest_o
);

  input wire [ENTRIES-1:0] match_i;
  input wire [INDEX_W-1:0] tail_i;
  output reg [INDEX_W:0] youngest_o;

  reg [2*ENTRIES-1:0] twice;
  reg [  ENTRIES-1:0] rotated;
  integer k;

  // Rotate so that the oldest entry sits at bit 0, then keep the last match
  always @* begin
    twice      = {match_i, match_i};
    rotated    = twice[{1'b0, tail_i}+:ENTRIES];
    youngest_o = {(INDEX_W + 1) {1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (rotated[k[INDEX_W-1:0]]) begin
        youngest_o = {1'b1, tail_i + k[INDEX_W-1:0]};
      end
    end
  end

endmodule
