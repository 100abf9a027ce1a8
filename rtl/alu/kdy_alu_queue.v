// Integer pipe queue and execute slot

module kdy_alu_queue (
    clk_i,
    rst_ni,
    seq_alu_valid_i,
    seq_iss_id_i,
    dsp_iss_bus_i,
    go_i,
    done_i,
    room_o,
    idle_o,
    slot_valid_o,
    head_o,
    tail_o,
    slot_need_a_o,
    slot_need_b_o,
    slot_need_cf_o,
    slot_keep_a_o,
    enq_a_base_o,
    enq_a_first_o,
    enq_b_base_o,
    enq_b_first_o,
    enq_c_base_o,
    enq_c_first_o,
    a_base_o,
    a_first_o,
    a_last_o,
    b_base_o,
    b_first_o,
    b_last_o,
    c_base_o,
    c_first_o,
    c_last_o,
    slot_id_o,
    x_slot_o,
    x_live_o,
    x_idx_o,
    x_elem_o,
    x_v0_row_o,
    x_first_o,
    x_last_o,
    x_need_a_o,
    x_need_b_o,
    x_need_c_o,
    x_need_v0_o,
    x_op_o,
    x_mode_o,
    x_vxrm_o,
    x_vv_o,
    x_vm_o,
    x_sew_o,
    x_src_sew_o,
    x_ext_log_o,
    x_brep_o,
    x_dst_eg_o,
    x_id_o,
    x_first_low_o,
    x_last_low_o,
    x_a_part_o,
    x_b_part_o,
    x_b_widen_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = 4;
  localparam ID_W = KDY_IFT_ID_W;
  localparam EG_W = KDY_EG_W;
  localparam DATA_W = KDY_DLEN;

  input wire clk_i;
  input wire rst_ni;
  input wire seq_alu_valid_i;
  input wire [ID_W-1:0] seq_iss_id_i;
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  input wire go_i;
  input wire done_i;
  output wire room_o;
  output wire idle_o;
  output wire [1:0] slot_valid_o;
  output wire head_o;
  output wire tail_o;
  output wire [1:0] slot_need_a_o;
  output wire [1:0] slot_need_b_o;
  output wire [1:0] slot_need_cf_o;
  output wire [1:0] slot_keep_a_o;
  output wire [EG_W-1:0] enq_a_base_o;
  output wire [IDX_W-1:0] enq_a_first_o;
  output wire [EG_W-1:0] enq_b_base_o;
  output wire [IDX_W-1:0] enq_b_first_o;
  output wire [EG_W-1:0] enq_c_base_o;
  output wire [IDX_W-1:0] enq_c_first_o;
  output wire [2*EG_W-1:0] a_base_o;
  output wire [2*IDX_W-1:0] a_first_o;
  output wire [2*IDX_W-1:0] a_last_o;
  output wire [2*EG_W-1:0] b_base_o;
  output wire [2*IDX_W-1:0] b_first_o;
  output wire [2*IDX_W-1:0] b_last_o;
  output wire [2*EG_W-1:0] c_base_o;
  output wire [2*IDX_W-1:0] c_first_o;
  output wire [2*IDX_W-1:0] c_last_o;
  output wire [2*ID_W-1:0] slot_id_o;
  output wire x_slot_o;
  output wire x_live_o;
  output wire [IDX_W-1:0] x_idx_o;
  output wire [7:0] x_elem_o;
  output wire [15:0] x_v0_row_o;
  output wire x_first_o;
  output wire x_last_o;
  output wire x_need_a_o;
  output wire x_need_b_o;
  output wire x_need_c_o;
  output wire x_need_v0_o;
  output wire [6:0] x_op_o;
  output wire [KDY_ALU_MODE_W-1:0] x_mode_o;
  output wire [1:0] x_vxrm_o;
  output wire x_vv_o;
  output wire x_vm_o;
  output wire [1:0] x_sew_o;
  output wire [1:0] x_src_sew_o;
  output wire [1:0] x_ext_log_o;
  output wire [DATA_W-1:0] x_brep_o;
  output wire [EG_W-1:0] x_dst_eg_o;
  output wire [ID_W-1:0] x_id_o;
  output wire [3:0] x_first_low_o;
  output wire [3:0] x_last_low_o;
  output wire [2:0] x_a_part_o;
  output wire x_b_part_o;
  output wire x_b_widen_o;

  // Decode the issued instruction
  wire [6:0] iss_op = dsp_iss_bus_i[KDY_ISS_OP+:KDY_ISS_OP_W];
  wire [1:0] iss_opsrc = dsp_iss_bus_i[KDY_ISS_OPSRC+:KDY_ISS_OPSRC_W];
  wire iss_vm = dsp_iss_bus_i[KDY_ISS_VM];
  wire [1:0] iss_sew = dsp_iss_bus_i[KDY_ISS_SEW+:2];
  wire [7:0] iss_vl = dsp_iss_bus_i[KDY_ISS_VL+:8];
  wire [KDY_VSTART_W-1:0] iss_vstart = dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
  wire [1:0] iss_vxrm = dsp_iss_bus_i[KDY_ISS_VXRM+:2];
  wire [63:0] iss_scalar = dsp_iss_bus_i[KDY_ISS_SCALAR+:64];
  wire [EG_W-1:0] iss_dst_base = dsp_iss_bus_i[KDY_ISS_DST_BASE+:EG_W];
  wire [EG_W-1:0] iss_s1_base = dsp_iss_bus_i[KDY_ISS_S1_BASE+:EG_W];
  wire [EG_W-1:0] iss_s2_base = dsp_iss_bus_i[KDY_ISS_S2_BASE+:EG_W];

  wire [6:0] iss_lop;
  wire [KDY_ALU_MODE_W-1:0] iss_mode;
  wire [1:0] iss_lsew;
  wire [1:0] iss_ext_log;
  wire iss_b_half;
  wire iss_csrc;
  wire iss_mask_dst;
  wire iss_vv;
  wire iss_need_a;
  wire iss_need_b;
  wire [IDX_W-1:0] iss_first;
  wire [IDX_W-1:0] iss_last;
  wire [3:0] iss_first_low;
  wire [3:0] iss_last_low;
  wire iss_mlast;

  kdy_alu_dec u_dec (
      .op_i       (iss_op),
      .opsrc_i    (iss_opsrc),
      .vm_i       (iss_vm),
      .sew_i      (iss_sew),
      .vl_i       (iss_vl),
      .vstart_i   (iss_vstart),
      .lop_o      (iss_lop),
      .mode_o     (iss_mode),
      .lsew_o     (iss_lsew),
      .ext_log_o  (iss_ext_log),
      .b_half_o   (iss_b_half),
      .csrc_o     (iss_csrc),
      .mask_dst_o (iss_mask_dst),
      .vv_o       (iss_vv),
      .need_a_o   (iss_need_a),
      .need_b_o   (iss_need_b),
      .first_o    (iss_first),
      .last_o     (iss_last),
      .first_low_o(iss_first_low),
      .last_low_o (iss_last_low),
      .mlast_o    (iss_mlast)
  );

  // Enqueue the operand fetches of a new instruction. A kept A operand is EG 0
  // of its register, read once for the whole instruction.
  wire iss_keep_a = iss_mode[KDY_ALU_M_KEEP_A];
  assign enq_a_base_o  = iss_s2_base;
  assign enq_a_first_o = iss_keep_a ? {IDX_W{1'b0}} : iss_first >> iss_ext_log;
  assign enq_b_base_o  = iss_s1_base;
  assign enq_b_first_o = iss_first >> iss_b_half;
  assign enq_c_base_o  = iss_dst_base;
  assign enq_c_first_o = iss_mask_dst ? {3'd0, iss_vstart[7]} : iss_first;

  // Pipe queue
  reg [               1:0] pq_valid_q;
  reg                      pq_head_q;
  reg                      pq_tail_q;
  reg [          ID_W-1:0] pq_id_q       [0:1];
  reg [               6:0] pq_op_q       [0:1];
  reg [KDY_ALU_MODE_W-1:0] pq_mode_q     [0:1];
  reg [               1:0] pq_vxrm_q     [0:1];
  reg                      pq_vv_q       [0:1];
  reg                      pq_vm_q       [0:1];
  reg [               1:0] pq_sew_q      [0:1];
  reg [               1:0] pq_ext_log_q  [0:1];
  reg [              63:0] pq_scalar_q   [0:1];
  reg [          EG_W-1:0] pq_dst_base_q [0:1];
  reg [          EG_W-1:0] pq_s1_base_q  [0:1];
  reg [          EG_W-1:0] pq_s2_base_q  [0:1];
  reg [         IDX_W-1:0] pq_first_q    [0:1];
  reg [         IDX_W-1:0] pq_last_q     [0:1];
  reg [               3:0] pq_first_low_q[0:1];
  reg [               3:0] pq_last_low_q [0:1];
  reg                      pq_mfirst_q   [0:1];
  reg                      pq_mlast_q    [0:1];
  reg [               1:0] pq_need_a_q;
  reg [               1:0] pq_need_b_q;
  reg [               1:0] pq_need_c_q;
  reg [               1:0] pq_need_cf_q;
  reg [               1:0] pq_need_v0_q;

  assign room_o = ~(pq_valid_q[0] & pq_valid_q[1]);
  assign idle_o = ~(pq_valid_q[0] | pq_valid_q[1]);

  // Track occupancy
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_valid_q   <= 2'b00;
      pq_head_q    <= 1'b0;
      pq_tail_q    <= 1'b0;
      pq_need_a_q  <= 2'b00;
      pq_need_b_q  <= 2'b00;
      pq_need_c_q  <= 2'b00;
      pq_need_cf_q <= 2'b00;
      pq_need_v0_q <= 2'b00;
    end else begin
      if (done_i) begin
        pq_valid_q[pq_head_q] <= 1'b0;
        pq_head_q             <= ~pq_head_q;
      end
      if (seq_alu_valid_i) begin
        pq_valid_q[pq_tail_q]   <= 1'b1;
        pq_tail_q               <= ~pq_tail_q;
        pq_need_a_q[pq_tail_q]  <= iss_need_a;
        pq_need_b_q[pq_tail_q]  <= iss_need_b;
        pq_need_c_q[pq_tail_q]  <= iss_mask_dst;
        pq_need_cf_q[pq_tail_q] <= iss_mask_dst | iss_csrc;
        pq_need_v0_q[pq_tail_q] <= ~iss_vm;
      end
    end
  end

  // Hold the instruction fields
  always @(posedge clk_i) begin
    if (seq_alu_valid_i) begin
      pq_id_q[pq_tail_q]        <= seq_iss_id_i;
      pq_op_q[pq_tail_q]        <= iss_lop;
      pq_mode_q[pq_tail_q]      <= iss_mode;
      pq_vxrm_q[pq_tail_q]      <= iss_vxrm;
      pq_vv_q[pq_tail_q]        <= iss_vv;
      pq_vm_q[pq_tail_q]        <= iss_vm;
      pq_sew_q[pq_tail_q]       <= iss_lsew;
      pq_ext_log_q[pq_tail_q]   <= iss_ext_log;
      pq_scalar_q[pq_tail_q]    <= iss_scalar;
      pq_dst_base_q[pq_tail_q]  <= iss_dst_base;
      pq_s1_base_q[pq_tail_q]   <= iss_s1_base;
      pq_s2_base_q[pq_tail_q]   <= iss_s2_base;
      pq_first_q[pq_tail_q]     <= iss_first;
      pq_last_q[pq_tail_q]      <= iss_last;
      pq_first_low_q[pq_tail_q] <= iss_first_low;
      pq_last_low_q[pq_tail_q]  <= iss_last_low;
      pq_mfirst_q[pq_tail_q]    <= iss_vstart[7];
      pq_mlast_q[pq_tail_q]     <= iss_mlast;
    end
  end

  // Describe both slots to the operand fetches
  assign slot_valid_o = pq_valid_q;
  assign head_o = pq_head_q;
  assign tail_o = pq_tail_q;
  assign slot_need_a_o = pq_need_a_q;
  assign slot_need_b_o = pq_need_b_q;
  assign slot_need_cf_o = pq_need_cf_q;
  assign a_base_o = {pq_s2_base_q[1], pq_s2_base_q[0]};
  assign b_base_o = {pq_s1_base_q[1], pq_s1_base_q[0]};
  assign c_base_o = {pq_dst_base_q[1], pq_dst_base_q[0]};
  wire [1:0] pq_keep_a = {pq_mode_q[1][KDY_ALU_M_KEEP_A], pq_mode_q[0][KDY_ALU_M_KEEP_A]};
  assign slot_keep_a_o = pq_keep_a;
  assign a_first_o = {
    pq_keep_a[1] ? {IDX_W{1'b0}} : pq_first_q[1] >> pq_ext_log_q[1],
    pq_keep_a[0] ? {IDX_W{1'b0}} : pq_first_q[0] >> pq_ext_log_q[0]
  };
  assign a_last_o = {
    pq_keep_a[1] ? {IDX_W{1'b0}} : pq_last_q[1] >> pq_ext_log_q[1],
    pq_keep_a[0] ? {IDX_W{1'b0}} : pq_last_q[0] >> pq_ext_log_q[0]
  };
  assign b_first_o = {
    pq_first_q[1] >> pq_mode_q[1][KDY_ALU_M_B_HALF], pq_first_q[0] >> pq_mode_q[0][KDY_ALU_M_B_HALF]
  };
  assign b_last_o = {
    pq_last_q[1] >> pq_mode_q[1][KDY_ALU_M_B_HALF], pq_last_q[0] >> pq_mode_q[0][KDY_ALU_M_B_HALF]
  };
  assign c_first_o = {
    pq_need_c_q[1] ? {3'd0, pq_mfirst_q[1]} : pq_first_q[1],
    pq_need_c_q[0] ? {3'd0, pq_mfirst_q[0]} : pq_first_q[0]
  };
  assign c_last_o = {
    pq_need_c_q[1] ? {3'd0, pq_mlast_q[1]} : pq_last_q[1],
    pq_need_c_q[0] ? {3'd0, pq_mlast_q[0]} : pq_last_q[0]
  };
  assign slot_id_o = {pq_id_q[1], pq_id_q[0]};

  // Execute stage position
  reg x_slot_q;
  reg [IDX_W-1:0] x_idx_q;
  reg [7:0] x_elem_q;
  reg x_first_q;

  // One-hot copy of x_elem_q[7:4]. It selects the v0 row and keeps the
  // encoded select off the whole mask word.
  reg [15:0] x_v0_row_q;

  // Control fields of the execute slot. They are loaded when the slot is
  // entered or filled, which keeps the slot select out of the lane paths.
  reg x_need_a_q;
  reg x_need_b_q;
  reg x_need_c_q;
  reg x_need_v0_q;
  reg [6:0] x_op_q;
  reg [KDY_ALU_MODE_W-1:0] x_mode_q;
  reg [1:0] x_vxrm_q;
  reg x_vv_q;
  reg x_vm_q;
  reg [1:0] x_sew_q;
  reg [1:0] x_ext_log_q;
  reg [DATA_W-1:0] x_brep_q;
  reg [EG_W-1:0] x_dst_base_q;
  reg [ID_W-1:0] x_id_q;
  reg [IDX_W-1:0] x_end_q;
  reg [3:0] x_first_low_q;
  reg [3:0] x_last_low_q;
  reg [1:0] x_src_sew_q;

  // Operand selects of the micro-op. The part selects repeat the part bits
  // of x_idx_q, and they and the widening flag of B have registers of their
  // own, so the wide operand muxes load neither the step counter nor the
  // mode decode.
  reg [2:0] x_a_part_q;
  reg x_b_part_q;
  reg x_b_widen_q;

  // Decode the slot position
  wire x_b_half = x_mode_q[KDY_ALU_M_B_HALF];
  wire x_last = (x_idx_q == x_end_q);

  // Detect a fill or a turn of the execute slot
  wire x_turn = go_i & x_last;
  wire x_other = ~x_slot_q;
  wire x_fill_same = seq_alu_valid_i & (pq_tail_q == x_slot_q);
  wire x_fill_other = seq_alu_valid_i & (pq_tail_q == x_other);

  // A slot stays valid after its turn until its last write retires it, and
  // a product or rounded result can leave the execute stage while that write
  // waits. Keep a flag per slot that clears at the turn, so that the stage
  // never steps the slot a second time.
  reg [1:0] pq_open_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_open_q <= 2'b00;
    end else begin
      if (x_turn) pq_open_q[x_slot_q] <= 1'b0;
      if (seq_alu_valid_i) pq_open_q[pq_tail_q] <= 1'b1;
    end
  end

  // Compute the element numbers of a new slot and of the next micro-op
  wire [2:0] iss_epe_log = 3'd4 - {1'b0, iss_lsew};
  wire [2:0] other_epe_log = 3'd4 - {1'b0, pq_sew_q[x_other]};
  wire [2:0] x_epe_log = 3'd4 - {1'b0, x_sew_q};
  wire [7:0] iss_elem = {4'd0, iss_first} << iss_epe_log;
  wire [7:0] other_elem = {4'd0, pq_first_q[x_other]} << other_epe_log;
  wire [7:0] x_elem_step = x_elem_q + (8'd1 << x_epe_log);

  // Load the control fields from the issue bus or the other slot
  wire x_load = x_turn | x_fill_same;
  wire x_from_iss = x_turn ? x_fill_other : 1'b1;

  // Compute the part selects of the next micro-op
  wire [IDX_W-1:0] load_first = x_from_iss ? iss_first : pq_first_q[x_other];
  wire [1:0] load_ext_log = x_from_iss ? iss_ext_log : pq_ext_log_q[x_other];
  wire [KDY_ALU_MODE_W-1:0] load_mode = x_from_iss ? iss_mode : pq_mode_q[x_other];
  wire [IDX_W-1:0] x_idx_next = x_load ? load_first : x_idx_q + 1'b1;
  wire [1:0] x_ext_log_next = x_load ? load_ext_log : x_ext_log_q;
  wire x_b_half_next = x_load ? load_mode[KDY_ALU_M_B_HALF] : x_b_half;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_a_part_q <= 3'd0;
      x_b_part_q <= 1'b0;
    end else if (x_load | go_i) begin
      x_a_part_q <= x_idx_next[2:0] & (3'b111 >> (2'd3 - x_ext_log_next));
      x_b_part_q <= x_idx_next[0] & x_b_half_next;
    end
  end

  // Step through the micro-ops of each instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_slot_q    <= 1'b0;
      x_idx_q     <= {IDX_W{1'b0}};
      x_elem_q    <= 8'd0;
      x_v0_row_q  <= 16'd1;
      x_first_q   <= 1'b1;
      x_need_a_q  <= 1'b0;
      x_need_b_q  <= 1'b0;
      x_need_c_q  <= 1'b0;
      x_need_v0_q <= 1'b0;
    end else begin
      if (x_turn) begin
        x_slot_q    <= x_other;
        x_idx_q     <= x_idx_next;
        x_elem_q    <= x_fill_other ? iss_elem : other_elem;
        x_v0_row_q  <= 16'd1 << (x_fill_other ? iss_elem[7:4] : other_elem[7:4]);
        x_first_q   <= 1'b1;
        x_need_a_q  <= x_fill_other ? iss_need_a : pq_need_a_q[x_other];
        x_need_b_q  <= x_fill_other ? iss_need_b : pq_need_b_q[x_other];
        x_need_c_q  <= x_fill_other ? iss_mask_dst : pq_need_c_q[x_other];
        x_need_v0_q <= x_fill_other ? ~iss_vm : pq_need_v0_q[x_other];
      end else if (x_fill_same) begin
        x_idx_q     <= x_idx_next;
        x_elem_q    <= iss_elem;
        x_v0_row_q  <= 16'd1 << iss_elem[7:4];
        x_first_q   <= 1'b1;
        x_need_a_q  <= iss_need_a;
        x_need_b_q  <= iss_need_b;
        x_need_c_q  <= iss_mask_dst;
        x_need_v0_q <= ~iss_vm;
      end else if (go_i) begin
        x_idx_q <= x_idx_next;
        x_elem_q <= x_elem_step;
        x_v0_row_q <= 16'd1 << x_elem_step[7:4];
        x_first_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (x_load) begin
      if (x_from_iss) begin
        x_op_q        <= iss_lop;
        x_mode_q      <= iss_mode;
        x_vxrm_q      <= iss_vxrm;
        x_vv_q        <= iss_vv;
        x_vm_q        <= iss_vm;
        x_sew_q       <= iss_lsew;
        x_ext_log_q   <= iss_ext_log;
        x_dst_base_q  <= iss_dst_base;
        x_id_q        <= seq_iss_id_i;
        x_end_q       <= iss_last;
        x_first_low_q <= iss_first_low;
        x_last_low_q  <= iss_last_low;
      end else begin
        x_op_q        <= pq_op_q[x_other];
        x_mode_q      <= pq_mode_q[x_other];
        x_vxrm_q      <= pq_vxrm_q[x_other];
        x_vv_q        <= pq_vv_q[x_other];
        x_vm_q        <= pq_vm_q[x_other];
        x_sew_q       <= pq_sew_q[x_other];
        x_ext_log_q   <= pq_ext_log_q[x_other];
        x_dst_base_q  <= pq_dst_base_q[x_other];
        x_id_q        <= pq_id_q[x_other];
        x_end_q       <= pq_last_q[x_other];
        x_first_low_q <= pq_first_low_q[x_other];
        x_last_low_q  <= pq_last_low_q[x_other];
      end
    end
  end

  // Find the destination EG of the next micro-op. The write check looks at
  // it in the execute cycle, so it must come from a register, not the adder.
  reg [EG_W-1:0] x_dst_eg_q;
  wire load_need_c = x_from_iss ? iss_mask_dst : pq_need_c_q[x_other];
  wire load_elem_hi = x_from_iss ? iss_elem[7] : other_elem[7];
  wire [EG_W-1:0] load_dst_base = x_from_iss ? iss_dst_base : pq_dst_base_q[x_other];
  wire [IDX_W-1:0] step_idx = x_idx_q + 1'b1;
  wire [IDX_W-1:0] load_dst_idx = load_need_c ? {{(IDX_W - 1) {1'b0}}, load_elem_hi} :
                                  load_mode[KDY_ALU_M_NARROW] ? (load_first >> 1) : load_first;
  wire [IDX_W-1:0] step_dst_idx = x_need_c_q ? {{(IDX_W - 1) {1'b0}}, x_elem_step[7]} :
                                  x_mode_q[KDY_ALU_M_NARROW] ? (step_idx >> 1) : step_idx;

  always @(posedge clk_i) begin
    if (x_load) begin
      x_dst_eg_q <= load_dst_base + {{(EG_W - IDX_W) {1'b0}}, load_dst_idx};
    end else if (go_i) begin
      x_dst_eg_q <= x_dst_base_q + {{(EG_W - IDX_W) {1'b0}}, step_dst_idx};
    end
  end

  // Repeat the scalar operand when the slot is entered, which keeps the
  // repeat out of the execute stage
  wire [63:0] load_scalar = x_from_iss ? iss_scalar : pq_scalar_q[x_other];
  wire [1:0] load_sew = x_from_iss ? iss_lsew : pq_sew_q[x_other];
  wire [1:0] load_src_sew = load_sew - {1'b0, load_mode[KDY_ALU_M_WMUL]};
  wire load_mul = load_mode[KDY_ALU_M_MUL];
  wire [DATA_W-1:0] load_brep;

  kdy_alu_repeat u_repeat (
      .scalar_i(load_scalar),
      .sew_i   (load_src_sew),
      .extend_i(load_mode[KDY_ALU_M_B_HALF] & ~load_mul),
      .signed_i(load_mode[KDY_ALU_M_B_SIGNED]),
      .data_o  (load_brep)
  );

  always @(posedge clk_i) begin
    if (x_load) begin
      x_brep_q    <= load_brep;
      x_src_sew_q <= load_src_sew;
      x_b_widen_q <= load_mode[KDY_ALU_M_B_HALF] & ~load_mul;
    end
  end

  assign x_slot_o      = x_slot_q;
  assign x_live_o      = pq_open_q[x_slot_q];
  assign x_idx_o       = x_idx_q;
  assign x_elem_o      = x_elem_q;
  assign x_v0_row_o    = x_v0_row_q;
  assign x_first_o     = x_first_q;
  assign x_last_o      = x_last;
  assign x_need_a_o    = x_need_a_q;
  assign x_need_b_o    = x_need_b_q;
  assign x_need_c_o    = x_need_c_q;
  assign x_need_v0_o   = x_need_v0_q;
  assign x_op_o        = x_op_q;
  assign x_mode_o      = x_mode_q;
  assign x_vxrm_o      = x_vxrm_q;
  assign x_vv_o        = x_vv_q;
  assign x_vm_o        = x_vm_q;
  assign x_sew_o       = x_sew_q;
  assign x_src_sew_o   = x_src_sew_q;
  assign x_ext_log_o   = x_ext_log_q;
  assign x_brep_o      = x_brep_q;
  assign x_dst_eg_o    = x_dst_eg_q;
  assign x_id_o        = x_id_q;
  assign x_first_low_o = x_first_low_q;
  assign x_last_low_o  = x_last_low_q;
  assign x_a_part_o    = x_a_part_q;
  assign x_b_part_o    = x_b_part_q;
  assign x_b_widen_o   = x_b_widen_q;

endmodule
