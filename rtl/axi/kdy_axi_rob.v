// AXI read reorder buffer

module kdy_axi_rob (
    clk_i,
    rst_ni,
    ldu_ar_valid_i,
    ar_ready_i,
    ldu_ar_addr_i,
    ldu_ar_len_i,
    rob_ar_id_o,
    rob_ar_open_o,
    pf_issue_i,
    rob_pf_room_o,
    rob_pf_pop_o,
    axi_rd_valid_o,
    axi_rd_data_o,
    axi_rd_last_o,
    ldu_rd_ready_i,
    m_axi_rid_i,
    m_axi_rdata_i,
    m_axi_rresp_i,
    m_axi_rlast_i,
    m_axi_rvalid_i,
    m_axi_rready_i,
    rob_err_valid_o,
    rob_err_addr_o,
    rob_err_pf_o,
    rob_idle_o
);

  // Most shared constants are unused in this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Size the slot table and the prefetch limit, which only the formal proof lowers
  parameter SLOTS = KDY_ROB_SLOTS;
  parameter PF_MAX = KDY_PF_OUTSTANDING;

  input wire clk_i;
  input wire rst_ni;

  // Load unit requests, taken by the AR buffer
  input wire ldu_ar_valid_i;
  input wire ar_ready_i;
  input wire [KDY_PA_W-1:0] ldu_ar_addr_i;
  input wire [1:0] ldu_ar_len_i;
  output wire [KDY_AXI_ID_W-1:0] rob_ar_id_o;
  output wire rob_ar_open_o;

  // Prefetch reads, which use the last slot's ID
  input wire pf_issue_i;
  output wire rob_pf_room_o;
  output wire rob_pf_pop_o;

  // Released transfers
  output wire axi_rd_valid_o;
  output wire [KDY_AXI_DATA_W-1:0] axi_rd_data_o;
  output wire axi_rd_last_o;
  input wire ldu_rd_ready_i;

  // AXI read data
  input wire [KDY_AXI_ID_W-1:0] m_axi_rid_i;
  input wire [KDY_AXI_DATA_W-1:0] m_axi_rdata_i;
  input wire [1:0] m_axi_rresp_i;
  input wire m_axi_rlast_i;
  input wire m_axi_rvalid_i;
  input wire m_axi_rready_i;

  // Error beat towards the bus-error capture
  output wire rob_err_valid_o;
  output wire [KDY_PA_W-1:0] rob_err_addr_o;
  output wire rob_err_pf_o;

  output wire rob_idle_o;

  localparam SLOT_W = $clog2(SLOTS);
  localparam BEAT_W = 2;
  localparam ROWS = SLOTS * KDY_ROB_BEATS;
  localparam ROW_W = SLOT_W + BEAT_W;
  localparam COUNT_W = SLOT_W + 1;
  localparam PF_COUNT_W = $clog2(PF_MAX + 1);
  localparam OUT_DEPTH = 2;
  localparam AXI_RESP_SLVERR = 2'b10;
  localparam AXI_RESP_DECERR = 2'b11;
  localparam integer LAST_SLOT = SLOTS - 1;
  localparam [SLOT_W-1:0] PF_SLOT = LAST_SLOT[SLOT_W-1:0];
  localparam [KDY_AXI_ID_W-1:0] PF_ID = LAST_SLOT[KDY_AXI_ID_W-1:0];
  localparam [PF_COUNT_W-1:0] PF_FULL = PF_MAX[PF_COUNT_W-1:0];

  genvar slot;
  integer                      low;

  // Slot table and delivery order
  reg     [        SLOT_W-1:0] alloc_ptr_q;
  reg     [        SLOT_W-1:0] release_ptr_q;
  reg     [        SLOT_W-1:0] free_ptr_q;
  reg     [        SLOT_W-1:0] order_q        [    0:SLOTS-1];
  reg     [       COUNT_W-1:0] slot_count_q;
  reg     [         SLOTS-1:0] slot_busy_q;
  reg     [         SLOTS-1:0] slot_done_q;
  reg     [        BEAT_W-1:0] slot_beat_q    [    0:SLOTS-1];
  reg     [        BEAT_W-1:0] slot_len_q     [    0:SLOTS-1];
  reg     [      KDY_PA_W-1:0] slot_addr_q    [    0:SLOTS-1];
  reg     [        BEAT_W-1:0] release_beat_q;
  reg     [    PF_COUNT_W-1:0] pf_count_q;

  // Release pipeline
  reg                          land_valid_q;
  reg                          land_last_q;
  reg     [KDY_AXI_DATA_W-1:0] out_data_q     [0:OUT_DEPTH-1];
  reg     [     OUT_DEPTH-1:0] out_last_q;
  reg                          out_wr_ptr_q;
  reg                          out_rd_ptr_q;
  reg     [               1:0] out_count_q;

  reg     [        SLOT_W-1:0] alloc_slot;
  wire                         ar_accept;
  wire    [         SLOTS-1:0] slot_busy_d;
  wire    [    PF_COUNT_W-1:0] pf_count_d;
  wire                         r_fire;
  wire                         r_pf;
  wire                         r_demand;
  wire    [        SLOT_W-1:0] r_slot;
  wire    [        BEAT_W-1:0] r_beat;
  wire                         r_error;
  wire    [        SLOT_W-1:0] release_slot;
  wire    [        SLOT_W-1:0] free_slot;
  wire                         head_done;
  wire                         out_room;
  wire                         out_pop;
  wire                         out_free;
  wire                         ram_wr_en;
  wire                         ram_rd_en;
  wire                         release_last;
  wire    [         ROW_W-1:0] ram_wr_addr;
  wire    [         ROW_W-1:0] ram_rd_addr;
  wire    [KDY_AXI_DATA_W-1:0] ram_rd_data;

  // Pick the lowest free slot, and the prefetch slot only when the others are busy
  always @(*) begin
    alloc_slot = PF_SLOT;
    for (low = SLOTS - 2; low >= 0; low = low - 1) begin
      if (!slot_busy_q[low]) begin
        alloc_slot = low[SLOT_W-1:0];
      end
    end
  end

  assign ar_accept = ldu_ar_valid_i & ar_ready_i;

  // Widen the slot number to the AXI ID
  generate
    if (SLOT_W < KDY_AXI_ID_W) begin : g_arid_pad
      assign rob_ar_id_o = {{(KDY_AXI_ID_W - SLOT_W) {1'b0}}, alloc_slot};
    end else begin : g_arid_full
      assign rob_ar_id_o = alloc_slot;
    end
  endgenerate

  // Open the AR buffer for the next cycle while a slot will be free there.
  // Keep a slot busy until the load unit takes its last transfer, because the
  // load unit holds one entry per slot and up to three released transfers can
  // still wait in the RAM read and the output queue. The prefetch slot counts
  // only while no prefetch is outstanding.
  assign rob_ar_open_o = ~&slot_busy_d[SLOTS-2:0] |
                         (~slot_busy_d[PF_SLOT] & (pf_count_d == {PF_COUNT_W{1'b0}}));

  // Issue a prefetch only below the limit and while no burst holds the slot
  assign rob_pf_room_o = (pf_count_q != PF_FULL) & ~slot_busy_q[PF_SLOT];

  // Sort R beats. An ID 15 beat is a prefetch's while any is outstanding,
  // because a burst takes slot 15 only while none is.
  assign r_fire = m_axi_rvalid_i & m_axi_rready_i;
  assign r_pf = (m_axi_rid_i == PF_ID) & (pf_count_q != {PF_COUNT_W{1'b0}});
  assign r_demand = r_fire & ~r_pf;
  assign r_slot = m_axi_rid_i[SLOT_W-1:0];
  assign r_beat = slot_beat_q[r_slot];
  assign ram_wr_addr = {r_slot, r_beat};
  assign r_error = (m_axi_rresp_i == AXI_RESP_SLVERR) | (m_axi_rresp_i == AXI_RESP_DECERR);

  assign rob_pf_pop_o = r_fire & r_pf;
  assign rob_err_valid_o = r_fire & r_error;
  assign rob_err_addr_o = slot_addr_q[r_slot];
  assign rob_err_pf_o = r_pf;

  // Count outstanding prefetches
  assign pf_count_d = pf_count_q + {{(PF_COUNT_W - 1) {1'b0}}, pf_issue_i}
                      - {{(PF_COUNT_W - 1) {1'b0}}, rob_pf_pop_o};

  // Release the oldest slot once complete
  assign release_slot = order_q[release_ptr_q];
  assign head_done = (slot_count_q != {COUNT_W{1'b0}}) & slot_done_q[release_slot];
  assign release_last = release_beat_q == slot_len_q[release_slot];
  assign ram_rd_addr = {release_slot, release_beat_q};

  // The read enable looks at this cycle's pop, because a one-cycle RAM with a
  // two-entry output queue only keeps one transfer per cycle that way.
  assign out_pop = (out_count_q != 2'd0) & ldu_rd_ready_i;
  assign out_room = ({1'b0, out_count_q} + {2'b00, land_valid_q}) <= {2'b00, out_pop} + 3'd1;
  assign ram_rd_en = head_done & out_room;

  // Free a slot when the load unit takes its last transfer
  assign out_free = out_pop & axi_rd_last_o;
  assign free_slot = order_q[free_ptr_q];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q    <= {SLOT_W{1'b0}};
      release_ptr_q  <= {SLOT_W{1'b0}};
      free_ptr_q     <= {SLOT_W{1'b0}};
      slot_count_q   <= {COUNT_W{1'b0}};
      release_beat_q <= {BEAT_W{1'b0}};
      pf_count_q     <= {PF_COUNT_W{1'b0}};
    end else begin
      if (ar_accept) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (ram_rd_en) begin
        if (release_last) begin
          release_ptr_q  <= release_ptr_q + 1'b1;
          release_beat_q <= {BEAT_W{1'b0}};
        end else begin
          release_beat_q <= release_beat_q + 1'b1;
        end
      end
      if (out_free) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
      slot_count_q <= slot_count_q + {{(COUNT_W-1){1'b0}}, ar_accept}
                      - {{(COUNT_W-1){1'b0}}, ram_rd_en & release_last};
      pf_count_q <= pf_count_d;
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      wire r_hit = r_demand & (r_slot == SLOT_ID);
      wire freed = ram_rd_en & release_last & (release_slot == SLOT_ID);
      wire alloc = ar_accept & (alloc_slot == SLOT_ID);
      wire taken = out_free & (free_slot == SLOT_ID);

      // Hold the slot from allocation until the load unit takes its last transfer
      assign slot_busy_d[slot] = (slot_busy_q[slot] | alloc) & ~taken;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_busy_q[slot] <= 1'b0;
          order_q[slot]     <= {SLOT_W{1'b0}};
        end else begin
          slot_busy_q[slot] <= slot_busy_d[slot];
          if (ar_accept & (alloc_ptr_q == SLOT_ID)) begin
            order_q[slot] <= alloc_slot;
          end
        end
      end

      // Count beats and mark the slot complete at RLAST
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_beat_q[slot] <= {BEAT_W{1'b0}};
          slot_done_q[slot] <= 1'b0;
        end else begin
          if (r_hit) begin
            slot_beat_q[slot] <= m_axi_rlast_i ? {BEAT_W{1'b0}} : slot_beat_q[slot] + 1'b1;
          end
          if (r_hit & m_axi_rlast_i) begin
            slot_done_q[slot] <= 1'b1;
          end else if (freed) begin
            slot_done_q[slot] <= 1'b0;
          end
        end
      end

      // Keep length and address for release and error reports
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_len_q[slot] <= {BEAT_W{1'b0}};
        end else if (alloc) begin
          slot_len_q[slot] <= ldu_ar_len_i;
        end
      end

      always @(posedge clk_i) begin
        if (alloc) begin
          slot_addr_q[slot] <= ldu_ar_addr_i;
        end
      end
    end
  endgenerate

  // Drop prefetch beats before the RAM
  assign ram_wr_en = r_demand;

  kdy_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (KDY_AXI_DATA_W),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(m_axi_rdata_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  // Track the read in flight inside the RAM
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      land_last_q  <= 1'b0;
    end else begin
      land_valid_q <= ram_rd_en;
      land_last_q  <= ram_rd_en & release_last;
    end
  end

  // Queue released transfers towards the load unit
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= 1'b0;
      out_rd_ptr_q <= 1'b0;
      out_count_q  <= 2'd0;
      out_last_q   <= {OUT_DEPTH{1'b0}};
    end else begin
      if (land_valid_q) begin
        out_wr_ptr_q             <= ~out_wr_ptr_q;
        out_last_q[out_wr_ptr_q] <= land_last_q;
      end
      if (out_pop) begin
        out_rd_ptr_q <= ~out_rd_ptr_q;
      end
      out_count_q <= out_count_q + {1'b0, land_valid_q} - {1'b0, out_pop};
    end
  end

  always @(posedge clk_i) begin
    if (land_valid_q) begin
      out_data_q[out_wr_ptr_q] <= ram_rd_data;
    end
  end

  assign axi_rd_valid_o = out_count_q != 2'd0;
  assign axi_rd_data_o = out_data_q[out_rd_ptr_q];
  assign axi_rd_last_o = out_last_q[out_rd_ptr_q];

  assign rob_idle_o = (slot_busy_q == {SLOTS{1'b0}}) & (pf_count_q == {PF_COUNT_W{1'b0}});

endmodule
