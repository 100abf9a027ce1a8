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
    rob_idle_o
);

  // Most shared constants are unused in this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Size the slot table, which only the formal proof lowers
  parameter SLOTS = KDY_ROB_SLOTS;

  input wire clk_i;
  input wire rst_ni;

  // Load unit requests, taken by the AR buffer
  input wire ldu_ar_valid_i;
  input wire ar_ready_i;
  input wire [KDY_PA_W-1:0] ldu_ar_addr_i;
  input wire [1:0] ldu_ar_len_i;
  output wire [KDY_AXI_ID_W-1:0] rob_ar_id_o;
  output wire rob_ar_open_o;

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

  output wire rob_idle_o;

  localparam SLOT_W = $clog2(SLOTS);
  localparam BEAT_W = 2;
  localparam ROWS = SLOTS * KDY_ROB_BEATS;
  localparam ROW_W = SLOT_W + BEAT_W;
  localparam COUNT_W = SLOT_W + 1;
  localparam OUT_DEPTH = 2;
  localparam AXI_RESP_SLVERR = 2'b10;
  localparam AXI_RESP_DECERR = 2'b11;
  localparam [COUNT_W-1:0] SLOTS_FULL = SLOTS;

  genvar slot;

  // Slot table
  reg  [        SLOT_W-1:0] alloc_ptr_q;
  reg  [        SLOT_W-1:0] release_ptr_q;
  reg  [       COUNT_W-1:0] slot_count_q;
  reg  [       COUNT_W-1:0] open_count_q;
  reg  [         SLOTS-1:0] slot_done_q;
  reg  [        BEAT_W-1:0] slot_beat_q    [    0:SLOTS-1];
  reg  [        BEAT_W-1:0] slot_len_q     [    0:SLOTS-1];
  reg  [      KDY_PA_W-1:0] slot_addr_q    [    0:SLOTS-1];
  reg  [        BEAT_W-1:0] release_beat_q;

  // Release pipeline
  reg                       land_valid_q;
  reg                       land_last_q;
  reg  [KDY_AXI_DATA_W-1:0] out_data_q     [0:OUT_DEPTH-1];
  reg  [     OUT_DEPTH-1:0] out_last_q;
  reg                       out_wr_ptr_q;
  reg                       out_rd_ptr_q;
  reg  [               1:0] out_count_q;

  wire                      ar_accept;
  wire [       COUNT_W-1:0] open_count_d;
  wire                      r_fire;
  wire [        SLOT_W-1:0] r_slot;
  wire [        BEAT_W-1:0] r_beat;
  wire                      r_error;
  wire                      head_done;
  wire                      out_room;
  wire                      out_pop;
  wire                      ram_rd_en;
  wire                      release_last;
  wire [         ROW_W-1:0] ram_wr_addr;
  wire [         ROW_W-1:0] ram_rd_addr;
  wire [KDY_AXI_DATA_W-1:0] ram_rd_data;

  // Allocate the next slot to each burst that the AR buffer takes
  assign ar_accept     = ldu_ar_valid_i & ar_ready_i;

  // Open the AR buffer for the next cycle while a slot will be free there.
  // Keep a slot busy until the load unit takes its last transfer, because the
  // load unit holds one entry per slot and up to three released transfers can
  // still wait in the RAM read and the output queue.
  assign rob_ar_open_o = open_count_d != SLOTS_FULL;

  // Widen the slot number to the AXI ID
  generate
    if (SLOT_W < KDY_AXI_ID_W) begin : g_arid_pad
      assign rob_ar_id_o = {{(KDY_AXI_ID_W - SLOT_W) {1'b0}}, alloc_ptr_q};
    end else begin : g_arid_full
      assign rob_ar_id_o = alloc_ptr_q;
    end
  endgenerate

  // Store each R beat in its slot row
  assign r_fire = m_axi_rvalid_i & m_axi_rready_i;
  assign r_slot = m_axi_rid_i[SLOT_W-1:0];
  assign r_beat = slot_beat_q[r_slot];
  assign ram_wr_addr = {r_slot, r_beat};
  assign r_error = (m_axi_rresp_i == AXI_RESP_SLVERR) | (m_axi_rresp_i == AXI_RESP_DECERR);

  assign rob_err_valid_o = r_fire & r_error;
  assign rob_err_addr_o = slot_addr_q[r_slot];

  // Release the oldest slot once complete
  assign head_done = (slot_count_q != {COUNT_W{1'b0}}) & slot_done_q[release_ptr_q];
  assign release_last = release_beat_q == slot_len_q[release_ptr_q];
  assign ram_rd_addr = {release_ptr_q, release_beat_q};

  // The read enable looks at this cycle's pop, because a one-cycle RAM with a
  // two-entry output queue only keeps one transfer per cycle that way.
  assign out_pop = (out_count_q != 2'd0) & ldu_rd_ready_i;
  assign out_room = ({1'b0, out_count_q} + {2'b00, land_valid_q}) <= {2'b00, out_pop} + 3'd1;
  assign ram_rd_en = head_done & out_room;

  // Count bursts open towards the load unit
  assign open_count_d = open_count_q + {{(COUNT_W-1){1'b0}}, ar_accept}
                        - {{(COUNT_W-1){1'b0}}, out_pop & axi_rd_last_o};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q    <= {SLOT_W{1'b0}};
      release_ptr_q  <= {SLOT_W{1'b0}};
      slot_count_q   <= {COUNT_W{1'b0}};
      open_count_q   <= {COUNT_W{1'b0}};
      release_beat_q <= {BEAT_W{1'b0}};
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
      slot_count_q <= slot_count_q + {{(COUNT_W-1){1'b0}}, ar_accept}
                      - {{(COUNT_W-1){1'b0}}, ram_rd_en & release_last};
      open_count_q <= open_count_d;
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      wire r_hit = r_fire & (r_slot == SLOT_ID);
      wire freed = ram_rd_en & release_last & (release_ptr_q == SLOT_ID);
      wire alloc = ar_accept & (alloc_ptr_q == SLOT_ID);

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

  kdy_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (KDY_AXI_DATA_W),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (r_fire),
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

  assign rob_idle_o = (open_count_q == {COUNT_W{1'b0}});

endmodule
