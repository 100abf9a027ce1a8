// FP pipe result assembly and write

module kdy_fpu_wb (
    clk_i,
    rst_ni,
    wb_valid_i,
    wb_rsp_i,
    wb_mask_i,
    wb_gather_i,
    wb_part_i,
    wb_last_i,
    wb_elem_i,
    wb_active_i,
    wb_body_i,
    wb_cmp_i,
    wb_data_i,
    wb_flags_i,
    wb_eg_i,
    wb_idx_i,
    wb_be_i,
    wb_id_i,
    wb_mask_load_i,
    wb_mask_old_i,
    wb_hold_o,
    wb_fire_o,
    wb_mask_busy_o,
    wb_chk_valid_o,
    wb_chk_id_o,
    wb_chk_eg_o,
    wb_chk_ok_i,
    wb_req_o,
    wb_eg_o,
    wb_data_o,
    wb_be_o,
    wb_gnt_i,
    wb_upd_valid_o,
    wb_upd_id_o,
    wb_upd_prog_o,
    wb_done_valid_o,
    wb_done_id_o,
    wb_done_fflags_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_fpu.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = 4;
  localparam ID_W = KDY_IFT_ID_W;
  localparam EG_W = KDY_EG_W;
  localparam PROG_W = KDY_EGCNT_W;

  input wire clk_i;
  input wire rst_ni;
  input wire wb_valid_i;
  input wire wb_rsp_i;
  input wire wb_mask_i;
  input wire [1:0] wb_gather_i;
  input wire [1:0] wb_part_i;
  input wire wb_last_i;
  input wire [6:0] wb_elem_i;
  input wire [3:0] wb_active_i;
  input wire [3:0] wb_body_i;
  input wire [3:0] wb_cmp_i;
  input wire [KDY_DLEN-1:0] wb_data_i;
  input wire [4:0] wb_flags_i;
  input wire [EG_W-1:0] wb_eg_i;
  input wire [IDX_W-1:0] wb_idx_i;
  input wire [KDY_EG_BYTES-1:0] wb_be_i;
  input wire [ID_W-1:0] wb_id_i;
  input wire wb_mask_load_i;
  input wire [KDY_DLEN-1:0] wb_mask_old_i;
  output wire wb_hold_o;
  output wire wb_fire_o;
  output wire wb_mask_busy_o;
  output wire wb_chk_valid_o;
  output wire [ID_W-1:0] wb_chk_id_o;
  output wire [EG_W-1:0] wb_chk_eg_o;
  input wire wb_chk_ok_i;
  output wire wb_req_o;
  output wire [EG_W-1:0] wb_eg_o;
  output wire [KDY_DLEN-1:0] wb_data_o;
  output wire [KDY_EG_BYTES-1:0] wb_be_o;
  input wire wb_gnt_i;
  output wire wb_upd_valid_o;
  output wire [ID_W-1:0] wb_upd_id_o;
  output wire [PROG_W-1:0] wb_upd_prog_o;
  output wire wb_done_valid_o;
  output wire [ID_W-1:0] wb_done_id_o;
  output wire [4:0] wb_done_fflags_o;

  // The write stage holds two EGs, so the pipe stalls on registered state
  // only and the bank grant stays off the stall fan-out
  reg [1:0] w_count_q;
  wire w_valid = (w_count_q != 2'd0);
  wire w_fire = wb_req_o & wb_gnt_i;
  wire hold = (w_count_q == 2'd2);
  wire e_fire = wb_valid_i & ~hold;
  wire e_instr = e_fire & ~wb_rsp_i;

  assign wb_hold_o = hold;
  assign wb_fire_o = e_fire;

  // Keep the old mask EG for the compare that will merge into it
  reg mask_old_valid_q;
  reg [127:0] mask_old_q;
  wire mask_take = e_fire & wb_mask_i & wb_last_i;

  assign wb_mask_busy_o = mask_old_valid_q & ~mask_take;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_old_valid_q <= 1'b0;
    end else if (wb_mask_load_i) begin
      mask_old_valid_q <= 1'b1;
    end else if (mask_take) begin
      mask_old_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (wb_mask_load_i) begin
      mask_old_q <= wb_mask_old_i;
    end
  end

  // Collect compare bits
  wire [127:0] mask_data;
  wire [ 15:0] mask_be;

  kdy_alu_mask u_mask (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .upd_i   (e_fire & wb_mask_i),
      .push_i  (wb_last_i),
      .offset_i(wb_elem_i),
      .bits_i  ({12'd0, wb_cmp_i}),
      .active_i({12'd0, wb_active_i}),
      .body_i  ({12'd0, wb_body_i}),
      .old_i   (mask_old_q),
      .data_o  (mask_data),
      .be_o    (mask_be)
  );

  // Pick the narrow results of a micro-op out of its lanes or slots
  reg [63:0] chunk;

  always @* begin
    case (wb_gather_i)
      KDY_FPU_GATHER_32: chunk = {wb_data_i[95:64], wb_data_i[31:0]};
      KDY_FPU_GATHER_16:
      chunk = {wb_data_i[111:96], wb_data_i[79:64], wb_data_i[47:32], wb_data_i[15:0]};
      default:
      chunk = {32'd0, wb_data_i[103:96], wb_data_i[71:64], wb_data_i[39:32], wb_data_i[7:0]};
    endcase
  end

  // Place them in their half or quarter of the destination EG
  wire gather = (wb_gather_i != KDY_FPU_GATHER_NONE);
  wire quarter = (wb_gather_i == KDY_FPU_GATHER_8);
  reg [127:0] placed;
  reg [3:0] placed_words;

  always @* begin
    if (quarter) begin
      placed = {4{chunk[31:0]}};
      placed_words = 4'b0001 << wb_part_i;
    end else begin
      placed = {2{chunk}};
      placed_words = wb_part_i[0] ? 4'b1100 : 4'b0011;
    end
  end

  // An EG is complete at its top part or at the instruction's last micro-op
  wire gather_end = wb_last_i | (quarter ? (wb_part_i == 2'd3) : wb_part_i[0]);

  // Hold the earlier parts of the EG. The top word always comes from the
  // completing micro-op, so three words are held.
  reg [95:0] gather_q;
  reg [11:0] gather_be_q;
  wire gather_keep = e_fire & ~wb_rsp_i & ~wb_mask_i & gather & ~gather_end;
  wire [127:0] gathered;
  integer word;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_be_q <= 12'd0;
    end else if (e_fire & ~wb_rsp_i & ~wb_mask_i & gather) begin
      gather_be_q <= gather_end ? 12'd0 : (gather_be_q | wb_be_i[11:0]);
    end
  end

  always @(posedge clk_i) begin
    if (gather_keep) begin
      for (word = 0; word < 3; word = word + 1) begin
        if (placed_words[word]) gather_q[32*word+:32] <= placed[32*word+:32];
      end
    end
  end

  assign gathered = {
    placed[127:96],
    placed_words[2] ? placed[95:64] : gather_q[95:64],
    placed_words[1] ? placed[63:32] : gather_q[63:32],
    placed_words[0] ? placed[31:0] : gather_q[31:0]
  };

  // Accumulate the flags of each instruction
  reg  [4:0] flags_acc_q;
  wire [4:0] flags_next = flags_acc_q | wb_flags_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_acc_q <= 5'd0;
    end else if (e_instr) begin
      flags_acc_q <= wb_last_i ? 5'd0 : flags_next;
    end
  end

  // Write stage
  reg [EG_W-1:0] w_eg_q;
  reg [KDY_DLEN-1:0] w_data_q;
  reg [15:0] w_be_q;
  reg [ID_W-1:0] w_id_q;
  reg w_last_q;
  reg [PROG_W-1:0] w_prog_q;
  reg [4:0] w_fflags_q;
  reg [EG_W-1:0] n_eg_q;
  reg [KDY_DLEN-1:0] n_data_q;
  reg [15:0] n_be_q;
  reg [ID_W-1:0] n_id_q;
  reg n_last_q;
  reg [PROG_W-1:0] n_prog_q;
  reg [4:0] n_fflags_q;

  wire w_push = e_instr & (wb_mask_i ? wb_last_i : gather ? gather_end : 1'b1);

  reg [127:0] w_data_next;
  reg [15:0] w_be_next;

  always @* begin
    if (wb_mask_i) begin
      w_data_next = mask_data;
      w_be_next   = mask_be;
    end else if (gather) begin
      w_data_next = gathered;
      w_be_next   = {4'd0, gather_be_q} | wb_be_i;
    end else begin
      w_data_next = wb_data_i;
      w_be_next   = wb_be_i;
    end
  end

  // Count the held EGs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= 2'd0;
    end else if (w_push && !w_fire) begin
      w_count_q <= w_count_q + 1'b1;
    end else if (w_fire && !w_push) begin
      w_count_q <= w_count_q - 1'b1;
    end
  end

  // Load the head from a new result or from the second entry
  wire head_new = w_push & ((w_count_q == 2'd0) | ((w_count_q == 2'd1) & w_fire));
  wire head_next = w_fire & (w_count_q == 2'd2);
  wire next_new = w_push & (w_count_q == 2'd1) & ~w_fire;

  always @(posedge clk_i) begin
    if (head_new) begin
      w_eg_q <= wb_eg_i;
      w_data_q <= w_data_next;
      w_be_q <= w_be_next;
      w_id_q <= wb_id_i;
      w_last_q <= wb_last_i;
      w_prog_q <= {1'b0, wb_idx_i} + 1'b1;
      w_fflags_q <= flags_next;
    end else if (head_next) begin
      w_eg_q <= n_eg_q;
      w_data_q <= n_data_q;
      w_be_q <= n_be_q;
      w_id_q <= n_id_q;
      w_last_q <= n_last_q;
      w_prog_q <= n_prog_q;
      w_fflags_q <= n_fflags_q;
    end
    if (next_new) begin
      n_eg_q <= wb_eg_i;
      n_data_q <= w_data_next;
      n_be_q <= w_be_next;
      n_id_q <= wb_id_i;
      n_last_q <= wb_last_i;
      n_prog_q <= {1'b0, wb_idx_i} + 1'b1;
      n_fflags_q <= flags_next;
    end
  end

  // Check the head's write a cycle ahead. The port shows the head while its
  // answer is no, and otherwise the EG that moves into the head next: the
  // second entry when both are held, or else the arriving result. A
  // reduction step of the permute pipe carries no in-flight ID of this pipe,
  // so it must not raise the check.
  reg  w_ok_q;
  wire w_wait = w_valid & ~w_ok_q;

  assign wb_chk_valid_o = w_wait | hold | (wb_valid_i & ~wb_rsp_i);
  assign wb_chk_id_o = w_wait ? w_id_q : hold ? n_id_q : wb_id_i;
  assign wb_chk_eg_o = w_wait ? w_eg_q : hold ? n_eg_q : wb_eg_i;

  // Keep the answer of an allowed head until it is written
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ok_q <= 1'b0;
    end else if (!(w_valid & w_ok_q) | w_fire) begin
      w_ok_q <= wb_chk_ok_i;
    end
  end

  assign wb_req_o = w_valid & w_ok_q;
  assign wb_eg_o = w_eg_q;
  assign wb_data_o = w_data_q;
  assign wb_be_o = w_be_q;

  // Done replaces the progress update of the final write
  assign wb_upd_valid_o = w_fire & ~w_last_q;
  assign wb_upd_id_o = w_id_q;
  assign wb_upd_prog_o = w_prog_q;
  assign wb_done_valid_o = w_fire & w_last_q;
  assign wb_done_id_o = w_id_q;
  assign wb_done_fflags_o = w_fflags_q;

endmodule
