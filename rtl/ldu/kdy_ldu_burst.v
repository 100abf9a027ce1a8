// Load bursts

module kdy_ldu_burst (
    clk_i,
    rst_ni,
    alloc_i,
    entry_idx_o,
    entry_wait_i,
    entry_be_i,
    entry_line_i,
    entry_eew_i,
    entry_priv_i,
    entry_single_i,
    ldu_ar_valid_o,
    axi_ar_ready_i,
    ldu_ar_addr_o,
    ldu_ar_size_o,
    ldu_ar_len_o,
    ldu_ar_prot_o,
    axi_rd_valid_i,
    axi_rd_data_i,
    axi_rd_last_i,
    rd_idx_o,
    rd_dst_off_i,
    rd_rev_i,
    rd_rev_lo_i,
    rd_eew_i,
    rd_slot_i,
    ldu_rd_ready_o,
    rd_free_o,
    win_take_i,
    win_valid_o,
    win_data_o,
    win_lo_o,
    win_hi_o,
    win_eg_o,
    win_slot_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LRQ_W = KDY_LRQ_IDX_W;
  localparam BQ_N = KDY_ROB_SLOTS;
  localparam BQ_W = 4;
  localparam LINE_W = KDY_LINE_W;
  localparam SLOT_W = 2;

  input wire clk_i;
  input wire rst_ni;

  // Load request queue entries, walked in order
  input wire alloc_i;
  output wire [LRQ_W-1:0] entry_idx_o;
  input wire entry_wait_i;
  input wire [KDY_LINE_BYTES-1:0] entry_be_i;
  input wire [LINE_W-1:0] entry_line_i;
  input wire [1:0] entry_eew_i;
  input wire entry_priv_i;
  input wire entry_single_i;

  // Read address channel
  output wire ldu_ar_valid_o;
  input wire axi_ar_ready_i;
  output wire [KDY_PA_W-1:0] ldu_ar_addr_o;
  output wire [2:0] ldu_ar_size_o;
  output wire [1:0] ldu_ar_len_o;
  output wire [2:0] ldu_ar_prot_o;

  // Returned transfers
  input wire axi_rd_valid_i;
  input wire [KDY_AXI_DATA_W-1:0] axi_rd_data_i;
  input wire axi_rd_last_i;
  output wire [LRQ_W-1:0] rd_idx_o;
  input wire [KDY_DOFF_W-1:0] rd_dst_off_i;
  input wire rd_rev_i;
  input wire rd_rev_lo_i;
  input wire [1:0] rd_eew_i;
  input wire [SLOT_W-1:0] rd_slot_i;
  output wire ldu_rd_ready_o;
  output wire rd_free_o;

  // Window towards the assembly
  input wire win_take_i;
  output wire win_valid_o;
  output wire [KDY_DLEN-1:0] win_data_o;
  output wire [KDY_EG_BYTES-1:0] win_lo_o;
  output wire [KDY_EG_BYTES-1:0] win_hi_o;
  output wire [KDY_DOFF_W-5:0] win_eg_o;
  output wire [SLOT_W-1:0] win_slot_o;

  integer i;

  // Burst generator state
  reg gen_busy_q;
  reg [63:0] gen_rem_q;
  reg [1:0] gen_eew_q;
  reg [LINE_W-1:0] gen_line_q;
  reg [LRQ_W-1:0] gen_idx_q;
  reg gen_priv_q;
  reg gen_single_q;
  reg [LRQ_W:0] gen_pend_q;
  reg [LRQ_W-1:0] gen_ptr_q;

  // Load the next entry in the cycle the current one sends its burst, when the entry is
  // one element of a strided, indexed or segment access and so one burst
  wire gen_drain;
  wire gen_load = (~gen_busy_q | gen_drain) & (gen_pend_q != 0) & ~entry_wait_i;

  assign entry_idx_o = gen_ptr_q;

  // Split the remaining bytes into the next burst
  wire [63:0] burst_mask;
  wire [5:0] burst_off;
  wire [2:0] burst_size;
  wire [1:0] burst_len;
  wire burst_last;

  kdy_ldu_ar u_ar (
      .rem_i (gen_rem_q),
      .eew_i (gen_eew_q),
      .mask_o(burst_mask),
      .off_o (burst_off),
      .size_o(burst_size),
      .len_o (burst_len),
      .last_o(burst_last)
  );

  // AR register
  reg              ar_valid_q;
  reg  [     39:0] ar_addr_q;
  reg  [      2:0] ar_size_q;
  reg  [      1:0] ar_len_q;
  reg              ar_priv_q;
  reg  [LRQ_W-1:0] ar_idx_q;
  reg              ar_entry_last_q;

  wire             ar_fire = ar_valid_q & axi_ar_ready_i;
  wire             ar_slot_free = ~ar_valid_q | axi_ar_ready_i;
  wire             gen_emit = gen_busy_q & ar_slot_free;
  assign gen_drain = gen_emit & gen_single_q;

  assign ldu_ar_valid_o = ar_valid_q;
  assign ldu_ar_addr_o = ar_addr_q;
  assign ldu_ar_size_o = ar_size_q;
  assign ldu_ar_len_o = ar_len_q;
  assign ldu_ar_prot_o = {1'b0, 1'b1, ar_priv_q};

  // Outstanding bursts in issue order
  reg [LRQ_W-1:0] bq_idx_q[0:BQ_N-1];
  reg [5:0] bq_off_q[0:BQ_N-1];
  reg [2:0] bq_size_q[0:BQ_N-1];
  reg [BQ_N-1:0] bq_last_q;
  reg [BQ_W-1:0] bq_tail_q;
  reg [BQ_W-1:0] bq_head_q;
  reg rd_mid_q;
  reg [5:0] rd_off_q;

  // Place each returned transfer in its destination EG pair
  wire rd_fire = axi_rd_valid_i & ldu_rd_ready_o;
  wire [LRQ_W-1:0] rd_idx = bq_idx_q[bq_head_q];
  wire [2:0] rd_size = bq_size_q[bq_head_q];
  wire [5:0] rd_off = rd_mid_q ? rd_off_q : bq_off_q[bq_head_q];
  wire [16:0] rd_ones = (17'd1 << (5'd1 << rd_size)) - 17'd1;
  wire [31:0] rd_lanes = {15'd0, rd_ones} << rd_off[3:0];
  wire [KDY_DOFF_W-1:0] rd_base = rd_dst_off_i + {{(KDY_DOFF_W - 6) {1'b0}}, rd_off[5:4], 4'd0};

  assign rd_idx_o = rd_idx;

  // Exchange the element chunks of a reversed request's beat end for end
  reg [127:0] rd_data;
  reg [ 15:0] rd_beat_lanes;
  always @* begin
    for (i = 0; i < 16; i = i + 1) begin
      if (!rd_rev_i) begin
        rd_data[i*8+:8]  = axi_rd_data_i[i*8+:8];
        rd_beat_lanes[i] = rd_lanes[i];
      end else begin
        case (rd_eew_i)
          2'd0: begin
            rd_data[i*8+:8]  = axi_rd_data_i[(i^15)*8+:8];
            rd_beat_lanes[i] = rd_lanes[i^15];
          end
          2'd1: begin
            rd_data[i*8+:8]  = axi_rd_data_i[(i^14)*8+:8];
            rd_beat_lanes[i] = rd_lanes[i^14];
          end
          2'd2: begin
            rd_data[i*8+:8]  = axi_rd_data_i[(i^12)*8+:8];
            rd_beat_lanes[i] = rd_lanes[i^12];
          end
          default: begin
            rd_data[i*8+:8]  = axi_rd_data_i[(i^8)*8+:8];
            rd_beat_lanes[i] = rd_lanes[i^8];
          end
        endcase
      end
    end
  end

  wire [255:0] rd_twice = {rd_data, rd_data} << {rd_base[3:0], 3'd0};
  wire [ 31:0] rd_be = {16'd0, rd_beat_lanes} << rd_base[3:0];
  wire         rd_low_empty = rd_rev_i ? ~rd_rev_lo_i : ~|rd_be[15:0];

  assign rd_free_o = rd_fire & axi_rd_last_i & bq_last_q[bq_head_q];

  // Two-entry window between return and assembly.
  // Two entries keep the register-file grant out of the path to RREADY.
  reg [1:0] win_count_q;
  reg win_rd_q;
  reg win_wr_q;
  reg [127:0] win_data_q[0:1];
  reg [15:0] win_lo_q[0:1];
  reg [15:0] win_hi_q[0:1];
  reg [6:0] win_eg_q[0:1];
  reg [SLOT_W-1:0] win_slot_q[0:1];

  assign ldu_rd_ready_o = win_count_q != 2'd2;
  assign win_valid_o    = win_count_q != 2'd0;
  assign win_data_o     = win_data_q[win_rd_q];
  assign win_lo_o       = win_lo_q[win_rd_q];
  assign win_hi_o       = win_hi_q[win_rd_q];
  assign win_eg_o       = win_eg_q[win_rd_q];
  assign win_slot_o     = win_slot_q[win_rd_q];

  // Control state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q <= 1'b0;
      gen_pend_q <= {(LRQ_W + 1) {1'b0}};
      gen_ptr_q  <= {LRQ_W{1'b0}};
      ar_valid_q <= 1'b0;
      bq_tail_q  <= {BQ_W{1'b0}};
      bq_head_q  <= {BQ_W{1'b0}};
      rd_mid_q   <= 1'b0;
      win_count_q <= 2'd0;
      win_rd_q    <= 1'b0;
      win_wr_q    <= 1'b0;
    end else begin
      // Walk each entry into bursts
      gen_pend_q <= gen_pend_q + {{LRQ_W{1'b0}}, alloc_i} - {{LRQ_W{1'b0}}, gen_load};
      if (gen_load) begin
        gen_busy_q <= 1'b1;
        gen_ptr_q  <= gen_ptr_q + 1'b1;
      end else if (gen_emit && burst_last) begin
        gen_busy_q <= 1'b0;
      end

      // Hold AR until accepted
      if (gen_emit) begin
        ar_valid_q <= 1'b1;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end

      // Track bursts and transfers
      if (ar_fire) begin
        bq_tail_q <= bq_tail_q + 1'b1;
      end
      if (rd_fire && axi_rd_last_i) begin
        bq_head_q <= bq_head_q + 1'b1;
      end
      if (rd_fire) begin
        rd_mid_q <= ~axi_rd_last_i;
      end

      // Fill and drain the window
      win_count_q <= win_count_q + {1'b0, rd_fire} - {1'b0, win_take_i};
      if (rd_fire) begin
        win_wr_q <= ~win_wr_q;
      end
      if (win_take_i) begin
        win_rd_q <= ~win_rd_q;
      end
    end
  end

  // Datapath state
  always @(posedge clk_i) begin
    if (gen_load) begin
      gen_rem_q    <= entry_be_i;
      gen_eew_q    <= entry_eew_i;
      gen_priv_q   <= entry_priv_i;
      gen_single_q <= entry_single_i;
      gen_line_q   <= entry_line_i;
      gen_idx_q    <= gen_ptr_q;
    end else if (gen_emit) begin
      gen_rem_q <= gen_rem_q & ~burst_mask;
    end

    if (gen_emit) begin
      ar_addr_q       <= {gen_line_q, burst_off};
      ar_size_q       <= burst_size;
      ar_len_q        <= burst_len;
      ar_priv_q       <= gen_priv_q;
      ar_idx_q        <= gen_idx_q;
      ar_entry_last_q <= burst_last;
    end

    if (ar_fire) begin
      bq_idx_q[bq_tail_q]  <= ar_idx_q;
      bq_off_q[bq_tail_q]  <= ar_addr_q[5:0];
      bq_size_q[bq_tail_q] <= ar_size_q;
      bq_last_q[bq_tail_q] <= ar_entry_last_q;
    end

    if (rd_fire) begin
      rd_off_q             <= rd_off + (6'd1 << rd_size);
      win_data_q[win_wr_q] <= rd_twice[255:128];
      win_lo_q[win_wr_q]   <= rd_low_empty ? rd_be[31:16] : rd_be[15:0];
      win_hi_q[win_wr_q]   <= rd_low_empty ? 16'd0 : rd_be[31:16];
      win_eg_q[win_wr_q]   <= rd_base[10:4] + {6'd0, rd_low_empty};
      win_slot_q[win_wr_q] <= rd_slot_i;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rd_lanes[31:16], rd_twice[127:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
