// FP-lane age check

module kdy_seq_age (
    age_id_i,
    age_ok_o,
    entry_wrap_i,
    entry_busy_i
);

  // Each module uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter IFT_DEPTH = KDY_IFT_DEPTH;

  localparam IFT_IDX_W = $clog2(IFT_DEPTH);
  localparam IFT_ID_W = IFT_IDX_W + 1;

  input wire [IFT_ID_W-1:0] age_id_i;
  output wire age_ok_o;
  input wire [IFT_DEPTH-1:0] entry_wrap_i;
  input wire [IFT_DEPTH-1:0] entry_busy_i;

  wire                 req_wrap;
  wire [IFT_IDX_W-1:0] req_idx;
  wire [IFT_DEPTH-1:0] req_below;
  wire [IFT_DEPTH-1:0] entry_older;

  assign req_wrap = age_id_i[IFT_ID_W-1];
  assign req_idx = age_id_i[IFT_IDX_W-1:0];

  // Compare ages across the wrap. An entry at the asker's own index with the
  // other wrap bit counts as older, which is right for the next ID to issue.
  assign req_below = ~({IFT_DEPTH{1'b1}} << req_idx);
  assign entry_older = req_below ^ entry_wrap_i ^ {IFT_DEPTH{req_wrap}};

  // Wait for any older busy entry
  assign age_ok_o = ~(|(entry_older & entry_busy_i));

endmodule
