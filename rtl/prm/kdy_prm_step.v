// Permute pipe step control

module kdy_prm_step (
    clk_i,
    rst_ni,
    pq_valid_i,
    pq_kind_i,
    pq_prime_i,
    pq_prime_zero_i,
    pq_need_a_i,
    pq_need_b_i,
    pq_lo_i,
    pq_d_first_i,
    pq_d_last_i,
    pq_a_first_i,
    pq_a_last_i,
    pq_offset_eg_i,
    kind_i,
    sub_i,
    sew_i,
    wide_i,
    slup_i,
    red_kind_i,
    mask_kind_i,
    scalar_i,
    hi_i,
    base_i,
    frm_i,
    head_valid_i,
    a_head_i,
    b_scalar_i,
    age_ok_i,
    v0_ok_i,
    w_free_i,
    slide_data_i,
    eg_be_i,
    count_data_i,
    elem0_be_i,
    iota_run_i,
    slot_elem_i,
    elem_last_i,
    gather_go_i,
    gather_active_i,
    gather_idx_end_i,
    g1_go_i,
    g1_last_i,
    g2_valid_i,
    g2_hold_i,
    g2_push_i,
    g2_data_i,
    g2_be_i,
    compress_sel_i,
    compress_fill_i,
    compress_data_i,
    compress_be_i,
    fred_elem_i,
    mask_data_i,
    mask_be_i,
    mask_count_i,
    mask_found_i,
    mask_first_i,
    red_mask_valid_i,
    red_busy_i,
    red_acc_i,
    fpu_req_ready_i,
    fpu_rsp_valid_i,
    fpu_rsp_data_i,
    fpu_rsp_flags_i,
    slot_o,
    load_o,
    run_o,
    prime_o,
    d_o,
    elem_o,
    count_o,
    found_o,
    need_b_o,
    slide_hi_o,
    window_o,
    asm_data_o,
    asm_be_o,
    base_step_o,
    pop_a_o,
    pop_b_o,
    pop_c_o,
    red_init_o,
    red_mask_o,
    red_step_o,
    red_fold_o,
    push_o,
    push_write_o,
    push_data_o,
    push_be_o,
    push_last_o,
    push_scalar_o,
    fflags_o,
    fpu_req_valid_o,
    fpu_req_op_o,
    fpu_req_dbl_o,
    fpu_req_half_o,
    fpu_req_rm_o,
    fpu_req_a_o,
    fpu_req_b_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  `include "kdy_prm.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = KDY_EGCNT_W;
  localparam VL_W = KDY_VL_W;
  localparam DATA_W = KDY_DLEN;
  localparam BYTES = KDY_EG_BYTES;
  localparam KIND_W = KDY_PRM_KIND_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [1:0] pq_valid_i;
  input wire [KIND_W-1:0] pq_kind_i;
  input wire pq_prime_i;
  input wire pq_prime_zero_i;
  input wire pq_need_a_i;
  input wire pq_need_b_i;
  input wire [VL_W-1:0] pq_lo_i;
  input wire [CNT_W-1:0] pq_d_first_i;
  input wire [CNT_W-1:0] pq_d_last_i;
  input wire [CNT_W-1:0] pq_a_first_i;
  input wire [CNT_W-1:0] pq_a_last_i;
  input wire [CNT_W-1:0] pq_offset_eg_i;
  input wire [KIND_W-1:0] kind_i;
  input wire [1:0] sub_i;
  input wire [1:0] sew_i;
  input wire wide_i;
  input wire slup_i;
  input wire red_kind_i;
  input wire mask_kind_i;
  input wire [63:0] scalar_i;
  input wire [VL_W-1:0] hi_i;
  input wire [VL_W-1:0] base_i;
  input wire [2:0] frm_i;
  input wire [2:0] head_valid_i;
  input wire [DATA_W-1:0] a_head_i;
  input wire [63:0] b_scalar_i;
  input wire age_ok_i;
  input wire v0_ok_i;
  input wire w_free_i;
  input wire [DATA_W-1:0] slide_data_i;
  input wire [BYTES-1:0] eg_be_i;
  input wire [DATA_W-1:0] count_data_i;
  input wire [BYTES-1:0] elem0_be_i;
  input wire [4:0] iota_run_i;
  input wire [3:0] slot_elem_i;
  input wire elem_last_i;
  input wire gather_go_i;
  input wire gather_active_i;
  input wire gather_idx_end_i;
  input wire g1_go_i;
  input wire g1_last_i;
  input wire g2_valid_i;
  input wire g2_hold_i;
  input wire g2_push_i;
  input wire [DATA_W-1:0] g2_data_i;
  input wire [BYTES-1:0] g2_be_i;
  input wire compress_sel_i;
  input wire compress_fill_i;
  input wire [DATA_W-1:0] compress_data_i;
  input wire [BYTES-1:0] compress_be_i;
  input wire [63:0] fred_elem_i;
  input wire [DATA_W-1:0] mask_data_i;
  input wire [BYTES-1:0] mask_be_i;
  input wire [7:0] mask_count_i;
  input wire mask_found_i;
  input wire [6:0] mask_first_i;
  input wire red_mask_valid_i;
  input wire red_busy_i;
  input wire [DATA_W-1:0] red_acc_i;
  input wire fpu_req_ready_i;
  input wire fpu_rsp_valid_i;
  input wire [63:0] fpu_rsp_data_i;
  input wire [4:0] fpu_rsp_flags_i;
  output wire slot_o;
  output wire load_o;
  output wire run_o;
  output wire prime_o;
  output wire [CNT_W-1:0] d_o;
  output wire [VL_W-1:0] elem_o;
  output wire [VL_W-1:0] count_o;
  output wire found_o;
  output wire need_b_o;
  output wire [DATA_W-1:0] slide_hi_o;
  output wire [DATA_W-1:0] window_o;
  output wire [DATA_W-1:0] asm_data_o;
  output wire [BYTES-1:0] asm_be_o;
  output wire base_step_o;
  output wire pop_a_o;
  output wire pop_b_o;
  output wire pop_c_o;
  output wire red_init_o;
  output wire red_mask_o;
  output wire red_step_o;
  output wire red_fold_o;
  output wire push_o;
  output wire push_write_o;
  output wire [DATA_W-1:0] push_data_o;
  output wire [BYTES-1:0] push_be_o;
  output wire push_last_o;
  output wire [63:0] push_scalar_o;
  output wire [4:0] fflags_o;
  output wire fpu_req_valid_o;
  output wire [1:0] fpu_req_op_o;
  output wire fpu_req_dbl_o;
  output wire fpu_req_half_o;
  output wire [2:0] fpu_req_rm_o;
  output wire [63:0] fpu_req_a_o;
  output wire [63:0] fpu_req_b_o;

  // Execute phases
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_AGE = 3'd1;
  localparam [2:0] PH_PRIME = 3'd2;
  localparam [2:0] PH_RUN = 3'd3;
  localparam [2:0] PH_FOLD = 3'd4;
  localparam [2:0] PH_FREQ = 3'd5;
  localparam [2:0] PH_FWAIT = 3'd6;
  localparam [2:0] PH_FLUSH = 3'd7;

  // Operand queue heads, A to C
  wire a_valid = head_valid_i[0];
  wire b_valid = head_valid_i[1];
  wire c_valid = head_valid_i[2];

  // Phase and walk state
  reg [2:0] x_phase_q;
  reg x_slot_q;
  reg [CNT_W-1:0] x_d_q;
  reg [CNT_W-1:0] x_src_q;
  reg [VL_W-1:0] x_elem_q;
  reg x_first_q;
  reg [VL_W-1:0] x_count_q;
  reg x_found_q;
  reg [7:0] x_first_idx_q;
  reg [1:0] x_fold_q;
  reg [63:0] x_facc_q;
  reg [63:0] x_felem_q;
  reg x_fstage_q;
  reg [4:0] x_fflags_q;
  reg [DATA_W-1:0] x_window_q;
  reg [DATA_W-1:0] asm_data_q;
  reg [BYTES-1:0] asm_be_q;

  // Walk limits, loaded when the slot is entered
  reg x_prime_zero_q;
  reg [CNT_W-1:0] x_d_last_q;
  reg x_need_a_q;
  reg x_need_b_q;
  reg [CNT_W-1:0] x_a_last_q;
  reg [CNT_W-1:0] x_offset_eg_q;

  // A slot stays valid after its turn until its last write retires it, so
  // mark it once entered to keep the stage from running it a second time
  reg [1:0] x_taken_q;
  wire [1:0] pq_open = pq_valid_i & ~x_taken_q;
  wire x_load = (x_phase_q == PH_IDLE) & pq_open[x_slot_q];
  wire x_run = (x_phase_q == PH_RUN);

  // Clear the mark when the queue frees the slot
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_taken_q <= 2'b00;
    end else begin
      x_taken_q[0] <= pq_valid_i[0] & (x_taken_q[0] | (x_load & ~x_slot_q));
      x_taken_q[1] <= pq_valid_i[1] & (x_taken_q[1] | (x_load & x_slot_q));
    end
  end

  always @(posedge clk_i) begin
    if (x_load) begin
      x_prime_zero_q <= pq_prime_zero_i;
      x_d_last_q <= pq_d_last_i;
      x_need_a_q <= pq_need_a_i;
      x_need_b_q <= pq_need_b_i;
      x_a_last_q <= pq_a_last_i;
      x_offset_eg_q <= pq_offset_eg_i;
    end
  end

  // Slide data
  wire a_avail = x_need_a_q & (x_src_q <= x_a_last_q) & (~slup_i | (x_d_q >= x_offset_eg_q));
  wire [DATA_W-1:0] slide_hi = a_avail ? a_head_i : {DATA_W{1'b0}};

  // Step helpers
  wire [3:0] x_epe_mask = 4'hf >> sew_i;
  wire x_eg_last = (x_d_q == x_d_last_q);
  wire x_slide = (kind_i == KDY_PRM_MOVE) | (kind_i == KDY_PRM_SLDN) | (kind_i == KDY_PRM_SLUP);
  wire [VL_W-1:0] x_base_next = base_i + {4'd0, x_epe_mask} + 9'd1;
  wire iota_mask_end = x_eg_last | (x_base_next[6:0] == 7'd0);
  wire [1:0] red_folds = 2'd3 - (sew_i + {1'b0, wide_i});
  wire fred_binary16 = (sew_i == KDY_ISS_SEW_E16);
  wire fred_dbl_add = (sew_i == KDY_ISS_SEW_E64) | (wide_i & (sew_i == KDY_ISS_SEW_E32));
  wire [1:0] fred_op = sub_i[1] ? (sub_i[0] ? KDY_PRM_FOP_MAX : KDY_PRM_FOP_MIN) : KDY_PRM_FOP_ADD;
  wire fred_widen = wide_i & ~x_fstage_q;

  // Scalar results
  reg [63:0] mvxs_value;

  always @* begin
    case (sew_i)
      2'd0: mvxs_value = {{56{a_head_i[7]}}, a_head_i[7:0]};
      2'd1: mvxs_value = {{48{a_head_i[15] | sub_i[0]}}, a_head_i[15:0]};
      2'd2: mvxs_value = {{32{a_head_i[31] | sub_i[0]}}, a_head_i[31:0]};
      default: mvxs_value = a_head_i[63:0];
    endcase
  end

  wire [VL_W-1:0] cpop_total = x_count_q + {1'b0, mask_count_i};
  wire [63:0] first_value = x_found_q ? {56'd0, x_first_idx_q} :
                            (mask_found_i ? {56'd0, x_d_q[0], mask_first_i} : {64{1'b1}});

  // Keep the write and assembly registers for a gather EG that waits there
  wire w_room = w_free_i & ~g2_hold_i;

  // Choose the step of the current phase and kind
  reg x_go;
  reg x_turn;
  reg [2:0] x_phase_next;
  reg push;
  reg push_write;
  reg [DATA_W-1:0] push_data;
  reg [BYTES-1:0] push_be;
  reg push_last;
  reg [63:0] push_scalar;
  reg pop_a;
  reg pop_b;
  reg pop_c;
  reg red_init_r;
  reg red_mask_r;
  reg red_step_r;
  reg red_fold_r;
  reg fred_req;

  always @* begin
    x_go = 1'b0;
    x_turn = 1'b0;
    x_phase_next = x_phase_q;
    push = 1'b0;
    push_write = 1'b1;
    push_data = slide_data_i;
    push_be = eg_be_i;
    push_last = x_eg_last;
    push_scalar = 64'd0;
    pop_a = 1'b0;
    pop_b = 1'b0;
    pop_c = 1'b0;
    red_init_r = 1'b0;
    red_mask_r = 1'b0;
    red_step_r = 1'b0;
    red_fold_r = 1'b0;
    fred_req = 1'b0;
    case (x_phase_q)
      PH_AGE: begin
        if (age_ok_i) x_phase_next = PH_RUN;
      end
      PH_PRIME: begin
        if (kind_i == KDY_PRM_SLDN ? a_avail : ~x_prime_zero_q) begin
          x_go  = a_valid;
          pop_a = a_valid;
        end else begin
          x_go = 1'b1;
        end
        if (x_go) x_phase_next = PH_RUN;
      end
      PH_RUN: begin
        case (kind_i)
          KDY_PRM_MOVE, KDY_PRM_SLDN, KDY_PRM_SLUP: begin
            x_go   = (~a_avail | a_valid) & v0_ok_i & w_room;
            push   = x_go;
            pop_a  = x_go & a_avail;
            x_turn = x_go & x_eg_last;
          end
          KDY_PRM_VID, KDY_PRM_IOTA, KDY_PRM_MVSX: begin
            x_go = ((kind_i != KDY_PRM_IOTA) | a_valid) & v0_ok_i & w_room;
            push = x_go;
            push_data = (kind_i == KDY_PRM_MVSX) ? {64'd0, scalar_i} : count_data_i;
            if (kind_i == KDY_PRM_MVSX) push_be = elem0_be_i;
            pop_a  = x_go & (kind_i == KDY_PRM_IOTA) & iota_mask_end;
            x_turn = x_go & x_eg_last;
          end
          KDY_PRM_MLOGIC, KDY_PRM_MSET, KDY_PRM_CPOP, KDY_PRM_FIRST: begin
            x_go = a_valid & (~x_need_b_q | b_valid) &
                   ((kind_i != KDY_PRM_MLOGIC && kind_i != KDY_PRM_MSET) | c_valid) & v0_ok_i &
                   (((kind_i != KDY_PRM_MLOGIC && kind_i != KDY_PRM_MSET) & ~x_eg_last) | w_room);
            pop_a = x_go;
            pop_b = x_go & x_need_b_q;
            pop_c = x_go & ((kind_i == KDY_PRM_MLOGIC) | (kind_i == KDY_PRM_MSET));
            push_data = mask_data_i;
            push_be = mask_be_i;
            if (kind_i == KDY_PRM_MLOGIC || kind_i == KDY_PRM_MSET) begin
              push = x_go;
            end else begin
              push = x_go & x_eg_last;
              push_write = 1'b0;
              push_scalar = (kind_i == KDY_PRM_CPOP) ? {55'd0, cpop_total} : first_value;
            end
            x_turn = x_go & x_eg_last;
          end
          KDY_PRM_MVXS: begin
            x_go = a_valid & w_room;
            push = x_go;
            push_write = 1'b0;
            push_last = 1'b1;
            push_scalar = mvxs_value;
            pop_a = x_go;
            x_turn = x_go;
          end
          KDY_PRM_RED: begin
            // Take each EG's active mask a cycle ahead of its data, already
            // alongside the scalar load
            red_mask_r = v0_ok_i & ~(red_mask_valid_i & (x_src_q == x_a_last_q)) &
                         (~red_mask_valid_i | (~x_first_q & a_valid));
            if (x_first_q) begin
              x_go = b_valid;
              pop_b = x_go;
              red_init_r = x_go;
            end else begin
              x_go = a_valid & red_mask_valid_i;
              pop_a = x_go;
              red_step_r = x_go;
              if (x_go && x_src_q == x_a_last_q) x_phase_next = PH_FOLD;
            end
          end
          KDY_PRM_FRED: begin
            if (x_first_q) begin
              x_go  = b_valid;
              pop_b = x_go;
            end else begin
              x_go  = a_valid & v0_ok_i;
              pop_a = x_go & ((slot_elem_i == x_epe_mask) | elem_last_i);
              if (x_go && gather_active_i) x_phase_next = PH_FREQ;
              else if (x_go && elem_last_i) x_phase_next = PH_FLUSH;
            end
          end
          KDY_PRM_COMPRESS: begin
            x_go = a_valid & b_valid & ~g2_hold_i & (~compress_fill_i | w_room);
            push = x_go & compress_fill_i;
            push_data = compress_data_i;
            push_be = compress_be_i;
            pop_a = x_go & ((slot_elem_i == x_epe_mask) | elem_last_i);
            pop_b = x_go & ((x_elem_q[6:0] == 7'h7f) | elem_last_i);
            if (x_go && elem_last_i) x_phase_next = PH_FLUSH;
          end
          default: begin
            // Gather steps run in the element stage above
            x_go   = gather_go_i;
            pop_b  = gather_go_i & x_need_b_q & (gather_idx_end_i | elem_last_i);
            x_turn = g1_go_i & g1_last_i;
          end
        endcase
      end
      PH_FOLD: begin
        if (!red_busy_i) begin
          x_go = 1'b1;
          red_fold_r = 1'b1;
          if (x_fold_q == red_folds) x_phase_next = PH_FLUSH;
        end
      end
      PH_FREQ: begin
        fred_req = 1'b1;
        if (fpu_req_ready_i) x_phase_next = PH_FWAIT;
      end
      PH_FWAIT: begin
        if (fpu_rsp_valid_i) begin
          if (fred_widen) x_phase_next = PH_FREQ;
          else if (x_elem_q == hi_i) x_phase_next = PH_FLUSH;
          else x_phase_next = PH_RUN;
        end
      end
      PH_FLUSH: begin
        if (kind_i == KDY_PRM_COMPRESS) begin
          if (x_d_q > x_d_last_q) begin
            x_turn = 1'b1;
          end else begin
            x_go = w_room;
            push = w_room;
            push_data = asm_data_q;
            push_be = asm_be_q;
            x_turn = w_room & x_eg_last;
          end
        end else begin
          x_go = w_room;
          push = w_room;
          push_data = kind_i == KDY_PRM_RED ? red_acc_i : {64'd0, x_facc_q};
          push_be = elem0_be_i;
          push_last = 1'b1;
          x_turn = w_room;
        end
      end
      default: ;
    endcase
    if (x_turn) x_phase_next = PH_IDLE;
  end

  // Advance the execute stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_phase_q <= PH_IDLE;
      x_slot_q  <= 1'b0;
    end else if (x_load) begin
      if (pq_kind_i == KDY_PRM_FRED) x_phase_q <= PH_AGE;
      else if (pq_prime_i) x_phase_q <= PH_PRIME;
      else x_phase_q <= PH_RUN;
    end else begin
      x_phase_q <= x_phase_next;
      if (x_turn) x_slot_q <= ~x_slot_q;
    end
  end

  wire x_d_step = (push && !g2_valid_i) || (x_run && x_go && mask_kind_i);

  // Walk counters and running results
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_d_q         <= {CNT_W{1'b0}};
      x_src_q       <= {CNT_W{1'b0}};
      x_elem_q      <= {VL_W{1'b0}};
      x_first_q     <= 1'b0;
      x_count_q     <= {VL_W{1'b0}};
      x_found_q     <= 1'b0;
      x_first_idx_q <= 8'd0;
      x_fold_q      <= 2'd0;
      x_fstage_q    <= 1'b0;
      x_fflags_q    <= 5'd0;
    end else if (x_load) begin
      x_d_q      <= pq_d_first_i;
      x_src_q    <= pq_a_first_i;
      x_elem_q   <= (pq_kind_i == KDY_PRM_GATHER) ? pq_lo_i : {VL_W{1'b0}};
      x_first_q  <= 1'b1;
      x_count_q  <= {VL_W{1'b0}};
      x_found_q  <= 1'b0;
      x_fold_q   <= 2'd0;
      x_fstage_q <= 1'b0;
      x_fflags_q <= 5'd0;
    end else begin
      if (x_d_step) x_d_q <= x_d_q + 1'b1;
      if (pop_a) x_src_q <= x_src_q + 1'b1;
      if (x_go && (kind_i == KDY_PRM_RED || kind_i == KDY_PRM_FRED)) x_first_q <= 1'b0;
      if ((x_run && x_go && kind_i == KDY_PRM_COMPRESS) || (x_run && x_go && kind_i == KDY_PRM_FRED && !x_first_q) ||
          gather_go_i) begin
        x_elem_q <= x_elem_q + 1'b1;
      end
      if (x_run && x_go) begin
        case (kind_i)
          KDY_PRM_IOTA: x_count_q <= x_count_q + {4'd0, iota_run_i};
          KDY_PRM_CPOP: x_count_q <= cpop_total;
          KDY_PRM_COMPRESS: x_count_q <= x_count_q + {8'd0, compress_sel_i};
          default: ;
        endcase
      end
      if (x_run && x_go && mask_kind_i) begin
        x_found_q <= mask_found_i;
        if (!x_found_q && mask_found_i) x_first_idx_q <= {x_d_q[0], mask_first_i};
      end
      if (red_fold_r) x_fold_q <= x_fold_q + 1'b1;
      if (x_phase_q == PH_FWAIT && fpu_rsp_valid_i) begin
        x_fstage_q <= fred_widen;
        x_fflags_q <= x_fflags_q | fpu_rsp_flags_i;
      end
    end
  end

  // Collect gathered and compressed elements, and start empty after each write.
  // The gather element stage comes before a new instruction's load, because
  // its last EG can still wait here after the turn.
  wire g2_busy = g2_valid_i | g2_hold_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_be_q <= {BYTES{1'b0}};
    end else if (g2_busy) begin
      asm_be_q <= g2_push_i ? {BYTES{1'b0}} : g2_be_i;
    end else if (x_load) begin
      asm_be_q <= {BYTES{1'b0}};
    end else if (x_run && x_go && kind_i == KDY_PRM_COMPRESS && compress_sel_i) begin
      asm_be_q <= compress_fill_i ? {BYTES{1'b0}} : compress_be_i;
    end else if (x_phase_q == PH_FLUSH && push) begin
      asm_be_q <= {BYTES{1'b0}};
    end
  end

  always @(posedge clk_i) begin
    if (g2_busy) begin
      asm_data_q <= g2_push_i ? {DATA_W{1'b0}} : g2_data_i;
    end else if (x_load) begin
      asm_data_q <= {DATA_W{1'b0}};
    end else if (x_run && x_go && kind_i == KDY_PRM_COMPRESS && compress_sel_i) begin
      asm_data_q <= compress_fill_i ? {DATA_W{1'b0}} : compress_data_i;
    end
    if ((x_phase_q == PH_PRIME && x_go) || (x_run && x_go && x_slide)) begin
      x_window_q <= (x_phase_q == PH_PRIME) ? (pop_a ? a_head_i : {DATA_W{1'b0}}) : slide_hi;
    end
    if (x_run && x_go && kind_i == KDY_PRM_FRED) begin
      if (x_first_q) x_facc_q <= (fred_binary16 & ~wide_i) ? {48'd0, b_scalar_i[15:0]} : b_scalar_i;
      else x_felem_q <= fred_elem_i;
    end
    if (x_phase_q == PH_FWAIT && fpu_rsp_valid_i) begin
      if (fred_widen) x_felem_q <= fpu_rsp_data_i;
      else x_facc_q <= fpu_rsp_data_i;
    end
  end

  // Drive the datapath and the write stage
  assign slot_o = x_slot_q;
  assign load_o = x_load;
  assign run_o = x_run;
  assign prime_o = (x_phase_q == PH_PRIME);
  assign d_o = x_d_q;
  assign elem_o = x_elem_q;
  assign count_o = x_count_q;
  assign found_o = x_found_q;
  assign need_b_o = x_need_b_q;
  assign slide_hi_o = slide_hi;
  assign window_o = x_window_q;
  assign asm_data_o = asm_data_q;
  assign asm_be_o = asm_be_q;
  assign base_step_o = (kind_i == KDY_PRM_RED) ? red_mask_r : red_kind_i ? pop_a : x_d_step;
  assign pop_a_o = pop_a;
  assign pop_b_o = pop_b;
  assign pop_c_o = pop_c;
  assign red_init_o = red_init_r;
  assign red_mask_o = red_mask_r;
  assign red_step_o = red_step_r;
  assign red_fold_o = red_fold_r;
  assign push_o = push;
  assign push_write_o = push_write;
  assign push_data_o = push_data;
  assign push_be_o = push_be;
  assign push_last_o = push_last;
  assign push_scalar_o = push_scalar;
  assign fflags_o = (x_phase_q == PH_FLUSH) ? x_fflags_q : 5'd0;

  // FP reduction service requests, one at a time in element order
  assign fpu_req_valid_o = fred_req;
  assign fpu_req_op_o = fred_widen ? KDY_PRM_FOP_WIDEN : fred_op;
  assign fpu_req_dbl_o = ~fred_widen & fred_dbl_add;
  assign fpu_req_half_o = fred_binary16 & (fred_widen | ~wide_i);
  assign fpu_req_rm_o = frm_i;
  assign fpu_req_a_o = fred_widen ? x_felem_q : x_facc_q;
  assign fpu_req_b_o = x_felem_q;

  // Only the low bits of the next EG base mark an iota mask boundary
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, x_base_next[8:7]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
