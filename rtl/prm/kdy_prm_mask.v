// Permute pipe mask group step

module kdy_prm_mask (
    kind_i,
    sub_i,
    found_i,
    eg_i,
    lo_i,
    hi_i,
    vm_i,
    v0_i,
    a_i,
    b_i,
    old_i,
    data_o,
    be_o,
    count_o,
    found_o,
    first_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_prm.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [KDY_PRM_KIND_W-1:0] kind_i;
  input wire [2:0] sub_i;
  input wire found_i;
  input wire eg_i;
  input wire [KDY_VL_W-1:0] lo_i;
  input wire [KDY_VL_W-1:0] hi_i;
  input wire vm_i;
  input wire [KDY_DLEN-1:0] v0_i;
  input wire [KDY_DLEN-1:0] a_i;
  input wire [KDY_DLEN-1:0] b_i;
  input wire [KDY_DLEN-1:0] old_i;
  output reg [KDY_DLEN-1:0] data_o;
  output reg [KDY_EG_BYTES-1:0] be_o;
  output reg [7:0] count_o;
  output wire found_o;
  output reg [6:0] first_o;

  integer k;

  // Body bits of this mask EG
  wire [KDY_VL_W-1:0] eg_base = {1'b0, eg_i, 7'd0};
  wire [KDY_VL_W-1:0] lo_off = (lo_i > eg_base) ? lo_i - eg_base : 9'd0;
  wire [KDY_VL_W-1:0] hi_off = (hi_i > eg_base) ? hi_i - eg_base : 9'd0;
  reg [KDY_DLEN-1:0] lo_therm;
  reg [KDY_DLEN-1:0] hi_therm;

  // Compare each bit index with the offsets in two parts, which the bits
  // share, and not through a decoded shift less one
  always @* begin
    for (k = 0; k < KDY_DLEN; k = k + 1) begin
      lo_therm[k] = (lo_off[8:7] == 2'b00) & ((lo_off[6:4] < k[6:4]) |
                                              ((lo_off[6:4] == k[6:4]) & (lo_off[3:0] <= k[3:0])));
      hi_therm[k] = (hi_off[8:7] != 2'b00) | (hi_off[6:4] > k[6:4]) |
                    ((hi_off[6:4] == k[6:4]) & (hi_off[3:0] > k[3:0]));
    end
  end

  wire [KDY_DLEN-1:0] body = lo_therm & hi_therm;
  wire [KDY_DLEN-1:0] active = body & (vm_i ? {KDY_DLEN{1'b1}} : v0_i);
  wire [KDY_DLEN-1:0] src = a_i & active;

  // Mask logic, operand order vs2 op vs1
  reg  [KDY_DLEN-1:0] logic_res;

  always @* begin
    case (sub_i)
      3'd0: logic_res = a_i & ~b_i;
      3'd1: logic_res = a_i & b_i;
      3'd2: logic_res = a_i | b_i;
      3'd3: logic_res = a_i ^ b_i;
      3'd4: logic_res = a_i | ~b_i;
      3'd5: logic_res = ~(a_i & b_i);
      3'd6: logic_res = ~(a_i | b_i);
      default: logic_res = ~(a_i ^ b_i);
    endcase
  end

  // Isolate the first set bit. With no bit set, the bits below it are all
  // ones, which is the vmsbf and vmsif result for an empty source.
  wire [KDY_DLEN-1:0] lowest = src & (~src + 128'd1);
  wire [KDY_DLEN-1:0] below = lowest - 128'd1;
  reg  [KDY_DLEN-1:0] set_res;

  always @* begin
    if (found_i) set_res = {KDY_DLEN{1'b0}};
    else if (sub_i[1:0] == 2'd1) set_res = below;
    else if (sub_i[1:0] == 2'd3) set_res = below | lowest;
    else set_res = lowest;
  end

  assign found_o = found_i | (src != {KDY_DLEN{1'b0}});

  // Merge into the old destination and enable every body byte
  always @* begin
    if (kind_i == KDY_PRM_MLOGIC) begin
      data_o = (old_i & ~body) | (logic_res & body);
    end else begin
      data_o = (old_i & ~active) | (set_res & active);
    end
    for (k = 0; k < KDY_EG_BYTES; k = k + 1) begin
      be_o[k] = |body[8*k+:8];
    end
  end

  // Count and locate the active set bits
  always @* begin
    count_o = 8'd0;
    first_o = 7'd0;
    for (k = 0; k < KDY_DLEN; k = k + 1) begin
      count_o = count_o + {7'd0, src[k]};
    end
    for (k = KDY_DLEN - 1; k >= 0; k = k - 1) begin
      if (src[k]) first_o = k[6:0];
    end
  end

endmodule
