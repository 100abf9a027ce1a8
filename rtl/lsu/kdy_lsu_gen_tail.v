// Table tail from generation bits

module kdy_lsu_gen_tail #(
    parameter integer ENTRIES = 16,
    parameter integer INDEX_W = 4
) (
    gen_i,
    tail_o
);

  input wire [ENTRIES-1:0] gen_i;
  output reg [INDEX_W-1:0] tail_o;

  integer k;

  // Find the one place below the top entry where the generation changes.
  // Entries allocate in index order from 0 after reset and every allocation
  // flips the entry's bit, so that place is the allocation tail.
  always @* begin
    tail_o = {INDEX_W{1'b0}};
    for (k = 0; k < ENTRIES - 1; k = k + 1) begin
      if (gen_i[k[INDEX_W-1:0]] != gen_i[k[INDEX_W-1:0]+1'b1]) begin
        tail_o = k[INDEX_W-1:0] + 1'b1;
      end
    end
  end

endmodule
