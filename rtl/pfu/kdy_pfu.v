// Stride prefetcher

module kdy_pfu (
    clk_i,
    rst_ni,
    seq_adr_valid_i,
    dsp_iss_bus_i,
    adr_xlt_done_i,
    adr_xlt_trap_i,
    adr_xlt_trim_i,
    adr_xlt_elem_i,
    adr_xlt_priv_i,
    adr_xlt_sum_i,
    adr_xlt_mxr_i,
    adr_xlt_asid_i,
    adr_xlt_xlate_i,
    dsp_pf_en_i,
    dsp_pf_dist_i,
    dsp_pf_flush_i,
    pfu_pfq_valid_o,
    pfu_pfq_va_o,
    pfu_pfq_priv_o,
    pfu_pfq_sum_o,
    pfu_pfq_mxr_o,
    pfu_pfq_asid_o,
    pfu_pfq_xlate_o,
    adr_pfq_take_i,
    pfu_idle_o
);

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"

  input wire clk_i;
  input wire rst_ni;

  // Loads entering translation
  input wire seq_adr_valid_i;
  // The bus carries every issue field, most of which belong to other pipes.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // Translation outcome
  input wire adr_xlt_done_i;
  input wire adr_xlt_trap_i;
  input wire adr_xlt_trim_i;
  input wire [KDY_VSTART_W-1:0] adr_xlt_elem_i;

  // Context that the address check holds for the instruction in translation
  input wire [1:0] adr_xlt_priv_i;
  input wire adr_xlt_sum_i;
  input wire adr_xlt_mxr_i;
  input wire [KDY_ASID_W-1:0] adr_xlt_asid_i;
  input wire adr_xlt_xlate_i;

  // Prefetch CSR
  input wire dsp_pf_en_i;
  input wire [KDY_PF_DIST_W-1:0] dsp_pf_dist_i;
  input wire dsp_pf_flush_i;

  // Line queue head
  output wire pfu_pfq_valid_o;
  output wire [KDY_PF_VLINE_W-1:0] pfu_pfq_va_o;
  output wire [1:0] pfu_pfq_priv_o;
  output wire pfu_pfq_sum_o;
  output wire pfu_pfq_mxr_o;
  output wire [KDY_ASID_W-1:0] pfu_pfq_asid_o;
  output wire pfu_pfq_xlate_o;
  input wire adr_pfq_take_i;

  output wire pfu_idle_o;

  // An eligible load is a unit-stride load, so its opcode, mop and mew are known and
  // the table keys on the remaining 22 bits of the instruction word.
  localparam KEY_W = 22;

  // Training context
  localparam CTX_PRIV = 0;
  localparam CTX_SUM = 2;
  localparam CTX_MXR = 3;
  localparam CTX_ASID = 4;
  localparam CTX_XLATE = CTX_ASID + KDY_ASID_W;
  localparam CTX_W = CTX_XLATE + 1;

  // Line queue entry, which names its context by slot
  localparam Q_VA = 0;
  localparam Q_OK = KDY_LINE_W;
  localparam Q_SLOT = Q_OK + 1;
  localparam Q_W = Q_SLOT + 1;

  // Confidence
  localparam [1:0] CONF_NONE = 2'd0;
  localparam [1:0] CONF_ONCE = 2'd1;
  localparam [1:0] CONF_SURE = 2'd2;

  localparam LAST_W = KDY_PF_LEN_W - 1;

  // Captured load
  reg cap_valid_q;
  reg [KEY_W-1:0] cap_key_q;
  reg [KDY_VA_W-1:0] cap_base_q;
  reg [KDY_VL_W-1:0] cap_evl_q;
  reg [KDY_VSTART_W-1:0] cap_vstart_q;
  reg [1:0] cap_eew_q;
  reg [2:0] cap_nf_q;

  // Training event
  reg evt_q;
  reg evt_hit_q;
  reg [KDY_PF_ENTRIES-1:0] sel_q;
  reg [LAST_W-1:0] evt_evl_q;

  // Stride decision
  reg dec_q;
  reg [KDY_PF_STRIDE_W-1:0] dec_stride_q;
  reg dec_ok_q;
  reg [LAST_W-1:0] dec_last_q;
  reg [5:0] dec_offset_q;

  // Training table
  reg [KDY_PF_ENTRIES-1:0] ent_valid_q;
  reg [KEY_W-1:0] ent_key_q[0:KDY_PF_ENTRIES-1];
  reg [KDY_VA_W-1:0] ent_base_q[0:KDY_PF_ENTRIES-1];
  reg [KDY_PF_STRIDE_W-1:0] ent_stride_q[0:KDY_PF_ENTRIES-1];
  reg [1:0] ent_conf_q[0:KDY_PF_ENTRIES-1];
  reg [LAST_W-1:0] ent_prev_last_q[0:KDY_PF_ENTRIES-1];
  reg [KDY_PF_ENTRIES-1:0] alloc_q;

  // Lines
  reg [CTX_W-1:0] line_ctx_q;

  // Context slots of the queued lines
  reg [CTX_W-1:0] slot_ctx_q[0:1];
  reg slot_cur_q;
  reg slot_valid_q;
  wire gen_hold;
  wire gen_push;
  wire [KDY_LINE_W-1:0] gen_push_va;
  wire gen_push_ok;
  wire gen_busy;
  wire [Q_W-1:0] pfq_head;

  // Split the issue bus
  wire [2:0] iss_mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  wire iss_whole = (iss_mode == KDY_MEM_WHOLE);
  wire iss_unit = (iss_mode == KDY_MEM_UNIT) || (iss_mode == KDY_MEM_FF) || iss_whole ||
                  (iss_mode == KDY_MEM_MASK);
  wire iss_train = iss_unit && !dsp_iss_bus_i[KDY_ISS_MEM_ST];
  wire cap_load = seq_adr_valid_i && iss_train && dsp_pf_en_i;

  // Capture a unit-stride load as it enters translation
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
    end else if (dsp_pf_flush_i) begin
      cap_valid_q <= 1'b0;
    end else if (seq_adr_valid_i) begin
      cap_valid_q <= cap_load;
    end else if (adr_xlt_done_i) begin
      cap_valid_q <= 1'b0;
    end
  end

  // Whole-register loads count their length in elements of one field
  always @(posedge clk_i) begin
    if (cap_load) begin
      cap_key_q <= {dsp_iss_bus_i[KDY_ISS_INSN+29+:3], dsp_iss_bus_i[KDY_ISS_INSN+7+:19]};
      cap_base_q <= dsp_iss_bus_i[KDY_ISS_SCALAR+:KDY_VA_W];
      cap_evl_q <= dsp_iss_bus_i[KDY_ISS_MEM_EVL+:KDY_VL_W];
      cap_vstart_q <= dsp_iss_bus_i[KDY_ISS_VSTART+:KDY_VSTART_W];
      cap_eew_q <= dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2];
      cap_nf_q <= iss_whole ? 3'd0 : dsp_iss_bus_i[KDY_ISS_MEM_NF+:3];
    end
  end

  // Train when translation clears without a trap and the body is not empty. A
  // fault-only-first trim ends the body at the faulting element.
  wire [KDY_VL_W-1:0] xlt_evl = adr_xlt_trim_i ? {1'b0, adr_xlt_elem_i} : cap_evl_q;
  wire xlt_body = ({1'b0, cap_vstart_q} < xlt_evl);
  wire train = adr_xlt_done_i && !adr_xlt_trap_i && cap_valid_q && xlt_body && dsp_pf_en_i &&
               !dsp_pf_flush_i;

  // Look the word up in the table
  reg [KDY_PF_ENTRIES-1:0] look_hit;
  integer entry;
  always @* begin
    for (entry = 0; entry < KDY_PF_ENTRIES; entry = entry + 1) begin
      look_hit[entry] = ent_valid_q[entry] && (ent_key_q[entry] == cap_key_q);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= 1'b0;
    end else begin
      evt_q <= train;
    end
  end

  // Hold the event without reset, because evt_q qualifies it. The one-hot entry
  // select stays until the next event, so the target walk reads the same entry.
  // Take the line context from the address check while it still holds the
  // training load. The walk of an earlier load only pushes in this cycle,
  // because the event cancels it in the next.
  always @(posedge clk_i) begin
    if (train) begin
      line_ctx_q <= {adr_xlt_xlate_i, adr_xlt_asid_i, adr_xlt_mxr_i, adr_xlt_sum_i, adr_xlt_priv_i};
    end
  end

  always @(posedge clk_i) begin
    if (train) begin
      evt_hit_q <= |look_hit;
      sel_q     <= (|look_hit) ? look_hit : alloc_q;
      evt_evl_q <= xlt_evl[LAST_W-1:0];
    end
  end

  // Read the selected entry
  reg [KDY_VA_W-1:0] last_base;
  reg [KDY_PF_STRIDE_W-1:0] last_stride;
  reg [1:0] conf;
  reg [LAST_W-1:0] prev_last;
  integer read_entry;
  always @* begin
    last_base   = {KDY_VA_W{1'b0}};
    last_stride = {KDY_PF_STRIDE_W{1'b0}};
    conf        = CONF_NONE;
    prev_last   = {LAST_W{1'b0}};
    for (read_entry = 0; read_entry < KDY_PF_ENTRIES; read_entry = read_entry + 1) begin
      if (sel_q[read_entry]) begin
        last_base   = last_base | ent_base_q[read_entry];
        last_stride = last_stride | ent_stride_q[read_entry];
        conf        = conf | ent_conf_q[read_entry];
        prev_last   = prev_last | ent_prev_last_q[read_entry];
      end
    end
  end

  // Subtract the last base in two halves. The high half is reduced to the three
  // values that the limit test needs, and the borrow of the low half picks one.
  wire [32:0] diff_low = {1'b0, cap_base_q[31:0]} - {1'b0, last_base[31:0]};
  wire [31:0] diff_high = cap_base_q[63:32] - last_base[63:32];
  wire borrow = diff_low[32];
  wire high_zero = borrow ? (diff_high == 32'd1) : (diff_high == 32'd0);
  wire high_ones = borrow ? (diff_high == 32'd0) : (&diff_high);

  // Accept a stride of magnitude 1 to 2^15 - 1
  wire [31:KDY_PF_STRIDE_W-1] diff_mid = diff_low[31:KDY_PF_STRIDE_W-1];
  wire diff_small = (|diff_low[KDY_PF_STRIDE_W-2:0]) &&
                    ((high_zero && !(|diff_mid)) || (high_ones && (&diff_mid)));

  // Size the footprint. Its length is 1 to 256 bytes, so eight bits of the length
  // less one hold it.
  wire [LAST_W-1:0] evl_bytes = evt_evl_q << cap_eew_q;
  wire [LAST_W-1:0] fields = {{(LAST_W - 3) {1'b0}}, cap_nf_q} + 1'b1;
  wire [LAST_W-1:0] foot_len = evl_bytes * fields;
  wire [LAST_W-1:0] foot_last = foot_len - 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= 1'b0;
    end else if (dsp_pf_flush_i) begin
      dec_q <= 1'b0;
    end else begin
      dec_q <= evt_q && evt_hit_q;
    end
  end

  always @(posedge clk_i) begin
    if (evt_q) begin
      dec_stride_q <= diff_low[KDY_PF_STRIDE_W-1:0];
      dec_ok_q     <= diff_small;
      dec_last_q   <= foot_last;
      dec_offset_q <= cap_base_q[5:0];
    end
  end

  // Decide on the stride
  wire same = dec_ok_q && (conf != CONF_NONE) && (dec_stride_q == last_stride);
  wire steady = (conf == CONF_SURE);
  wire gen_start = dec_q && same && !dsp_pf_flush_i;
  wire [LAST_W-1:0] gen_ext = (steady && (prev_last > dec_last_q)) ? prev_last - dec_last_q :
                              {LAST_W{1'b0}};

  // Update the table. The base is written in the cycle after the event, the stride and
  // confidence one cycle later.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= {KDY_PF_ENTRIES{1'b0}};
      alloc_q     <= {{(KDY_PF_ENTRIES - 1) {1'b0}}, 1'b1};
    end else if (dsp_pf_flush_i) begin
      ent_valid_q <= {KDY_PF_ENTRIES{1'b0}};
      alloc_q     <= {{(KDY_PF_ENTRIES - 1) {1'b0}}, 1'b1};
    end else if (evt_q && !evt_hit_q) begin
      ent_valid_q <= ent_valid_q | sel_q;
      alloc_q     <= {alloc_q[KDY_PF_ENTRIES-2:0], alloc_q[KDY_PF_ENTRIES-1]};
    end
  end

  // Keep the entry payload without reset, because ent_valid_q qualifies it. A
  // confident entry always holds a previous target, which is footprint D - 1 of the
  // next load with the stored length.
  integer write_entry;
  always @(posedge clk_i) begin
    for (write_entry = 0; write_entry < KDY_PF_ENTRIES; write_entry = write_entry + 1) begin
      if (evt_q && sel_q[write_entry]) begin
        ent_base_q[write_entry] <= cap_base_q;
        if (!evt_hit_q) begin
          ent_key_q[write_entry]  <= cap_key_q;
          ent_conf_q[write_entry] <= CONF_NONE;
        end
      end
      if (dec_q && sel_q[write_entry]) begin
        if (!dec_ok_q) begin
          ent_conf_q[write_entry] <= CONF_NONE;
        end else if (same) begin
          ent_conf_q[write_entry]      <= CONF_SURE;
          ent_prev_last_q[write_entry] <= dec_last_q;
        end else begin
          ent_conf_q[write_entry]   <= CONF_ONCE;
          ent_stride_q[write_entry] <= dec_stride_q;
        end
      end
    end
  end

  // Walk the target footprints
  wire gen_cancel = evt_q || dsp_pf_flush_i;

  kdy_pfu_gen u_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .gen_cancel_i   (gen_cancel),
      .gen_start_i    (gen_start),
      .gen_steady_i   (steady),
      .gen_dist_i     (dsp_pf_dist_i),
      .gen_stride_i   (dec_stride_q),
      .gen_last_i     (dec_last_q),
      .gen_ext_i      (gen_ext),
      .gen_offset_i   (dec_offset_q),
      .gen_base_line_i(last_base[KDY_VA_W-1:6]),
      .gen_xlate_i    (line_ctx_q[CTX_XLATE]),
      .gen_hold_i     (gen_hold),
      .gen_push_o     (gen_push),
      .gen_push_va_o  (gen_push_va),
      .gen_push_ok_o  (gen_push_ok),
      .gen_busy_o     (gen_busy)
  );

  kdy_pfu_queue #(
      .WIDTH(Q_W)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pfq_flush_i     (dsp_pf_flush_i),
      .pfq_push_i      (gen_push),
      .pfq_push_data_i ({slot_cur_q, gen_push_ok, gen_push_va}),
      .pfq_pop_i       (adr_pfq_take_i),
      .pfq_head_valid_o(pfu_pfq_valid_o),
      .pfq_head_data_o (pfq_head)
  );

  // Keep the contexts of the queued lines in two slots. The queue holds at most
  // two runs of lines, the older run on the other slot, so that slot is free
  // once the head has reached the current one. The walk holds while its
  // context waits for a slot, which only delays its lines.
  wire head_slot = pfq_head[Q_SLOT];
  wire ctx_change = !slot_valid_q || (line_ctx_q != slot_ctx_q[slot_cur_q]);
  wire other_free = !pfu_pfq_valid_o || (head_slot == slot_cur_q);
  wire slot_switch = gen_busy && ctx_change && other_free;
  assign gen_hold = ctx_change;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_cur_q   <= 1'b0;
      slot_valid_q <= 1'b0;
    end else if (dsp_pf_flush_i) begin
      slot_valid_q <= 1'b0;
    end else if (slot_switch) begin
      slot_cur_q   <= !slot_cur_q;
      slot_valid_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (slot_switch) begin
      slot_ctx_q[!slot_cur_q] <= line_ctx_q;
    end
  end

  wire [CTX_W-1:0] head_ctx = slot_ctx_q[head_slot];

  // Rebuild the upper address bits of the head. A line that failed the upper-bit
  // test shows a non-canonical address, or one at 2^40 or above without translation,
  // so the address check drops it as it would the full address.
  wire [KDY_LINE_W-1:0] head_va = pfq_head[Q_VA+:KDY_LINE_W];
  wire head_ok = pfq_head[Q_OK];
  wire head_xlate = head_ctx[CTX_XLATE];
  wire head_bit38 = head_va[38-6];
  localparam UPPER_W = KDY_PF_VLINE_W - KDY_LINE_W;
  wire [UPPER_W-1:0] head_upper = head_ok ? {UPPER_W{head_xlate & head_bit38}} :
                                  {!(head_xlate & head_bit38), {(UPPER_W - 1) {1'b0}}};

  assign pfu_pfq_va_o    = {head_upper, head_va};
  assign pfu_pfq_priv_o  = head_ctx[CTX_PRIV+:2];
  assign pfu_pfq_sum_o   = head_ctx[CTX_SUM];
  assign pfu_pfq_mxr_o   = head_ctx[CTX_MXR];
  assign pfu_pfq_asid_o  = head_ctx[CTX_ASID+:KDY_ASID_W];
  assign pfu_pfq_xlate_o = head_xlate;

  assign pfu_idle_o = !evt_q && !dec_q && !gen_busy && !pfu_pfq_valid_o;

endmodule
