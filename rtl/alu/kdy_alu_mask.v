// Integer pipe mask collector

module kdy_alu_mask (
    clk_i,
    rst_ni,
    upd_i,
    push_i,
    offset_i,
    bits_i,
    active_i,
    body_i,
    old_i,
    data_o,
    be_o
);

  `include "kdy_cfg.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire upd_i;
  input wire push_i;
  input wire [6:0] offset_i;
  input wire [KDY_EG_BYTES-1:0] bits_i;
  input wire [KDY_EG_BYTES-1:0] active_i;
  input wire [KDY_EG_BYTES-1:0] body_i;
  input wire [KDY_DLEN-1:0] old_i;
  output reg [KDY_DLEN-1:0] data_o;
  output reg [KDY_EG_BYTES-1:0] be_o;

  reg [127:0] bits_q;
  reg [127:0] active_q;
  reg [15:0] be_q;

  wire [127:0] bits_next = bits_q | ({112'd0, bits_i & active_i} << offset_i);
  wire [127:0] active_next = active_q | ({112'd0, active_i} << offset_i);
  wire [127:0] body_bits = {112'd0, body_i} << offset_i;

  integer byte_idx;

  // Merge the collected bits into the old destination
  always @* begin
    data_o = (old_i & ~active_next) | bits_next;
  end

  // Enable every byte that holds a body bit. Bytes whose bits are all masked
  // off are enabled too and get their old bits back, because a mask write
  // must cover every body byte.
  always @* begin
    for (byte_idx = 0; byte_idx < 16; byte_idx = byte_idx + 1) begin
      be_o[byte_idx] = be_q[byte_idx] | (|body_bits[8*byte_idx+:8]);
    end
  end

  // Collect one micro-op, and start empty after each write
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q   <= 128'd0;
      active_q <= 128'd0;
      be_q     <= 16'd0;
    end else if (upd_i) begin
      if (push_i) begin
        bits_q   <= 128'd0;
        active_q <= 128'd0;
        be_q     <= 16'd0;
      end else begin
        bits_q   <= bits_next;
        active_q <= active_next;
        be_q     <= be_o;
      end
    end
  end

endmodule
