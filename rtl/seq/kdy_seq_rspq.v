// Response queue

module kdy_seq_rspq (
    clk_i,
    rst_ni,
    push_valid_i,
    push_final_i,
    push_kind_i,
    push_data_i,
    push_cause_i,
    push_vstart_i,
    push_slot_o,
    rq_room_o,
    rq_empty_o,
    xlt_done_i,
    xlt_slot_i,
    xlt_trap_i,
    xlt_cause_i,
    xlt_tval_i,
    xlt_elem_i,
    late_alu_done_i,
    late_alu_slot_i,
    late_alu_vxsat_i,
    late_fpu_done_i,
    late_fpu_slot_i,
    late_fpu_fflags_i,
    late_prm_done_i,
    late_prm_slot_i,
    late_prm_fflags_i,
    late_prm_scalar_i,
    rsp_valid_o,
    rsp_ready_i,
    rsp_kind_o,
    rsp_scalar_o,
    rsp_vxsat_o,
    rsp_fflags_o,
    rsp_cause_o,
    rsp_tval_o,
    rsp_vstart_o
);

  // Each module uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = KDY_RQ_IDX_W + 1;
  localparam DATA_W = 64;
  localparam CAUSE_W = 5;
  localparam FLAGS_W = 5;

  input wire clk_i;
  input wire rst_ni;

  input wire push_valid_i;
  input wire push_final_i;
  input wire [1:0] push_kind_i;
  input wire [DATA_W-1:0] push_data_i;
  input wire [CAUSE_W-1:0] push_cause_i;
  input wire [KDY_VSTART_W-1:0] push_vstart_i;
  output wire [KDY_RQ_IDX_W-1:0] push_slot_o;
  output wire rq_room_o;
  output wire rq_empty_o;

  input wire xlt_done_i;
  input wire [KDY_RQ_IDX_W-1:0] xlt_slot_i;
  input wire xlt_trap_i;
  input wire [CAUSE_W-1:0] xlt_cause_i;
  input wire [DATA_W-1:0] xlt_tval_i;
  input wire [KDY_VSTART_W-1:0] xlt_elem_i;

  input wire late_alu_done_i;
  input wire [KDY_RQ_IDX_W-1:0] late_alu_slot_i;
  input wire late_alu_vxsat_i;
  input wire late_fpu_done_i;
  input wire [KDY_RQ_IDX_W-1:0] late_fpu_slot_i;
  input wire [FLAGS_W-1:0] late_fpu_fflags_i;
  input wire late_prm_done_i;
  input wire [KDY_RQ_IDX_W-1:0] late_prm_slot_i;
  input wire [FLAGS_W-1:0] late_prm_fflags_i;
  input wire [DATA_W-1:0] late_prm_scalar_i;

  output wire rsp_valid_o;
  input wire rsp_ready_i;
  output wire [1:0] rsp_kind_o;
  output wire [DATA_W-1:0] rsp_scalar_o;
  output wire rsp_vxsat_o;
  output wire [FLAGS_W-1:0] rsp_fflags_o;
  output wire [CAUSE_W-1:0] rsp_cause_o;
  output wire [DATA_W-1:0] rsp_tval_o;
  output wire [KDY_VSTART_W-1:0] rsp_vstart_o;

  reg  [       PTR_W-1:0] head_q;
  reg  [       PTR_W-1:0] tail_q;
  reg  [KDY_RQ_DEPTH-1:0] final_q;
  reg  [             1:0] kind_q        [0:KDY_RQ_DEPTH-1];
  reg  [KDY_RQ_DEPTH-1:0] vxsat_q;
  reg  [     FLAGS_W-1:0] fflags_q      [0:KDY_RQ_DEPTH-1];
  reg  [      DATA_W-1:0] data_q        [0:KDY_RQ_DEPTH-1];
  reg  [     CAUSE_W-1:0] trap_cause_q;
  reg  [      DATA_W-1:0] trap_tval_q;
  reg  [KDY_VSTART_W-1:0] trap_vstart_q;
  wire [KDY_RQ_IDX_W-1:0] head_idx;
  wire [KDY_RQ_IDX_W-1:0] tail_idx;
  wire                    pop;
  wire                    push_trap;

  assign head_idx  = head_q[KDY_RQ_IDX_W-1:0];
  assign tail_idx  = tail_q[KDY_RQ_IDX_W-1:0];
  assign pop       = final_q[head_idx] & rsp_ready_i;
  assign push_trap = push_valid_i & (push_kind_i == KDY_RSP_TRAP);

  // Advance the pointers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= {PTR_W{1'b0}};
      tail_q <= {PTR_W{1'b0}};
    end else begin
      if (push_valid_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < KDY_RQ_DEPTH; i = i + 1) begin : g_slot
      localparam [KDY_RQ_IDX_W-1:0] IDX = i;

      wire push_hit;
      wire xlt_hit;
      wire alu_hit;
      wire fpu_hit;
      wire prm_hit;
      wire pop_hit;

      assign push_hit = push_valid_i & (tail_idx == IDX);
      assign xlt_hit  = xlt_done_i & (xlt_slot_i == IDX);
      assign alu_hit  = late_alu_done_i & (late_alu_slot_i == IDX);
      assign fpu_hit  = late_fpu_done_i & (late_fpu_slot_i == IDX);
      assign prm_hit  = late_prm_done_i & (late_prm_slot_i == IDX);
      assign pop_hit  = pop & (head_idx == IDX);

      // Mark the slot final
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          final_q[i] <= 1'b0;
        end else if (push_hit) begin
          final_q[i] <= push_final_i;
        end else if (xlt_hit | alu_hit | fpu_hit | prm_hit) begin
          final_q[i] <= 1'b1;
        end else if (pop_hit) begin
          final_q[i] <= 1'b0;
        end
      end

      // Record the kind, reset so that the kind output is known from reset
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          kind_q[i] <= KDY_RSP_DONE;
        end else if (push_hit) begin
          kind_q[i] <= push_kind_i;
        end else if (xlt_hit) begin
          kind_q[i] <= xlt_trap_i ? KDY_RSP_TRAP : KDY_RSP_DONE;
        end
      end

      // Record the outcome
      always @(posedge clk_i) begin
        if (push_hit) begin
          vxsat_q[i]  <= 1'b0;
          fflags_q[i] <= {FLAGS_W{1'b0}};
          data_q[i]   <= push_data_i;
        end else begin
          if (alu_hit) begin
            vxsat_q[i] <= late_alu_vxsat_i;
          end
          if (fpu_hit) begin
            fflags_q[i] <= late_fpu_fflags_i;
          end
          if (prm_hit) begin
            fflags_q[i] <= late_prm_fflags_i;
            data_q[i]   <= late_prm_scalar_i;
          end
        end
      end
    end
  endgenerate

  // Hold the trap outcome once for the whole queue. Nothing issues behind a
  // trap until kill, so at most one trap response is queued at a time.
  always @(posedge clk_i) begin
    if (xlt_done_i & xlt_trap_i) begin
      trap_cause_q  <= xlt_cause_i;
      trap_tval_q   <= xlt_tval_i;
      trap_vstart_q <= xlt_elem_i;
    end else if (push_trap) begin
      trap_cause_q  <= push_cause_i;
      trap_tval_q   <= push_data_i;
      trap_vstart_q <= push_vstart_i;
    end
  end

  assign push_slot_o  = tail_idx;
  assign rq_room_o    = ~((head_q[KDY_RQ_IDX_W] != tail_q[KDY_RQ_IDX_W]) & (head_idx == tail_idx));
  assign rq_empty_o   = head_q == tail_q;

  assign rsp_valid_o  = final_q[head_idx];
  assign rsp_kind_o   = kind_q[head_idx];
  assign rsp_scalar_o = data_q[head_idx];
  assign rsp_vxsat_o  = vxsat_q[head_idx];
  assign rsp_fflags_o = fflags_q[head_idx];
  assign rsp_cause_o  = trap_cause_q;
  assign rsp_tval_o   = trap_tval_q;
  assign rsp_vstart_o = trap_vstart_q;

endmodule
