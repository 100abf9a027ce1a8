// Reorder buffer and AXI master testbench

module tb_rob;

  typedef struct packed {
    logic [39:0]  addr;
    logic [1:0]   len;
    logic [2:0]   size;
    logic [2:0]   prot;
    logic [511:0] data;
    logic [3:0]   err;
  } rd_burst_t;

  typedef struct packed {
    logic [39:0]  addr;
    logic [1:0]   len;
    logic [2:0]   prot;
    logic [511:0] data;
    logic [63:0]  strb;
  } wr_burst_t;

  typedef struct packed {
    logic [39:0] addr;
    logic        pf;
  } report_t;

  typedef struct packed {
    logic        valid;
    logic [33:0] line;
    logic        priv;
  } pf_line_t;

  localparam int RANDOM_CYCLES = 20000;
  localparam int RESETS = 3;
  localparam int PREFETCHES = 16;

  logic         clk_i = 1'b0;
  logic         rst_ni = 1'b1;

  logic         ldu_ar_valid_i;
  logic         axi_ar_ready_o;
  logic [ 39:0] ldu_ar_addr_i;
  logic [  2:0] ldu_ar_size_i;
  logic [  1:0] ldu_ar_len_i;
  logic [  2:0] ldu_ar_prot_i;
  logic         axi_rd_valid_o;
  logic [127:0] axi_rd_data_o;
  logic         axi_rd_last_o;
  logic         ldu_rd_ready_i;
  logic         adr_pf_valid_i;
  logic [ 33:0] adr_pf_line_i;
  logic         adr_pf_priv_i;
  logic         axi_pf_ready_o;
  logic         dsp_pf_en_i;
  logic         dsp_pf_flush_i;
  logic         stu_aw_valid_i;
  logic         axi_aw_ready_o;
  logic [ 39:0] stu_aw_addr_i;
  logic [  1:0] stu_aw_len_i;
  logic [  2:0] stu_aw_prot_i;
  logic         stu_w_valid_i;
  logic         axi_w_ready_o;
  logic [127:0] stu_w_data_i;
  logic [ 15:0] stu_w_strb_i;
  logic         stu_w_last_i;
  logic         axi_b_done_o;
  logic [  3:0] m_axi_awid_o;
  logic [ 39:0] m_axi_awaddr_o;
  logic [  7:0] m_axi_awlen_o;
  logic [  2:0] m_axi_awsize_o;
  logic [  1:0] m_axi_awburst_o;
  logic [  3:0] m_axi_awcache_o;
  logic [  2:0] m_axi_awprot_o;
  logic         m_axi_awvalid_o;
  logic         m_axi_awready_i;
  logic [127:0] m_axi_wdata_o;
  logic [ 15:0] m_axi_wstrb_o;
  logic         m_axi_wlast_o;
  logic         m_axi_wvalid_o;
  logic         m_axi_wready_i;
  logic [  3:0] m_axi_bid_i;
  logic [  1:0] m_axi_bresp_i;
  logic         m_axi_bvalid_i;
  logic         m_axi_bready_o;
  logic [  3:0] m_axi_arid_o;
  logic [ 39:0] m_axi_araddr_o;
  logic [  7:0] m_axi_arlen_o;
  logic [  2:0] m_axi_arsize_o;
  logic [  1:0] m_axi_arburst_o;
  logic [  3:0] m_axi_arcache_o;
  logic [  2:0] m_axi_arprot_o;
  logic         m_axi_aruser_o;
  logic         m_axi_arvalid_o;
  logic         m_axi_arready_i;
  logic [  3:0] m_axi_rid_i;
  logic [127:0] m_axi_rdata_i;
  logic [  1:0] m_axi_rresp_i;
  logic         m_axi_rlast_i;
  logic         m_axi_rvalid_i;
  logic         m_axi_rready_o;
  logic         berr_valid_o;
  logic [ 39:0] berr_addr_o;
  logic         berr_write_o;
  logic         berr_pf_o;
  logic         axi_idle_o;

  kdy_axi u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ldu_ar_valid_i (ldu_ar_valid_i),
      .axi_ar_ready_o (axi_ar_ready_o),
      .ldu_ar_addr_i  (ldu_ar_addr_i),
      .ldu_ar_size_i  (ldu_ar_size_i),
      .ldu_ar_len_i   (ldu_ar_len_i),
      .ldu_ar_prot_i  (ldu_ar_prot_i),
      .axi_rd_valid_o (axi_rd_valid_o),
      .axi_rd_data_o  (axi_rd_data_o),
      .axi_rd_last_o  (axi_rd_last_o),
      .ldu_rd_ready_i (ldu_rd_ready_i),
      .adr_pf_valid_i (adr_pf_valid_i),
      .adr_pf_line_i  (adr_pf_line_i),
      .adr_pf_priv_i  (adr_pf_priv_i),
      .axi_pf_ready_o (axi_pf_ready_o),
      .dsp_pf_en_i    (dsp_pf_en_i),
      .dsp_pf_flush_i (dsp_pf_flush_i),
      .stu_aw_valid_i (stu_aw_valid_i),
      .axi_aw_ready_o (axi_aw_ready_o),
      .stu_aw_addr_i  (stu_aw_addr_i),
      .stu_aw_len_i   (stu_aw_len_i),
      .stu_aw_prot_i  (stu_aw_prot_i),
      .stu_w_valid_i  (stu_w_valid_i),
      .axi_w_ready_o  (axi_w_ready_o),
      .stu_w_data_i   (stu_w_data_i),
      .stu_w_strb_i   (stu_w_strb_i),
      .stu_w_last_i   (stu_w_last_i),
      .axi_b_done_o   (axi_b_done_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_aruser_o (m_axi_aruser_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .berr_valid_o   (berr_valid_o),
      .berr_addr_o    (berr_addr_o),
      .berr_write_o   (berr_write_o),
      .berr_pf_o      (berr_pf_o),
      .axi_idle_o     (axi_idle_o)
  );

  always #5 clk_i = ~clk_i;

  // Traffic knobs, in percent per cycle
  int ar_rate;
  int r_rate;
  int rd_ready_rate;
  int aw_rate;
  int b_rate;
  int err_rate;
  int slave_ready_rate;
  bit traffic_on;
  bit offer_read_now;
  bit offer_write_now;
  int first_cycle_reads;
  int first_cycle_writes;
  int first_cycle_lines;

  // Prefetch knobs: lines offered, EN and flush changes, in percent per cycle
  int pf_rate;
  int pf_en_flip_rate;
  int pf_flush_rate;
  bit pf_traffic_on;
  bit offer_line_now;
  bit pf_r_hold;
  int pf_lines_to_offer;

  // Reference state
  rd_burst_t rd_bursts[int];
  wr_burst_t wr_bursts[int];
  int ld_seq;
  int ar_seq;
  int rel_seq;
  int rel_beat;
  int id_seq[16];
  int id_beat[16];
  bit id_busy[16];
  int st_seq;
  int st_w_seq;
  int st_w_beat;
  int aw_seq;
  int w_seq;
  int w_beat;
  int b_seq;
  report_t r_err_expect[$];
  logic [39:0] b_err_expect[$];

  // Prefetch reference: the line register, the previous cycle's inputs, the
  // prefetch shown on AR and the lines the subordinate owes on ID 15
  pf_line_t pf_reg;
  pf_line_t pf_reg_prev;
  bit prev_en;
  bit prev_flush;
  bit prev_ldu_valid;
  bit prev_arvalid;
  bit prev_ar_fire;
  bit prev_slot15_busy;
  int prev_pf_out;
  bit pf_shown;
  pf_line_t pf_shown_line;
  logic [33:0] pf_owed[$];
  bit r_is_pf;
  bit reset_first_cycle;

  // Allocation reference: slot and acceptance and release cycles of each burst
  longint cycle;
  longint acc_cycle[int];
  longint rel_cycle[int];
  int burst_slot[int];
  longint pf_issue_cycles[$];
  longint pf_return_cycles[$];
  int pf_out_before;

  // Results
  int released_beats;
  int released_bursts;
  int write_bursts;
  int reports;
  int both_error_cycles;
  int errors_in_reset;
  int pf_reads;
  int pf_beats;
  int pf_reports;
  int pf_lines_taken;
  int pf_lines_flushed;
  int slot15_bursts;

  function automatic logic [127:0] rand128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Clear every model, as the core and slave are reset with the unit
  task automatic clear_models();
    rd_bursts.delete();
    wr_bursts.delete();
    ld_seq   = 0;
    ar_seq   = 0;
    rel_seq  = 0;
    rel_beat = 0;
    for (int i = 0; i < 16; i++) begin
      id_busy[i] = 1'b0;
      id_beat[i] = 0;
      id_seq[i]  = 0;
    end
    st_seq = 0;
    st_w_seq = 0;
    st_w_beat = 0;
    aw_seq = 0;
    w_seq = 0;
    w_beat = 0;
    b_seq = 0;
    r_err_expect.delete();
    b_err_expect.delete();
    pf_reg = '0;
    pf_reg_prev = '0;
    prev_en = 1'b0;
    prev_flush = 1'b0;
    prev_ldu_valid = 1'b0;
    prev_arvalid = 1'b0;
    prev_ar_fire = 1'b0;
    prev_slot15_busy = 1'b0;
    prev_pf_out = 0;
    pf_shown = 1'b0;
    pf_owed.delete();
    acc_cycle.delete();
    rel_cycle.delete();
    burst_slot.delete();
    pf_issue_cycles.delete();
    pf_return_cycles.delete();
    pf_out_before = 0;
    slot15_seq = -1;
  endtask

  // Build a read burst that stays within its 64-byte line
  function automatic rd_burst_t new_read();
    rd_burst_t burst;
    int beats;
    burst.size = chance(60) ? 3'd4 : 3'($urandom_range(3));
    beats = $urandom_range(1, 4);
    burst.len = 2'(beats - 1);
    burst.addr = {8'($urandom_range(255)), 26'($urandom()), 6'd0};
    burst.addr[5:4] = 2'($urandom_range(4 - beats));
    burst.prot = 3'($urandom_range(7)) & 3'b011;
    burst.data = '0;
    burst.err = '0;
    return burst;
  endfunction

  function automatic wr_burst_t new_write();
    wr_burst_t burst;
    burst.len = 2'($urandom_range(3));
    burst.addr = {8'($urandom_range(255)), 26'($urandom()), 6'd0};
    burst.addr[5:4] = 2'($urandom_range(3 - int'(burst.len)));
    burst.prot = 3'($urandom_range(7)) & 3'b011;
    burst.data = {rand128(), rand128(), rand128(), rand128()};
    burst.strb = {$urandom(), $urandom()};
    return burst;
  endfunction

  // Load unit: offer bursts and take released transfers
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ldu_ar_valid_i <= 1'b0;
      ldu_rd_ready_i <= 1'b0;
    end else begin
      rd_burst_t burst;
      if (ldu_ar_valid_i && axi_ar_ready_o) begin
        rd_bursts[ld_seq] = '{
            addr: ldu_ar_addr_i,
            len: ldu_ar_len_i,
            size: ldu_ar_size_i,
            prot: ldu_ar_prot_i,
            data: '0,
            err: '0
        };
        acc_cycle[ld_seq] = cycle;
        ld_seq++;
      end
      if (axi_rd_valid_o && ldu_rd_ready_i) begin
        if (!rd_bursts.exists(rel_seq) || rel_seq >= ar_seq) begin
          $fatal(1, "release of burst %0d before its AR", rel_seq);
        end
        burst = rd_bursts[rel_seq];
        if (axi_rd_data_o !== burst.data[rel_beat*128+:128]) begin
          $fatal(1, "burst %0d beat %0d data %h, expected %h", rel_seq, rel_beat, axi_rd_data_o,
                 burst.data[rel_beat*128+:128]);
        end
        if (axi_rd_last_o !== (rel_beat == int'(burst.len))) begin
          $fatal(1, "burst %0d beat %0d last %b", rel_seq, rel_beat, axi_rd_last_o);
        end
        released_beats++;
        if (axi_rd_last_o) begin
          rd_bursts.delete(rel_seq);
          rel_cycle[rel_seq] = cycle;
          rel_seq++;
          rel_beat = 0;
          released_bursts++;
        end else begin
          rel_beat++;
        end
      end
      if (!ldu_ar_valid_i || axi_ar_ready_o) begin
        ldu_ar_valid_i <= 1'b0;
        if (traffic_on && (offer_read_now || chance(ar_rate))) begin
          if (offer_read_now) first_cycle_reads++;
          offer_read_now = 1'b0;
          burst = new_read();
          ldu_ar_valid_i <= 1'b1;
          ldu_ar_addr_i  <= burst.addr;
          ldu_ar_size_i  <= burst.size;
          ldu_ar_len_i   <= burst.len;
          ldu_ar_prot_i  <= burst.prot;
        end
      end
      ldu_rd_ready_i <= chance(rd_ready_rate);
    end
  end

  // Find the slot that the reference gives burst k: the lowest free below 15,
  // or 15 while no prefetch is outstanding. A slot is busy from the cycle after
  // its burst is accepted until the cycle after the load unit takes its last
  // transfer, and at most 16 bursts are open, so older ones are free.
  function automatic int expected_slot(int k);
    bit busy[16];
    int pf_out;
    for (int i = 0; i < 16; i++) busy[i] = 1'b0;
    for (int j = k - 16; j < k; j++) begin
      if (j >= 0 && burst_slot.exists(
              j
          ) && (!rel_cycle.exists(
              j
          ) || rel_cycle[j] >= acc_cycle[k])) begin
        busy[burst_slot[j]] = 1'b1;
      end
    end
    while (pf_issue_cycles.size() > 0 && pf_issue_cycles[0] < acc_cycle[k]) begin
      void'(pf_issue_cycles.pop_front());
      pf_out_before++;
    end
    while (pf_return_cycles.size() > 0 && pf_return_cycles[0] < acc_cycle[k]) begin
      void'(pf_return_cycles.pop_front());
      pf_out_before--;
    end
    for (int i = 0; i < 15; i++) begin
      if (!busy[i]) return i;
    end
    if (!busy[15] && pf_out_before == 0) return 15;
    return -1;
  endfunction

  // Tell whether slot 15 holds a burst in this cycle
  int slot15_seq;

  function automatic bit slot15_busy();
    return slot15_seq >= 0 && (!rel_cycle.exists(slot15_seq) || rel_cycle[slot15_seq] >= cycle);
  endfunction

  // Follow the line register, and check each prefetch when AR first shows it:
  // it left the register in the cycle before, which needed a held line, EN
  // set, no flush, no burst offered, an empty AR buffer, fewer than 16
  // prefetches outstanding and no burst in slot 15
  task automatic track_prefetch();
    bit new_show;
    new_show = m_axi_arvalid_o && (!prev_arvalid || prev_ar_fire);
    if (new_show && m_axi_aruser_o) begin
      if (prev_arvalid) $fatal(1, "prefetch entered a busy AR buffer");
      if (!pf_reg_prev.valid) $fatal(1, "prefetch AR without a held line");
      if (!prev_en || prev_flush || prev_ldu_valid) begin
        $fatal(1, "prefetch sent with EN %b, flush %b, burst offered %b", prev_en, prev_flush,
               prev_ldu_valid);
      end
      if (prev_pf_out >= PREFETCHES) $fatal(1, "prefetch beyond %0d outstanding", PREFETCHES);
      if (prev_slot15_busy) $fatal(1, "prefetch sent while a burst holds slot 15");
      pf_shown = 1'b1;
      pf_shown_line = pf_reg_prev;
      pf_issue_cycles.push_back(cycle - 1);
      pf_reg.valid = 1'b0;
    end
    if (reset_first_cycle ? axi_pf_ready_o : (axi_pf_ready_o !== !pf_reg.valid)) begin
      $fatal(1, "line ready %b with the register %s", axi_pf_ready_o,
             pf_reg.valid ? "full" : "empty");
    end
    reset_first_cycle = 1'b0;

    // Keep this cycle's state for the check one cycle later
    pf_reg_prev = pf_reg;
    prev_en = dsp_pf_en_i;
    prev_flush = dsp_pf_flush_i;
    prev_ldu_valid = ldu_ar_valid_i;
    prev_arvalid = m_axi_arvalid_o;
    prev_ar_fire = m_axi_arvalid_o && m_axi_arready_i;
    prev_pf_out = pf_owed.size() + int'(pf_shown);
    prev_slot15_busy = slot15_busy();

    // Take or drop a line in this cycle
    if (dsp_pf_flush_i) begin
      if (pf_reg.valid || (adr_pf_valid_i && axi_pf_ready_o)) pf_lines_flushed++;
      pf_reg.valid = 1'b0;
    end else if (adr_pf_valid_i && axi_pf_ready_o) begin
      pf_reg = '{valid: 1'b1, line: adr_pf_line_i, priv: adr_pf_priv_i};
      pf_lines_taken++;
    end
  endtask

  always @(negedge clk_i) cycle++;

  // Address check and CSR: offer checked lines, flip EN and pulse the flush
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      adr_pf_valid_i <= 1'b0;
      dsp_pf_flush_i <= 1'b0;
    end else begin
      if (!adr_pf_valid_i || axi_pf_ready_o) begin
        adr_pf_valid_i <= 1'b0;
        if (pf_lines_to_offer > 0 || offer_line_now || (pf_traffic_on && chance(pf_rate))) begin
          if (offer_line_now) first_cycle_lines++;
          offer_line_now = 1'b0;
          if (pf_lines_to_offer > 0) pf_lines_to_offer--;
          adr_pf_valid_i <= 1'b1;
          adr_pf_line_i  <= {8'($urandom_range(255)), 26'($urandom())};
          adr_pf_priv_i  <= 1'($urandom_range(1));
        end
      end
      dsp_pf_flush_i <= pf_traffic_on && chance(pf_flush_rate);
      if (pf_traffic_on && chance(pf_en_flip_rate)) dsp_pf_en_i <= !dsp_pf_en_i;
    end
  end

  // Slave read side: answer IDs in any order, in order within an ID, and the
  // prefetches of ID 15 in their own order
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axi_arready_i <= 1'b0;
      m_axi_rvalid_i  <= 1'b0;
      reset_first_cycle = 1'b1;
    end else begin
      track_prefetch();
      if (m_axi_arvalid_o && m_axi_arready_i && m_axi_aruser_o) begin
        if (m_axi_arid_o !== 4'd15 || m_axi_arlen_o !== 8'd0 || m_axi_arsize_o !== 3'b100
            || m_axi_arburst_o !== 2'b01 || m_axi_arcache_o !== 4'b0011 || !pf_shown
            || m_axi_araddr_o !== {pf_shown_line.line, 6'd0}
            || m_axi_arprot_o !== {2'b01, pf_shown_line.priv}) begin
          $fatal(1, "prefetch AR fields differ from the held line %h", pf_shown_line.line);
        end
        if (id_busy[15]) $fatal(1, "prefetch AR while a burst owes ID 15");
        pf_owed.push_back(pf_shown_line.line);
        pf_shown = 1'b0;
        pf_reads++;
      end else if (m_axi_arvalid_o && m_axi_arready_i) begin
        int slot;
        if (!rd_bursts.exists(ar_seq)) begin
          $fatal(1, "AR %0d was never requested", ar_seq);
        end
        if (m_axi_araddr_o !== rd_bursts[ar_seq].addr || m_axi_arlen_o !== {6'd0, rd_bursts[ar_seq].len}
            || m_axi_arsize_o !== rd_bursts[ar_seq].size || m_axi_arprot_o !== rd_bursts[ar_seq].prot
            || m_axi_arburst_o !== 2'b01 || m_axi_arcache_o !== 4'b0011) begin
          $fatal(1, "AR %0d fields differ from the request", ar_seq);
        end
        if (id_busy[m_axi_arid_o]) begin
          $fatal(1, "AR %0d reuses busy ID %0d", ar_seq, m_axi_arid_o);
        end
        if (m_axi_aruser_o !== 1'b0) $fatal(1, "AR %0d has ARUSER set", ar_seq);
        slot = expected_slot(ar_seq);
        if (int'(m_axi_arid_o) != slot) begin
          $fatal(1, "AR %0d got slot %0d, expected %0d", ar_seq, m_axi_arid_o, slot);
        end
        if (m_axi_arid_o == 4'd15) begin
          if (pf_owed.size() != 0 || pf_shown) $fatal(1, "burst on ID 15 beside a prefetch");
          slot15_bursts++;
          slot15_seq = ar_seq;
        end
        burst_slot[ar_seq] = int'(m_axi_arid_o);
        id_busy[m_axi_arid_o] = 1'b1;
        id_seq[m_axi_arid_o] = ar_seq;
        id_beat[m_axi_arid_o] = 0;
        ar_seq++;
      end
      if (m_axi_rvalid_i && m_axi_rready_o && r_is_pf) begin
        logic [33:0] line;
        line = pf_owed.pop_front();
        if (m_axi_rresp_i[1]) begin
          r_err_expect.push_back('{addr: {line, 6'd0}, pf: 1'b1});
        end
        pf_return_cycles.push_back(cycle);
        pf_beats++;
        m_axi_rvalid_i <= 1'b0;
      end else if (m_axi_rvalid_i && m_axi_rready_o) begin
        int seq;
        seq = id_seq[m_axi_rid_i];
        rd_bursts[seq].data[id_beat[m_axi_rid_i]*128+:128] = m_axi_rdata_i;
        if (m_axi_rresp_i[1]) begin
          r_err_expect.push_back('{addr: rd_bursts[seq].addr, pf: 1'b0});
          if (m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i[1]) begin
            both_error_cycles++;
          end
        end
        if (m_axi_rlast_i) begin
          id_busy[m_axi_rid_i] = 1'b0;
        end
        id_beat[m_axi_rid_i]++;
        m_axi_rvalid_i <= 1'b0;
      end
      if (!m_axi_rvalid_i || m_axi_rready_o) begin
        if (chance(r_rate)) begin
          int candidates[$];
          candidates.delete();
          for (int i = 0; i < 16; i++) begin
            if (id_busy[i]) candidates.push_back(i);
          end
          // Offer a prefetch beat as ID 16, which stands for ID 15
          if (pf_owed.size() > 0 && !pf_r_hold) begin
            if (id_busy[15]) $fatal(1, "ID 15 owed to a burst and a prefetch");
            candidates.push_back(16);
          end
          if (candidates.size() > 0) begin
            int id;
            logic [1:0] resp;
            id   = candidates[$urandom_range(candidates.size()-1)];
            resp = chance(err_rate) ? (chance(50) ? 2'b10 : 2'b11) : (chance(90) ? 2'b00 : 2'b01);
            m_axi_rvalid_i <= 1'b1;
            m_axi_rdata_i  <= rand128();
            m_axi_rresp_i  <= resp;
            if (id == 16) begin
              r_is_pf = 1'b1;
              m_axi_rid_i   <= 4'd15;
              m_axi_rlast_i <= 1'b1;
            end else begin
              r_is_pf = 1'b0;
              m_axi_rid_i   <= 4'(id);
              m_axi_rlast_i <= id_beat[id] == int'(rd_bursts[id_seq[id]].len);
            end
          end
        end
      end
      m_axi_arready_i <= chance(slave_ready_rate);
    end
  end

  // Store unit: offer bursts, then their beats in order
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      stu_aw_valid_i <= 1'b0;
      stu_w_valid_i  <= 1'b0;
    end else begin
      wr_burst_t burst;
      if (stu_aw_valid_i && axi_aw_ready_o) begin
        wr_bursts[st_seq] = '{
            addr: stu_aw_addr_i,
            len: stu_aw_len_i,
            prot: stu_aw_prot_i,
            data: wr_bursts[st_seq].data,
            strb: wr_bursts[st_seq].strb
        };
        st_seq++;
      end
      if (stu_w_valid_i && axi_w_ready_o) begin
        if (stu_w_last_i) begin
          st_w_seq++;
          st_w_beat = 0;
        end else begin
          st_w_beat++;
        end
      end
      if (!stu_aw_valid_i || axi_aw_ready_o) begin
        stu_aw_valid_i <= 1'b0;
        if (traffic_on && (offer_write_now || chance(aw_rate))) begin
          if (offer_write_now) first_cycle_writes++;
          offer_write_now = 1'b0;
          burst = new_write();
          wr_bursts[st_seq] = burst;
          stu_aw_valid_i <= 1'b1;
          stu_aw_addr_i  <= burst.addr;
          stu_aw_len_i   <= burst.len;
          stu_aw_prot_i  <= burst.prot;
        end
      end
      if (!stu_w_valid_i || axi_w_ready_o) begin
        stu_w_valid_i <= 1'b0;
        if (st_w_seq < st_seq && chance(80)) begin
          stu_w_valid_i <= 1'b1;
          stu_w_data_i  <= wr_bursts[st_w_seq].data[st_w_beat*128+:128];
          stu_w_strb_i  <= wr_bursts[st_w_seq].strb[st_w_beat*16+:16];
          stu_w_last_i  <= st_w_beat == int'(wr_bursts[st_w_seq].len);
        end
      end
    end
  end

  // Slave write side: check bursts and answer B in order
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axi_awready_i <= 1'b0;
      m_axi_wready_i  <= 1'b0;
      m_axi_bvalid_i  <= 1'b0;
    end else begin
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        if (!wr_bursts.exists(aw_seq) || aw_seq >= st_seq) begin
          $fatal(1, "AW %0d was never requested", aw_seq);
        end
        if (m_axi_awaddr_o !== wr_bursts[aw_seq].addr || m_axi_awlen_o !== {6'd0, wr_bursts[aw_seq].len}
            || m_axi_awprot_o !== wr_bursts[aw_seq].prot || m_axi_awid_o !== 4'd0
            || m_axi_awsize_o !== 3'b100 || m_axi_awburst_o !== 2'b01
            || m_axi_awcache_o !== 4'b0011) begin
          $fatal(1, "AW %0d fields differ from the request", aw_seq);
        end
        aw_seq++;
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        if (m_axi_wdata_o !== wr_bursts[w_seq].data[w_beat*128+:128]
            || m_axi_wstrb_o !== wr_bursts[w_seq].strb[w_beat*16+:16]
            || m_axi_wlast_o !== (w_beat == int'(wr_bursts[w_seq].len))) begin
          $fatal(1, "W burst %0d beat %0d differs from the request", w_seq, w_beat);
        end
        if (m_axi_wlast_o) begin
          w_seq++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        if (!axi_b_done_o) begin
          $fatal(1, "B %0d without axi_b_done_o", b_seq);
        end
        if (m_axi_bresp_i[1]) begin
          b_err_expect.push_back(wr_bursts[b_seq].addr);
        end
        wr_bursts.delete(b_seq);
        b_seq++;
        write_bursts++;
        m_axi_bvalid_i <= 1'b0;
      end else if (axi_b_done_o) begin
        $fatal(1, "axi_b_done_o without a B");
      end
      if (!m_axi_bvalid_i || m_axi_bready_o) begin
        int next_b;
        next_b = b_seq + ((m_axi_bvalid_i && m_axi_bready_o) ? 1 : 0);
        if (next_b < aw_seq && next_b < w_seq && chance(b_rate)) begin
          m_axi_bvalid_i <= 1'b1;
          m_axi_bid_i    <= 4'd0;
          m_axi_bresp_i  <= chance(err_rate) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        end
      end
      m_axi_awready_i <= chance(slave_ready_rate);
      m_axi_wready_i  <= chance(slave_ready_rate);
    end
  end

  // Match every bus-error report against its channel
  always @(posedge clk_i) begin
    if (rst_ni && berr_valid_o) begin
      if (berr_write_o) begin
        if (berr_pf_o) $fatal(1, "write error report with the prefetch flag");
        if (b_err_expect.size() == 0) $fatal(1, "unexpected write error report");
        if (berr_addr_o !== b_err_expect[0]) begin
          $fatal(1, "write error address %h, expected %h", berr_addr_o, b_err_expect[0]);
        end
        void'(b_err_expect.pop_front());
      end else begin
        if (r_err_expect.size() == 0) $fatal(1, "unexpected read error report");
        if (berr_addr_o !== r_err_expect[0].addr || berr_pf_o !== r_err_expect[0].pf) begin
          $fatal(1, "read error address %h prefetch %b, expected %h prefetch %b", berr_addr_o,
                 berr_pf_o, r_err_expect[0].addr, r_err_expect[0].pf);
        end
        if (berr_pf_o) pf_reports++;
        void'(r_err_expect.pop_front());
      end
      reports++;
    end
  end

  // Check quiet outputs during reset
  always @(posedge clk_i) begin
    if (!rst_ni && (m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_rready_o
        || m_axi_bready_o || axi_ar_ready_o || axi_aw_ready_o || axi_w_ready_o
        || axi_rd_valid_o || berr_valid_o || axi_pf_ready_o || berr_pf_o)) begin
      errors_in_reset++;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    clear_models();
    repeat (cycles) @(negedge clk_i);
    clear_models();
    offer_read_now = 1'b1;
    offer_write_now = 1'b1;
    offer_line_now = 1'b1;
    rst_ni = 1'b1;
  endtask

  task automatic drain(string phase);
    int limit;
    traffic_on = 1'b0;
    pf_traffic_on = 1'b0;
    pf_r_hold = 1'b0;
    @(negedge clk_i);
    dsp_pf_en_i = 1'b1;
    limit = 0;
    while (!(axi_idle_o && !ldu_ar_valid_i && !stu_aw_valid_i && st_w_seq == st_seq
             && !m_axi_rvalid_i && !m_axi_bvalid_i && b_seq == st_seq && !adr_pf_valid_i
             && pf_lines_to_offer == 0 && pf_owed.size() == 0 && !pf_shown
             && !pf_reg.valid)) begin
      @(posedge clk_i);
      limit++;
      if (limit > 20000) $fatal(1, "%s: no drain after %0d cycles", phase, limit);
    end
    if (rel_seq != ld_seq || r_err_expect.size() != 0 || b_err_expect.size() != 0) begin
      $fatal(1, "%s: drained with %0d bursts or %0d reports left", phase, ld_seq - rel_seq,
             r_err_expect.size() + b_err_expect.size());
    end
    $display("%s: drained, %0d read bursts, %0d beats, %0d write bursts, %0d reports", phase,
             released_bursts, released_beats, write_bursts, reports);
    $display("%s: %0d prefetch reads, %0d prefetch beats, %0d prefetch reports", phase, pf_reads,
             pf_beats, pf_reports);
  endtask

  // Fill all slots, then time the release of 64 beats
  task automatic release_rate();
    int first;
    int last;
    int beats;
    $display("release rate: filling 16 slots of 4 beats");
    rd_ready_rate = 0;
    err_rate = 0;
    r_rate = 100;
    slave_ready_rate = 100;
    for (int i = 0; i < 16; i++) begin
      @(negedge clk_i);
      ldu_ar_valid_i = 1'b1;
      ldu_ar_addr_i  = 40'h1000 + 40'(i * 64);
      ldu_ar_size_i  = 3'd4;
      ldu_ar_len_i   = 2'd3;
      ldu_ar_prot_i  = 3'b010;
      @(posedge clk_i);
      while (!axi_ar_ready_o) @(posedge clk_i);
    end
    @(negedge clk_i);
    ldu_ar_valid_i = 1'b0;
    wait_cycles(200);
    if (ar_seq != ld_seq || axi_ar_ready_o) begin
      $fatal(1, "release rate: %0d of %0d ARs sent, ready %b with 16 slots held", ar_seq, ld_seq,
             axi_ar_ready_o);
    end
    rd_ready_rate = 100;
    first = -1;
    beats = 0;
    for (int cycle = 0; cycle < 200 && beats < 64; cycle++) begin
      @(posedge clk_i);
      if (axi_rd_valid_o && ldu_rd_ready_i) begin
        if (first < 0) first = cycle;
        last = cycle;
        beats++;
      end
    end
    if (beats != 64 || last - first != 63) begin
      $fatal(1, "release rate: %0d beats in %0d cycles", beats, last - first + 1);
    end
    $display("release rate: 64 beats in 64 cycles");
  endtask

  // Offer one burst of four beats and wait up to a limit for its acceptance
  task automatic offer_burst(int index, int limit, output bit taken);
    @(negedge clk_i);
    ldu_ar_valid_i = 1'b1;
    ldu_ar_addr_i = 40'h8000 + 40'(index * 64);
    ldu_ar_size_i = 3'd4;
    ldu_ar_len_i = 2'd3;
    ldu_ar_prot_i = 3'b010;
    taken = 1'b0;
    for (int i = 0; i < limit && !taken; i++) begin
      @(posedge clk_i);
      taken = axi_ar_ready_o;
    end
  endtask

  task automatic wait_for(string what, int limit, ref int count, input int target);
    for (int i = 0; i < limit && count < target; i++) @(posedge clk_i);
    if (count < target) $fatal(1, "%s: %0d of %0d after %0d cycles", what, count, target, limit);
  endtask

  // Hold 16 prefetches on ID 15, run bursts behind them, then hold slot 15
  // with a burst while a line waits
  task automatic prefetch_limit();
    int reads;
    int bursts;
    int released;
    bit taken;
    $display("prefetch limit: 16 prefetches held on ID 15");
    rd_ready_rate = 0;
    err_rate = 0;
    r_rate = 100;
    slave_ready_rate = 100;
    pf_r_hold = 1'b1;
    reads = pf_reads;
    @(negedge clk_i);
    dsp_pf_en_i = 1'b1;
    pf_lines_to_offer = PREFETCHES + 1;
    wait_cycles(100);
    if (pf_reads - reads != PREFETCHES || !pf_reg.valid || pf_lines_to_offer != 0) begin
      $fatal(1, "prefetch limit: %0d prefetch reads, line held %b", pf_reads - reads, pf_reg.valid);
    end

    $display("prefetch limit: bursts get 15 slots while prefetches are outstanding");
    bursts = ld_seq;
    for (int i = 0; i < 15; i++) begin
      offer_burst(i, 50, taken);
      if (!taken) $fatal(1, "prefetch limit: burst %0d not accepted", i);
    end
    offer_burst(15, 60, taken);
    if (taken || ld_seq - bursts != 15) begin
      $fatal(1, "prefetch limit: a burst took slot 15 with prefetches outstanding");
    end

    $display("prefetch limit: bursts behind the prefetches are released");
    released = released_bursts;
    rd_ready_rate = 100;
    wait_for("prefetch limit: bursts released", 400, released_bursts, released + 16);
    if (pf_owed.size() != PREFETCHES || pf_reads - reads != PREFETCHES) begin
      $fatal(1, "prefetch limit: prefetches no longer outstanding");
    end
    @(negedge clk_i);
    ldu_ar_valid_i = 1'b0;

    $display("prefetch limit: the held line waits while a burst holds slot 15");
    pf_r_hold = 1'b0;
    wait_for("prefetch limit: prefetch beats", 400, pf_beats, pf_beats + PREFETCHES + 1);
    @(negedge clk_i);
    dsp_pf_en_i = 1'b0;
    rd_ready_rate = 0;
    bursts = slot15_bursts;
    for (int i = 0; i < 16; i++) begin
      offer_burst(i, 50, taken);
      if (!taken) $fatal(1, "prefetch limit: burst %0d of 16 not accepted", i);
    end
    @(negedge clk_i);
    ldu_ar_valid_i = 1'b0;
    wait_cycles(50);
    if (slot15_bursts != bursts + 1) $fatal(1, "prefetch limit: no burst took slot 15");
    reads = pf_reads;
    pf_lines_to_offer = 1;
    dsp_pf_en_i = 1'b1;
    wait_cycles(60);
    if (pf_reads != reads || !pf_reg.valid) begin
      $fatal(1, "prefetch limit: prefetch sent while a burst holds slot 15");
    end
    rd_ready_rate = 100;
    released = pf_reads;
    wait_for("prefetch limit: prefetch after slot 15 frees", 300, pf_reads, released + 1);
    $display("prefetch limit: done");
  endtask

  // Drop a held line by flush, alone and behind 16 outstanding prefetches
  task automatic flush_held();
    int reads;
    $display("flush: a line held with EN clear");
    @(negedge clk_i);
    dsp_pf_en_i = 1'b0;
    reads = pf_reads;
    pf_lines_to_offer = 1;
    wait_cycles(5);
    if (!pf_reg.valid || axi_idle_o || axi_pf_ready_o) begin
      $fatal(1, "flush: line not held, or idle %b with it held", axi_idle_o);
    end
    @(negedge clk_i);
    dsp_pf_flush_i = 1'b1;
    @(negedge clk_i);
    dsp_pf_flush_i = 1'b0;
    dsp_pf_en_i = 1'b1;
    wait_cycles(2);
    if (!axi_idle_o || !axi_pf_ready_o) $fatal(1, "flush: line not dropped");
    wait_cycles(50);
    if (pf_reads != reads) $fatal(1, "flush: dropped line was sent");

    $display("flush: a line held behind 16 outstanding prefetches");
    pf_r_hold = 1'b1;
    r_rate = 100;
    slave_ready_rate = 100;
    pf_lines_to_offer = PREFETCHES + 1;
    wait_cycles(100);
    if (pf_reads - reads != PREFETCHES || !pf_reg.valid) begin
      $fatal(1, "flush: %0d prefetch reads before the flush", pf_reads - reads);
    end
    @(negedge clk_i);
    dsp_pf_flush_i = 1'b1;
    @(negedge clk_i);
    dsp_pf_flush_i = 1'b0;
    pf_r_hold = 1'b0;
    wait_cycles(100);
    if (pf_reads - reads != PREFETCHES || pf_owed.size() != 0 || !axi_idle_o) begin
      $fatal(1, "flush: %0d prefetch reads, %0d owed, idle %b", pf_reads - reads, pf_owed.size(),
             axi_idle_o);
    end
    $display("flush: done");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_rob: seed %0d", seed);

    traffic_on = 1'b0;
    ar_rate = 60;
    r_rate = 50;
    rd_ready_rate = 70;
    aw_rate = 40;
    b_rate = 50;
    err_rate = 20;
    slave_ready_rate = 70;
    pf_traffic_on = 1'b0;
    pf_rate = 0;
    pf_en_flip_rate = 0;
    pf_flush_rate = 0;
    pf_r_hold = 1'b0;
    pf_lines_to_offer = 0;
    dsp_pf_en_i = 1'b0;
    dsp_pf_flush_i = 1'b0;
    adr_pf_valid_i = 1'b0;
    clear_models();
    #1 rst_ni = 1'b0;
    apply_reset(3);

    // Check the release rate on an otherwise quiet bus
    release_rate();
    drain("release rate");

    // Run prefetches against the limits of ID 15 and slot 15, and flushes
    prefetch_limit();
    drain("prefetch limit");
    flush_held();
    drain("flush");

    // Run random traffic with resets in mid-traffic
    for (int round = 0; round <= RESETS; round++) begin
      ar_rate = $urandom_range(20, 90);
      r_rate = $urandom_range(20, 90);
      rd_ready_rate = $urandom_range(20, 100);
      aw_rate = $urandom_range(20, 90);
      b_rate = $urandom_range(20, 90);
      err_rate = $urandom_range(10, 40);
      slave_ready_rate = $urandom_range(30, 100);
      pf_rate = $urandom_range(5, 60);
      pf_en_flip_rate = $urandom_range(0, 2);
      pf_flush_rate = $urandom_range(0, 2);
      dsp_pf_en_i = 1'b1;
      traffic_on = 1'b1;
      pf_traffic_on = 1'b1;
      $display("round %0d: traffic for %0d cycles", round, RANDOM_CYCLES / (RESETS + 1));
      wait_cycles(RANDOM_CYCLES / (RESETS + 1));
      if (round < RESETS) begin
        $display("round %0d: reset in mid-traffic", round);
        apply_reset($urandom_range(1, 4));
      end
    end
    drain("random traffic");

    // Force error responses on both channels in the same cycle
    err_rate = 100;
    r_rate = 100;
    b_rate = 100;
    ar_rate = 50;
    aw_rate = 50;
    rd_ready_rate = 100;
    slave_ready_rate = 100;
    pf_rate = 30;
    pf_en_flip_rate = 0;
    pf_flush_rate = 0;
    dsp_pf_en_i = 1'b1;
    traffic_on = 1'b1;
    pf_traffic_on = 1'b1;
    $display("errors: every response is an error");
    wait_cycles(2000);
    drain("errors");

    if (first_cycle_reads < RESETS || first_cycle_writes < RESETS || first_cycle_lines < RESETS) begin
      $fatal(1, "missed a request in the first cycle after reset");
    end
    if (pf_reads == 0 || pf_reports == 0 || slot15_bursts == 0 || pf_lines_flushed == 0) begin
      $fatal(1, "prefetch traffic missing: %0d reads, %0d reports, %0d slot 15 bursts, %0d flushed",
             pf_reads, pf_reports, slot15_bursts, pf_lines_flushed);
    end
    if (both_error_cycles == 0) $fatal(1, "no cycle had errors on both channels");
    if (errors_in_reset != 0)
      $fatal(1, "%0d cycles with a valid or ready in reset", errors_in_reset);
    $display("requests in the first cycle after reset: %0d reads, %0d writes", first_cycle_reads,
             first_cycle_writes);
    $display("errors on both channels in one cycle: %0d times", both_error_cycles);
    $display("prefetch lines taken %0d, flushed %0d, reads %0d, reports %0d, bursts in slot 15 %0d",
             pf_lines_taken, pf_lines_flushed, pf_reads, pf_reports, slot15_bursts);
    $display("PASS");
    $finish;
  end

endmodule
