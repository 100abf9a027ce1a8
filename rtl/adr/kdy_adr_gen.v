// Unit-stride mask generator

module kdy_adr_gen (
    vstart_i,
    evl_i,
    masked_i,
    v0_i,
    eew_i,
    offset_i,
    page_elem_i,
    split_line_i,
    split_be_i,
    has_a_o,
    has_b_o,
    first_a_o,
    first_b_o,
    bytes_o,
    line_has_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [KDY_VSTART_W-1:0] vstart_i;
  input wire [KDY_VL_W-1:0] evl_i;
  input wire masked_i;
  input wire [KDY_VLEN-1:0] v0_i;
  input wire [1:0] eew_i;
  input wire [5:0] offset_i;
  input wire [KDY_VL_W-1:0] page_elem_i;
  input wire [KDY_VLEN/KDY_LINE_BYTES:0] split_line_i;
  input wire [KDY_LINE_BYTES-1:0] split_be_i;
  output wire has_a_o;
  output wire has_b_o;
  output wire [KDY_VSTART_W-1:0] first_a_o;
  output wire [KDY_VSTART_W-1:0] first_b_o;
  output wire [KDY_VLEN+KDY_LINE_BYTES-1:0] bytes_o;
  output wire [KDY_VLEN/KDY_LINE_BYTES:0] line_has_o;

  localparam ELEMS = KDY_VLEN;
  localparam SPAN = KDY_VLEN + KDY_LINE_BYTES;
  localparam LINES = SPAN / KDY_LINE_BYTES;

  // Set bit i when i >= limit, by a two-level decode
  function [255:0] at_or_above;
    input [8:0] limit;
    reg     [15:0] low;
    integer        blk;
    integer        bit_idx;
    begin
      for (bit_idx = 0; bit_idx < 16; bit_idx = bit_idx + 1) begin
        low[bit_idx] = (bit_idx[3:0] >= limit[3:0]);
      end
      for (blk = 0; blk < 16; blk = blk + 1) begin
        if (limit[8] || (blk[3:0] < limit[7:4])) begin
          at_or_above[16*blk+:16] = 16'h0000;
        end else if (blk[3:0] == limit[7:4]) begin
          at_or_above[16*blk+:16] = low;
        end else begin
          at_or_above[16*blk+:16] = 16'hffff;
        end
      end
    end
  endfunction

  function [3:0] first16;
    input [15:0] vec;
    integer bit_idx;
    begin
      first16 = 4'd0;
      for (bit_idx = 15; bit_idx >= 0; bit_idx = bit_idx - 1) begin
        if (vec[bit_idx]) begin
          first16 = bit_idx[3:0];
        end
      end
    end
  endfunction

  // Find the lowest set bit in two levels of sixteen
  function [7:0] first256;
    input [255:0] vec;
    reg     [15:0] group_any;
    reg     [ 3:0] group;
    integer        blk;
    begin
      for (blk = 0; blk < 16; blk = blk + 1) begin
        group_any[blk] = |vec[16*blk+:16];
      end
      group    = first16(group_any);
      first256 = {group, first16(vec[16*group+:16])};
    end
  endfunction

  wire    [ELEMS-1:0] active;
  wire    [ELEMS-1:0] in_page_b;
  wire    [ELEMS-1:0] active_a;
  wire    [ELEMS-1:0] active_b;
  reg     [ELEMS-1:0] byte_active;
  wire    [ SPAN-1:0] line_bytes;
  integer             byte_idx;
  genvar line;

  // Select active elements
  assign active = (masked_i ? v0_i : {ELEMS{1'b1}}) & at_or_above(
      {1'b0, vstart_i}
  ) & ~at_or_above(
      evl_i
  );
  assign in_page_b = at_or_above(page_elem_i);
  assign active_a = active & ~in_page_b;
  assign active_b = active & in_page_b;

  assign has_a_o = |active_a;
  assign has_b_o = |active_b;
  assign first_a_o = first256(active_a);
  assign first_b_o = first256(active_b);

  // Widen element bits to byte bits
  always @* begin
    byte_active = {ELEMS{1'b0}};
    for (byte_idx = 0; byte_idx < ELEMS; byte_idx = byte_idx + 1) begin
      case (eew_i)
        2'd0:    byte_active[byte_idx] = active[byte_idx];
        2'd1:    byte_active[byte_idx] = active[byte_idx>>1];
        2'd2:    byte_active[byte_idx] = active[byte_idx>>2];
        default: byte_active[byte_idx] = active[byte_idx>>3];
      endcase
    end
  end

  // Place the bytes on the line grid of the base address
  assign line_bytes = {{KDY_LINE_BYTES{1'b0}}, byte_active} << offset_i;

  // Drop the bytes that leave in a request of their own, and count the lines left
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      assign bytes_o[KDY_LINE_BYTES*line+:KDY_LINE_BYTES] =
          line_bytes[KDY_LINE_BYTES*line+:KDY_LINE_BYTES] &
          ~({KDY_LINE_BYTES{split_line_i[line]}} & split_be_i);
      assign line_has_o[line] = |bytes_o[KDY_LINE_BYTES*line+:KDY_LINE_BYTES];
    end
  endgenerate

endmodule
