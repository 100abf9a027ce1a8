// Scoreboard check port

module kdy_seq_chk (
    chk_valid_i,
    chk_id_i,
    chk_eg_i,
    chk_write_i,
    chk_ok_o,
    entry_live_i,
    entry_wrap_i,
    entry_dst_next_i,
    entry_dst_end_i,
    entry_dst_rows_i,
    entry_dst_row_i,
    entry_src_next_i,
    entry_src_end_i
);

  // Each module uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IFT_DEPTH = KDY_IFT_DEPTH;

  localparam IFT_IDX_W = $clog2(IFT_DEPTH);
  localparam IFT_ID_W = IFT_IDX_W + 1;

  localparam BOUND_W = KDY_EG_W + 1;
  localparam GROUPS_W = IFT_DEPTH * BOUND_W;
  localparam SRC_GROUPS_W = IFT_DEPTH * KDY_SRCS * BOUND_W;

  input wire chk_valid_i;
  input wire [IFT_ID_W-1:0] chk_id_i;
  input wire [KDY_EG_W-1:0] chk_eg_i;
  input wire chk_write_i;
  output wire chk_ok_o;
  input wire [IFT_DEPTH-1:0] entry_live_i;
  input wire [IFT_DEPTH-1:0] entry_wrap_i;
  input wire [GROUPS_W-1:0] entry_dst_next_i;
  input wire [GROUPS_W-1:0] entry_dst_end_i;
  input wire [IFT_DEPTH*KDY_EGCNT_W-1:0] entry_dst_rows_i;
  input wire [IFT_DEPTH*KDY_EGCNT_W-1:0] entry_dst_row_i;
  input wire [SRC_GROUPS_W-1:0] entry_src_next_i;
  input wire [SRC_GROUPS_W-1:0] entry_src_end_i;

  wire                 req_wrap;
  wire [IFT_IDX_W-1:0] req_idx;
  wire [  BOUND_W-1:0] req_eg;
  wire [IFT_DEPTH-1:0] req_below;
  wire [IFT_DEPTH-1:0] entry_older;
  wire [IFT_DEPTH-1:0] entry_blocks;

  assign req_wrap = chk_id_i[IFT_ID_W-1];
  assign req_idx = chk_id_i[IFT_IDX_W-1:0];
  assign req_eg = {1'b0, chk_eg_i};

  // Compare ages across the wrap. An entry with the requester's index and the
  // other wrap bit cannot be live, so it needs no term of its own.
  assign req_below = ~({IFT_DEPTH{1'b1}} << req_idx);
  assign entry_older = entry_live_i & (req_below ^ entry_wrap_i ^ {IFT_DEPTH{req_wrap}});

  genvar e;
  genvar s;
  generate
    for (e = 0; e < IFT_DEPTH; e = e + 1) begin : g_ent
      wire                dst_pending;
      wire [KDY_SRCS-1:0] src_pending;

      wire [KDY_EGCNT_W-1:0] rows;
      wire                   row_pending;

      // Find unwritten and unread groups. The rows of a segment load are a power of
      // two and its group is aligned to them, so the EG's low bits give its row.
      assign rows = entry_dst_rows_i[e*KDY_EGCNT_W +: KDY_EGCNT_W];
      assign row_pending = ~|rows | ((chk_eg_i[KDY_EGCNT_W-1:0] & rows) >=
                                     entry_dst_row_i[e*KDY_EGCNT_W +: KDY_EGCNT_W]);
      assign dst_pending = (req_eg >= entry_dst_next_i[e*BOUND_W +: BOUND_W]) &
                           (req_eg < entry_dst_end_i[e*BOUND_W +: BOUND_W]) & row_pending;

      for (s = 0; s < KDY_SRCS; s = s + 1) begin : g_src
        assign src_pending[s] = (req_eg >= entry_src_next_i[(e*KDY_SRCS+s)*BOUND_W +: BOUND_W]) &
                                (req_eg < entry_src_end_i[(e*KDY_SRCS+s)*BOUND_W +: BOUND_W]);
      end

      assign entry_blocks[e] = entry_older[e] & (dst_pending | (chk_write_i & (|src_pending)));
    end
  endgenerate

  assign chk_ok_o = chk_valid_i & ~(|entry_blocks);

endmodule
