// In-flight table

module kdy_seq_ift (
    clk_i,
    rst_ni,
    alloc_valid_i,
    alloc_dst_v_i,
    alloc_dst_base_i,
    alloc_dst_cnt_i,
    alloc_dst_rows_i,
    alloc_src_v_i,
    alloc_src_base_i,
    alloc_src_cnt_i,
    alloc_v0_v_i,
    alloc_late_i,
    alloc_fpu_i,
    alloc_fp_red_i,
    alloc_slot_i,
    alloc_id_o,
    ift_room_o,
    ift_empty_o,
    alu_dst_upd_valid_i,
    alu_dst_upd_id_i,
    alu_dst_upd_prog_i,
    ldu_dst_upd_valid_i,
    ldu_dst_upd_id_i,
    ldu_dst_upd_prog_i,
    fpu_dst_upd_valid_i,
    fpu_dst_upd_id_i,
    fpu_dst_upd_prog_i,
    prm_dst_upd_valid_i,
    prm_dst_upd_id_i,
    prm_dst_upd_prog_i,
    alu_src_upd_valid_i,
    alu_src_upd_id_i,
    alu_src_upd_prog_i,
    stu_src_upd_valid_i,
    stu_src_upd_id_i,
    stu_src_upd_prog_i,
    adr_src_upd_valid_i,
    adr_src_upd_id_i,
    adr_src_upd_prog_i,
    fpu_src_upd_valid_i,
    fpu_src_upd_id_i,
    fpu_src_upd_prog_i,
    prm_src_upd_valid_i,
    prm_src_upd_id_i,
    prm_src_upd_prog_i,
    alu_done_valid_i,
    alu_done_id_i,
    ldu_done_valid_i,
    ldu_done_id_i,
    stu_done_valid_i,
    stu_done_id_i,
    fpu_done_valid_i,
    fpu_done_id_i,
    prm_done_valid_i,
    prm_done_id_i,
    xlt_id_i,
    xlt_slot_o,
    late_alu_done_o,
    late_alu_slot_o,
    late_fpu_done_o,
    late_fpu_slot_o,
    late_prm_done_o,
    late_prm_slot_o,
    entry_live_o,
    entry_wrap_o,
    entry_fpu_o,
    entry_fp_red_o,
    entry_dst_next_o,
    entry_dst_end_o,
    entry_dst_rows_o,
    entry_dst_row_o,
    entry_src_next_o,
    entry_src_end_o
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
  localparam VEC_SRCS = 3;
  localparam V0_NEXT_W = 2;
  localparam [BOUND_W-1:0] V0_END = 2;
  localparam GROUPS_W = IFT_DEPTH * BOUND_W;
  localparam SRC_GROUPS_W = IFT_DEPTH * KDY_SRCS * BOUND_W;

  input wire clk_i;
  input wire rst_ni;

  input wire alloc_valid_i;
  input wire alloc_dst_v_i;
  input wire [KDY_EG_W-1:0] alloc_dst_base_i;
  input wire [KDY_EGCNT_W-1:0] alloc_dst_cnt_i;
  input wire [KDY_EGCNT_W-1:0] alloc_dst_rows_i;
  input wire [VEC_SRCS-1:0] alloc_src_v_i;
  input wire [VEC_SRCS*KDY_EG_W-1:0] alloc_src_base_i;
  input wire [VEC_SRCS*KDY_EGCNT_W-1:0] alloc_src_cnt_i;
  input wire alloc_v0_v_i;
  input wire alloc_late_i;
  input wire alloc_fpu_i;
  input wire alloc_fp_red_i;
  input wire [KDY_RQ_IDX_W-1:0] alloc_slot_i;
  output wire [IFT_ID_W-1:0] alloc_id_o;
  output wire ift_room_o;
  output wire ift_empty_o;

  // Updates and dones name live entries, which the index alone tells apart.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire alu_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] alu_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] alu_dst_upd_prog_i;
  input wire ldu_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] ldu_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] ldu_dst_upd_prog_i;
  input wire fpu_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] fpu_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] fpu_dst_upd_prog_i;
  input wire prm_dst_upd_valid_i;
  input wire [IFT_ID_W-1:0] prm_dst_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] prm_dst_upd_prog_i;
  input wire [KDY_SRCS-1:0] alu_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] alu_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] alu_src_upd_prog_i;
  input wire stu_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] stu_src_upd_id_i;
  input wire [KDY_EGCNT_W-1:0] stu_src_upd_prog_i;
  input wire [KDY_SRCS-1:0] adr_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] adr_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] adr_src_upd_prog_i;
  input wire [KDY_SRCS-1:0] fpu_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] fpu_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] fpu_src_upd_prog_i;
  input wire [KDY_SRCS-1:0] prm_src_upd_valid_i;
  input wire [IFT_ID_W-1:0] prm_src_upd_id_i;
  input wire [KDY_SRCS*KDY_EGCNT_W-1:0] prm_src_upd_prog_i;

  input wire alu_done_valid_i;
  input wire [IFT_ID_W-1:0] alu_done_id_i;
  input wire ldu_done_valid_i;
  input wire [IFT_ID_W-1:0] ldu_done_id_i;
  input wire stu_done_valid_i;
  input wire [IFT_ID_W-1:0] stu_done_id_i;
  input wire fpu_done_valid_i;
  input wire [IFT_ID_W-1:0] fpu_done_id_i;
  input wire prm_done_valid_i;
  input wire [IFT_ID_W-1:0] prm_done_id_i;

  input wire [IFT_ID_W-1:0] xlt_id_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [KDY_RQ_IDX_W-1:0] xlt_slot_o;
  output wire late_alu_done_o;
  output wire [KDY_RQ_IDX_W-1:0] late_alu_slot_o;
  output wire late_fpu_done_o;
  output wire [KDY_RQ_IDX_W-1:0] late_fpu_slot_o;
  output wire late_prm_done_o;
  output wire [KDY_RQ_IDX_W-1:0] late_prm_slot_o;

  output wire [IFT_DEPTH-1:0] entry_live_o;
  output wire [IFT_DEPTH-1:0] entry_wrap_o;
  output wire [IFT_DEPTH-1:0] entry_fpu_o;
  output wire [IFT_DEPTH-1:0] entry_fp_red_o;
  output wire [GROUPS_W-1:0] entry_dst_next_o;
  output wire [GROUPS_W-1:0] entry_dst_end_o;
  output wire [IFT_DEPTH*KDY_EGCNT_W-1:0] entry_dst_rows_o;
  output wire [IFT_DEPTH*KDY_EGCNT_W-1:0] entry_dst_row_o;
  output wire [SRC_GROUPS_W-1:0] entry_src_next_o;
  output wire [SRC_GROUPS_W-1:0] entry_src_end_o;

  reg  [              IFT_ID_W-1:0] alloc_ptr_q;
  reg  [              IFT_ID_W-1:0] free_ptr_q;
  reg  [             IFT_DEPTH-1:0] valid_q;
  reg  [             IFT_DEPTH-1:0] done_q;
  reg  [             IFT_DEPTH-1:0] wrap_q;
  reg  [             IFT_DEPTH-1:0] late_q;
  reg  [             IFT_DEPTH-1:0] fpu_q;
  reg  [             IFT_DEPTH-1:0] fp_red_q;
  wire [IFT_DEPTH*KDY_RQ_IDX_W-1:0] entry_slot;
  wire [             IFT_IDX_W-1:0] alloc_idx;
  wire [             IFT_IDX_W-1:0] free_idx;
  wire [             IFT_IDX_W-1:0] xlt_idx;
  wire [             IFT_IDX_W-1:0] late_alu_idx;
  wire [             IFT_IDX_W-1:0] late_fpu_idx;
  wire [             IFT_IDX_W-1:0] late_prm_idx;
  wire                              free_now;

  assign alloc_idx = alloc_ptr_q[IFT_IDX_W-1:0];
  assign free_idx  = free_ptr_q[IFT_IDX_W-1:0];
  assign xlt_idx   = xlt_id_i[IFT_IDX_W-1:0];
  assign late_alu_idx = alu_done_id_i[IFT_IDX_W-1:0];
  assign late_fpu_idx = fpu_done_id_i[IFT_IDX_W-1:0];
  assign late_prm_idx = prm_done_id_i[IFT_IDX_W-1:0];

  // Free the oldest entry once it is done
  assign free_now  = valid_q[free_idx] & done_q[free_idx];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= {IFT_ID_W{1'b0}};
      free_ptr_q  <= {IFT_ID_W{1'b0}};
    end else begin
      if (alloc_valid_i) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (free_now) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
    end
  end

  genvar e;
  genvar s;
  generate
    for (e = 0; e < IFT_DEPTH; e = e + 1) begin : g_ent
      localparam [IFT_IDX_W-1:0] IDX = e;

      wire                    alloc_hit;
      wire                    free_hit;
      wire                    done_hit;
      wire                    alu_dst_hit;
      wire                    ldu_dst_hit;
      wire                    fpu_dst_hit;
      wire                    prm_dst_hit;
      wire [ KDY_EGCNT_W-1:0] dst_prog;
      wire                    alu_src_hit;
      wire                    adr_src_hit;
      wire                    stu_src_hit;
      wire                    fpu_src_hit;
      wire                    prm_src_hit;
      reg  [    KDY_EG_W-1:0] dst_base_q;
      reg  [     BOUND_W-1:0] dst_next_q;
      reg  [     BOUND_W-1:0] dst_end_q;
      reg  [ KDY_EGCNT_W-1:0] dst_rows_q;
      reg  [ KDY_EGCNT_W-1:0] dst_row_q;
      reg  [KDY_RQ_IDX_W-1:0] slot_q;
      reg                     v0_v_q;
      reg  [   V0_NEXT_W-1:0] v0_next_q;
      wire [ KDY_EGCNT_W-1:0] v0_prog;
      wire                    v0_upd;

      assign alloc_hit = alloc_valid_i & (alloc_idx == IDX);
      assign free_hit = free_now & (free_idx == IDX);
      assign done_hit    = (alu_done_valid_i & (alu_done_id_i[IFT_IDX_W-1:0] == IDX)) |
                           (ldu_done_valid_i & (ldu_done_id_i[IFT_IDX_W-1:0] == IDX)) |
                           (stu_done_valid_i & (stu_done_id_i[IFT_IDX_W-1:0] == IDX)) |
                           (fpu_done_valid_i & (fpu_done_id_i[IFT_IDX_W-1:0] == IDX)) |
                           (prm_done_valid_i & (prm_done_id_i[IFT_IDX_W-1:0] == IDX));
      assign alu_dst_hit = alu_dst_upd_valid_i & (alu_dst_upd_id_i[IFT_IDX_W-1:0] == IDX);
      assign ldu_dst_hit = ldu_dst_upd_valid_i & (ldu_dst_upd_id_i[IFT_IDX_W-1:0] == IDX);
      assign fpu_dst_hit = fpu_dst_upd_valid_i & (fpu_dst_upd_id_i[IFT_IDX_W-1:0] == IDX);
      assign prm_dst_hit = prm_dst_upd_valid_i & (prm_dst_upd_id_i[IFT_IDX_W-1:0] == IDX);
      assign dst_prog = alu_dst_hit ? alu_dst_upd_prog_i :
                        fpu_dst_hit ? fpu_dst_upd_prog_i :
                        prm_dst_hit ? prm_dst_upd_prog_i : ldu_dst_upd_prog_i;
      assign alu_src_hit = alu_src_upd_id_i[IFT_IDX_W-1:0] == IDX;
      assign adr_src_hit = adr_src_upd_id_i[IFT_IDX_W-1:0] == IDX;
      assign stu_src_hit = stu_src_upd_id_i[IFT_IDX_W-1:0] == IDX;
      assign fpu_src_hit = fpu_src_upd_id_i[IFT_IDX_W-1:0] == IDX;
      assign prm_src_hit = prm_src_upd_id_i[IFT_IDX_W-1:0] == IDX;

      // Track entry state
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[e] <= 1'b0;
          done_q[e]  <= 1'b0;
        end else if (alloc_hit) begin
          valid_q[e] <= 1'b1;
          done_q[e]  <= 1'b0;
        end else begin
          if (free_hit) begin
            valid_q[e] <= 1'b0;
          end
          if (done_hit) begin
            done_q[e] <= 1'b1;
          end
        end
      end

      // Link the entry to its response slot
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          late_q[e] <= 1'b0;
          slot_q    <= {KDY_RQ_IDX_W{1'b0}};
        end else if (alloc_hit) begin
          late_q[e] <= alloc_late_i;
          slot_q    <= alloc_slot_i;
        end
      end

      // Record which entries use the FP lanes
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fpu_q[e]    <= 1'b0;
          fp_red_q[e] <= 1'b0;
        end else if (alloc_hit) begin
          fpu_q[e]    <= alloc_fpu_i;
          fp_red_q[e] <= alloc_fp_red_i;
        end
      end

      // Capture the entry at allocation
      always @(posedge clk_i) begin
        if (alloc_hit) begin
          wrap_q[e] <= alloc_ptr_q[IFT_ID_W-1];
        end
      end

      // Track destination progress as the lowest unwritten group. A segment load
      // counts rows of every field instead, and its lower bound stays at the base.
      always @(posedge clk_i) begin
        if (alloc_hit) begin
          dst_base_q <= alloc_dst_base_i;
          dst_next_q <= {1'b0, alloc_dst_base_i};
          dst_end_q  <= {1'b0, alloc_dst_base_i} + (alloc_dst_v_i ? {2'b00, alloc_dst_cnt_i} : {BOUND_W{1'b0}});
          dst_rows_q <= alloc_dst_rows_i;
          dst_row_q  <= {KDY_EGCNT_W{1'b0}};
        end else if (alu_dst_hit | ldu_dst_hit | fpu_dst_hit | prm_dst_hit) begin
          if (dst_rows_q == {KDY_EGCNT_W{1'b0}}) begin
            dst_next_q <= {1'b0, dst_base_q} + {2'b00, dst_prog};
          end
          dst_row_q <= dst_prog;
        end
      end

      // Track vector source progress as the lowest group still to be read
      for (s = 0; s < VEC_SRCS; s = s + 1) begin : g_src
        wire                   alu_hit;
        wire                   adr_hit;
        wire                   stu_hit;
        wire                   fpu_hit;
        wire                   prm_hit;
        wire [KDY_EGCNT_W-1:0] prog;
        wire [   KDY_EG_W-1:0] base;
        wire [KDY_EGCNT_W-1:0] cnt;
        reg  [   KDY_EG_W-1:0] base_q;
        reg  [    BOUND_W-1:0] next_q;
        reg  [    BOUND_W-1:0] end_q;

        assign alu_hit = alu_src_upd_valid_i[s] & alu_src_hit;
        assign adr_hit = adr_src_upd_valid_i[s] & adr_src_hit;
        assign stu_hit = (s == KDY_SRC_S3) & stu_src_upd_valid_i & stu_src_hit;
        assign fpu_hit = fpu_src_upd_valid_i[s] & fpu_src_hit;
        assign prm_hit = prm_src_upd_valid_i[s] & prm_src_hit;
        assign prog    = alu_hit ? alu_src_upd_prog_i[s*KDY_EGCNT_W +: KDY_EGCNT_W] :
                         adr_hit ? adr_src_upd_prog_i[s*KDY_EGCNT_W +: KDY_EGCNT_W] :
                         fpu_hit ? fpu_src_upd_prog_i[s*KDY_EGCNT_W +: KDY_EGCNT_W] :
                         prm_hit ? prm_src_upd_prog_i[s*KDY_EGCNT_W +: KDY_EGCNT_W] :
                                   stu_src_upd_prog_i;
        assign base = alloc_src_base_i[s*KDY_EG_W+:KDY_EG_W];
        assign cnt = alloc_src_cnt_i[s*KDY_EGCNT_W+:KDY_EGCNT_W];

        always @(posedge clk_i) begin
          if (alloc_hit) begin
            base_q <= base;
            next_q <= {1'b0, base};
            end_q  <= {1'b0, base} + (alloc_src_v_i[s] ? {2'b00, cnt} : {BOUND_W{1'b0}});
          end else if (alu_hit | adr_hit | stu_hit | fpu_hit | prm_hit) begin
            next_q <= {1'b0, base_q} + {2'b00, prog};
          end
        end

        assign entry_src_next_o[(e*KDY_SRCS+s)*BOUND_W+:BOUND_W] = next_q;
        assign entry_src_end_o[(e*KDY_SRCS+s)*BOUND_W+:BOUND_W]  = end_q;
      end

      // Track v0 as both of its groups whatever vl is. The issue bus carries no
      // mask group count, and a wider range only delays writers of v0.
      assign v0_upd  = (alu_src_upd_valid_i[KDY_SRC_V0] & alu_src_hit) |
                       (adr_src_upd_valid_i[KDY_SRC_V0] & adr_src_hit) |
                       (fpu_src_upd_valid_i[KDY_SRC_V0] & fpu_src_hit) |
                       (prm_src_upd_valid_i[KDY_SRC_V0] & prm_src_hit);
      assign v0_prog = (alu_src_upd_valid_i[KDY_SRC_V0] & alu_src_hit) ?
                       alu_src_upd_prog_i[KDY_SRC_V0*KDY_EGCNT_W +: KDY_EGCNT_W] :
                       (fpu_src_upd_valid_i[KDY_SRC_V0] & fpu_src_hit) ?
                       fpu_src_upd_prog_i[KDY_SRC_V0*KDY_EGCNT_W +: KDY_EGCNT_W] :
                       (prm_src_upd_valid_i[KDY_SRC_V0] & prm_src_hit) ?
                       prm_src_upd_prog_i[KDY_SRC_V0*KDY_EGCNT_W +: KDY_EGCNT_W] :
                       adr_src_upd_prog_i[KDY_SRC_V0*KDY_EGCNT_W +: KDY_EGCNT_W];

      always @(posedge clk_i) begin
        if (alloc_hit) begin
          v0_v_q <= alloc_v0_v_i;
          v0_next_q <= {V0_NEXT_W{1'b0}};
        end else if (v0_upd) begin
          v0_next_q <= (v0_prog >= {{(KDY_EGCNT_W-V0_NEXT_W){1'b0}}, V0_END[V0_NEXT_W-1:0]}) ?
                     V0_END[V0_NEXT_W-1:0] : v0_prog[V0_NEXT_W-1:0];
        end
      end

      assign entry_src_next_o[(e*KDY_SRCS+KDY_SRC_V0)*BOUND_W+:BOUND_W] = {
        {(BOUND_W - V0_NEXT_W) {1'b0}}, v0_next_q
      };
      assign entry_src_end_o[(e*KDY_SRCS+KDY_SRC_V0)*BOUND_W +: BOUND_W] = v0_v_q ? V0_END : {BOUND_W{1'b0}};

      assign entry_dst_next_o[e*BOUND_W+:BOUND_W] = dst_next_q;
      assign entry_dst_end_o[e*BOUND_W+:BOUND_W] = dst_end_q;
      assign entry_dst_rows_o[e*KDY_EGCNT_W+:KDY_EGCNT_W] = dst_rows_q;
      assign entry_dst_row_o[e*KDY_EGCNT_W+:KDY_EGCNT_W] = dst_row_q;
      assign entry_slot[e*KDY_RQ_IDX_W+:KDY_RQ_IDX_W] = slot_q;
    end
  endgenerate

  // Look up response slots
  assign xlt_slot_o   = entry_slot[xlt_idx*KDY_RQ_IDX_W+:KDY_RQ_IDX_W];
  assign late_alu_slot_o = entry_slot[late_alu_idx*KDY_RQ_IDX_W+:KDY_RQ_IDX_W];
  assign late_alu_done_o = alu_done_valid_i & late_q[late_alu_idx];
  assign late_fpu_slot_o = entry_slot[late_fpu_idx*KDY_RQ_IDX_W+:KDY_RQ_IDX_W];
  assign late_fpu_done_o = fpu_done_valid_i & late_q[late_fpu_idx];
  assign late_prm_slot_o = entry_slot[late_prm_idx*KDY_RQ_IDX_W+:KDY_RQ_IDX_W];
  assign late_prm_done_o = prm_done_valid_i & late_q[late_prm_idx];

  assign alloc_id_o   = alloc_ptr_q;
  assign ift_room_o   = ~(&valid_q);
  assign ift_empty_o  = ~(|valid_q);
  assign entry_live_o = valid_q & ~done_q;
  assign entry_wrap_o = wrap_q;

  assign entry_fpu_o    = fpu_q;
  assign entry_fp_red_o = fp_red_q;

endmodule
