// AXI master checker

module kdy_axi_sva (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         ldu_ar_valid_i,
    input logic         axi_ar_ready_o,
    input logic [ 39:0] ldu_ar_addr_i,
    input logic [  2:0] ldu_ar_size_i,
    input logic [  1:0] ldu_ar_len_i,
    input logic [  2:0] ldu_ar_prot_i,
    input logic         axi_rd_valid_o,
    input logic [127:0] axi_rd_data_o,
    input logic         axi_rd_last_o,
    input logic         ldu_rd_ready_i,
    input logic         adr_pf_valid_i,
    input logic [ 33:0] adr_pf_line_i,
    input logic         adr_pf_priv_i,
    input logic         axi_pf_ready_o,
    input logic         dsp_pf_en_i,
    input logic         dsp_pf_flush_i,
    input logic         pf_issue_i,
    input logic         stu_aw_valid_i,
    input logic         axi_aw_ready_o,
    input logic [ 39:0] stu_aw_addr_i,
    input logic [  1:0] stu_aw_len_i,
    input logic [  2:0] stu_aw_prot_i,
    input logic         stu_w_valid_i,
    input logic         axi_w_ready_o,
    input logic [127:0] stu_w_data_i,
    input logic [ 15:0] stu_w_strb_i,
    input logic         stu_w_last_i,
    input logic         axi_b_done_o,
    input logic [  3:0] m_axi_awid_o,
    input logic [ 39:0] m_axi_awaddr_o,
    input logic [  7:0] m_axi_awlen_o,
    input logic [  2:0] m_axi_awsize_o,
    input logic [  1:0] m_axi_awburst_o,
    input logic [  3:0] m_axi_awcache_o,
    input logic [  2:0] m_axi_awprot_o,
    input logic         m_axi_awvalid_o,
    input logic         m_axi_awready_i,
    input logic [127:0] m_axi_wdata_o,
    input logic [ 15:0] m_axi_wstrb_o,
    input logic         m_axi_wlast_o,
    input logic         m_axi_wvalid_o,
    input logic         m_axi_wready_i,
    input logic [  3:0] m_axi_bid_i,
    input logic [  1:0] m_axi_bresp_i,
    input logic         m_axi_bvalid_i,
    input logic         m_axi_bready_o,
    input logic [  3:0] m_axi_arid_o,
    input logic [ 39:0] m_axi_araddr_o,
    input logic [  7:0] m_axi_arlen_o,
    input logic [  2:0] m_axi_arsize_o,
    input logic [  1:0] m_axi_arburst_o,
    input logic [  3:0] m_axi_arcache_o,
    input logic [  2:0] m_axi_arprot_o,
    input logic         m_axi_aruser_o,
    input logic         m_axi_arvalid_o,
    input logic         m_axi_arready_i,
    input logic [  3:0] m_axi_rid_i,
    input logic [127:0] m_axi_rdata_i,
    input logic [  1:0] m_axi_rresp_i,
    input logic         m_axi_rlast_i,
    input logic         m_axi_rvalid_i,
    input logic         m_axi_rready_o,
    input logic         berr_valid_o,
    input logic [ 39:0] berr_addr_o,
    input logic         berr_write_o,
    input logic         berr_pf_o,
    input logic         axi_idle_o
);

  localparam int SLOTS = 16;
  localparam int WRITES = 8;
  localparam int PREFETCHES = 16;
  localparam logic [3:0] PF_ID = 4'd15;

  logic ldu_ar_fire;
  logic rd_fire;
  logic stu_aw_fire;
  logic stu_w_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic r_error;
  logic b_error;
  logic pf_ar_fire;
  logic demand_ar_fire;
  logic r_pf;
  logic r_demand;

  assign ldu_ar_fire = ldu_ar_valid_i & axi_ar_ready_o;
  assign rd_fire     = axi_rd_valid_o & ldu_rd_ready_i;
  assign stu_aw_fire = stu_aw_valid_i & axi_aw_ready_o;
  assign stu_w_fire  = stu_w_valid_i & axi_w_ready_o;
  assign ar_fire     = m_axi_arvalid_o & m_axi_arready_i;
  assign r_fire      = m_axi_rvalid_i & m_axi_rready_o;
  assign aw_fire     = m_axi_awvalid_o & m_axi_awready_i;
  assign w_fire      = m_axi_wvalid_o & m_axi_wready_i;
  assign b_fire      = m_axi_bvalid_i & m_axi_bready_o;
  assign r_error     = m_axi_rresp_i[1];
  assign b_error     = m_axi_bresp_i[1];

  // Track prefetches from the line register to their beat. An ID 15 beat is
  // a prefetch's while one is owed on the bus.
  logic        pf_hold;
  logic [33:0] pf_hold_line;
  logic        pf_hold_priv;
  logic        pf_buffered;
  logic [33:0] pf_buffered_line;
  logic        pf_buffered_priv;
  logic [ 4:0] pf_owed;
  logic [33:0] pf_lines         [PREFETCHES];
  logic [ 3:0] pf_lines_head;
  logic [ 3:0] pf_lines_tail;
  logic        r_report_pf;
  logic [39:0] r_report_addr;

  assign pf_ar_fire     = ar_fire & m_axi_aruser_o;
  assign demand_ar_fire = ar_fire & ~m_axi_aruser_o;
  assign r_pf           = m_axi_rid_i == PF_ID && pf_owed != '0;
  assign r_demand       = r_fire & ~r_pf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_hold       <= 1'b0;
      pf_buffered   <= 1'b0;
      pf_owed       <= '0;
      pf_lines_head <= '0;
      pf_lines_tail <= '0;
      r_report_pf   <= 1'b0;
      r_report_addr <= '0;
    end else begin
      if (dsp_pf_flush_i) begin
        pf_hold <= 1'b0;
      end else if (adr_pf_valid_i && axi_pf_ready_o) begin
        pf_hold      <= 1'b1;
        pf_hold_line <= adr_pf_line_i;
        pf_hold_priv <= adr_pf_priv_i;
      end else if (pf_issue_i) begin
        pf_hold <= 1'b0;
      end
      if (pf_issue_i) begin
        pf_buffered      <= 1'b1;
        pf_buffered_line <= pf_hold_line;
        pf_buffered_priv <= pf_hold_priv;
      end else if (pf_ar_fire) begin
        pf_buffered <= 1'b0;
      end
      if (pf_ar_fire) begin
        pf_lines[pf_lines_tail] <= m_axi_araddr_o[39:6];
        pf_lines_tail <= pf_lines_tail + 1'b1;
      end
      if (r_fire && r_pf) pf_lines_head <= pf_lines_head + 1'b1;
      pf_owed <= pf_owed + 5'(pf_ar_fire) - 5'(r_fire && r_pf);
      if (r_fire && r_error) begin
        r_report_pf   <= r_pf;
        r_report_addr <= {pf_lines[pf_lines_head], 6'd0};
      end
    end
  end

  // Track read bursts from the ports, in request order
  localparam int TRACK = 32;

  logic [4:0] ld_seq;
  logic [4:0] ar_seq;
  logic [4:0] rel_seq;
  logic [1:0] release_beat;
  logic [4:0] reads_out;
  logic [SLOTS-1:0] slot_out;
  logic [4:0] slot_entry[SLOTS];
  logic [2:0] slot_rcv[SLOTS];
  logic [1:0] entry_len[TRACK];
  logic [TRACK-1:0] entry_done;
  logic [4:0] bursts_held;
  logic [31:0] beats_in;
  logic [31:0] beats_out;

  assign bursts_held = 5'(ld_seq - rel_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_seq       <= '0;
      ar_seq       <= '0;
      rel_seq      <= '0;
      release_beat <= '0;
      reads_out    <= '0;
      slot_out     <= '0;
      entry_done   <= '0;
      beats_in     <= '0;
      beats_out    <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_entry[i] <= '0;
        slot_rcv[i]   <= '0;
      end
      for (int i = 0; i < TRACK; i++) begin
        entry_len[i] <= '0;
      end
    end else begin
      if (ldu_ar_fire) begin
        ld_seq             <= ld_seq + 1'b1;
        entry_len[ld_seq]  <= ldu_ar_len_i;
        entry_done[ld_seq] <= 1'b0;
      end
      if (demand_ar_fire) begin
        ar_seq                   <= ar_seq + 1'b1;
        slot_out[m_axi_arid_o]   <= 1'b1;
        slot_entry[m_axi_arid_o] <= ar_seq;
        slot_rcv[m_axi_arid_o]   <= '0;
      end
      if (r_demand) begin
        slot_rcv[m_axi_rid_i] <= slot_rcv[m_axi_rid_i] + 1'b1;
        beats_in <= beats_in + 1;
        if (m_axi_rlast_i) begin
          slot_out[m_axi_rid_i] <= 1'b0;
          entry_done[slot_entry[m_axi_rid_i]] <= 1'b1;
        end
      end
      if (rd_fire) begin
        beats_out <= beats_out + 1;
        if (axi_rd_last_o) begin
          rel_seq      <= rel_seq + 1'b1;
          release_beat <= '0;
        end else begin
          release_beat <= release_beat + 1'b1;
        end
      end
      reads_out <= reads_out + 5'(demand_ar_fire) - 5'(r_demand & m_axi_rlast_i);
    end
  end

  // Track write bursts from the ports
  logic [1:0] w_len_queue[WRITES];
  logic [2:0] w_len_head;
  logic [2:0] w_len_tail;
  logic [3:0] w_len_count;
  logic [1:0] w_beat;
  logic [3:0] writes_held;
  logic [3:0] aw_out;
  logic [3:0] w_done_out;
  logic [1:0] r_reports_due;
  logic [1:0] b_reports_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_len_head    <= '0;
      w_len_tail    <= '0;
      w_len_count   <= '0;
      w_beat        <= '0;
      writes_held   <= '0;
      aw_out        <= '0;
      w_done_out    <= '0;
      r_reports_due <= '0;
      b_reports_due <= '0;
    end else begin
      if (stu_aw_fire) begin
        w_len_queue[w_len_tail] <= stu_aw_len_i;
        w_len_tail <= w_len_tail + 1'b1;
      end
      if (w_fire) begin
        if (m_axi_wlast_o) begin
          w_beat     <= '0;
          w_len_head <= w_len_head + 1'b1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      w_len_count   <= w_len_count + 4'(stu_aw_fire) - 4'(w_fire & m_axi_wlast_o);
      writes_held   <= writes_held + 4'(stu_aw_fire) - 4'(axi_b_done_o);
      aw_out        <= aw_out + 4'(aw_fire) - 4'(b_fire);
      w_done_out    <= w_done_out + 4'(w_fire & m_axi_wlast_o) - 4'(b_fire);
      r_reports_due <= r_reports_due + 2'(r_fire & r_error) - 2'(berr_valid_o & !berr_write_o);
      b_reports_due <= b_reports_due + 2'(b_fire & b_error) - 2'(berr_valid_o & berr_write_o);
    end
  end

  // Follow each request channel through its skid buffer, from the unit's
  // handshake to the AXI handshake
  localparam int BUFFERED = 2;

  logic [ 47:0] ar_queue      [4];
  logic [  1:0] ar_queue_head;
  logic [  1:0] ar_queue_tail;
  logic [  2:0] ar_held;
  logic [ 44:0] aw_queue      [4];
  logic [  1:0] aw_queue_head;
  logic [  1:0] aw_queue_tail;
  logic [  2:0] aw_held;
  logic [144:0] w_queue       [4];
  logic [  1:0] w_queue_head;
  logic [  1:0] w_queue_tail;
  logic [  2:0] w_held;
  int           aw_ahead;
  logic         w_burst_shown;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_queue_head <= '0;
      ar_queue_tail <= '0;
      ar_held       <= '0;
      aw_queue_head <= '0;
      aw_queue_tail <= '0;
      aw_held       <= '0;
      w_queue_head  <= '0;
      w_queue_tail  <= '0;
      w_held        <= '0;
      aw_ahead      <= 0;
    end else begin
      if (ldu_ar_fire) begin
        ar_queue[ar_queue_tail] <= {ldu_ar_addr_i, ldu_ar_len_i, ldu_ar_size_i, ldu_ar_prot_i};
        ar_queue_tail <= ar_queue_tail + 1'b1;
      end
      if (demand_ar_fire) ar_queue_head <= ar_queue_head + 1'b1;
      if (stu_aw_fire) begin
        aw_queue[aw_queue_tail] <= {stu_aw_addr_i, stu_aw_len_i, stu_aw_prot_i};
        aw_queue_tail <= aw_queue_tail + 1'b1;
      end
      if (aw_fire) aw_queue_head <= aw_queue_head + 1'b1;
      if (stu_w_fire) begin
        w_queue[w_queue_tail] <= {stu_w_data_i, stu_w_strb_i, stu_w_last_i};
        w_queue_tail <= w_queue_tail + 1'b1;
      end
      if (w_fire) w_queue_head <= w_queue_head + 1'b1;
      ar_held  <= ar_held + 3'(ldu_ar_fire) - 3'(demand_ar_fire);
      aw_held  <= aw_held + 3'(stu_aw_fire) - 3'(aw_fire);
      w_held   <= w_held + 3'(stu_w_fire) - 3'(w_fire);
      aw_ahead <= aw_ahead + int'(aw_fire) - int'(w_fire & m_axi_wlast_o);
    end
  end

  // The AW of the oldest W burst is shown or already taken
  assign w_burst_shown = aw_ahead + int'(m_axi_awvalid_o) > 0;

  // Send every accepted request once, in order and unchanged
  a_ar_buffer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    demand_ar_fire |-> ar_held != 0 && {m_axi_araddr_o, m_axi_arlen_o[1:0], m_axi_arsize_o,
      m_axi_arprot_o} == ar_queue[ar_queue_head]);
  a_aw_buffer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> aw_held != 0
      && {m_axi_awaddr_o, m_axi_awlen_o[1:0], m_axi_awprot_o} == aw_queue[aw_queue_head]);
  a_w_buffer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> w_held != 0
      && {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o} == w_queue[w_queue_head]);

  // Hold at most two requests per channel, and show the oldest one
  a_ar_buffer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_held + 3'(pf_buffered) <= 3'(BUFFERED) && (ar_held == 0 || m_axi_arvalid_o)
      && (!pf_buffered || m_axi_arvalid_o));
  a_aw_buffer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_held <= 3'(BUFFERED) && (aw_held == 0 || m_axi_awvalid_o));
  a_w_buffer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_held <= 3'(BUFFERED) && (w_held == 0 || !w_burst_shown || m_axi_wvalid_o));

  // Show a W beat only with or after the AW of its burst
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> w_burst_shown);

  // Check handshakes hold valid and payload until ready
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      {m_axi_arid_o,
      m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o, m_axi_arcache_o,
      m_axi_arprot_o, m_axi_aruser_o}
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      {m_axi_awid_o,
      m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o, m_axi_awcache_o,
      m_axi_awprot_o}
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i
      && $stable(
      {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}
  ));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i
      && $stable(
      {m_axi_bid_i, m_axi_bresp_i}
  ));
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_valid_o && !ldu_rd_ready_i |=> axi_rd_valid_o
      && $stable(
      {axi_rd_data_o, axi_rd_last_o}
  ));
  a_ldu_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldu_ar_valid_i && !axi_ar_ready_o |=> ldu_ar_valid_i
      && $stable(
      {ldu_ar_addr_i, ldu_ar_size_i, ldu_ar_len_i, ldu_ar_prot_i}
  ));
  a_stu_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stu_aw_valid_i && !axi_aw_ready_o |=> stu_aw_valid_i
      && $stable(
      {stu_aw_addr_i, stu_aw_len_i, stu_aw_prot_i}
  ));
  a_stu_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stu_w_valid_i && !axi_w_ready_o |=> stu_w_valid_i
      && $stable(
      {stu_w_data_i, stu_w_strb_i, stu_w_last_i}
  ));

  // Check the fixed request fields
  a_ar_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> m_axi_arburst_o == 2'b01 && m_axi_arcache_o == 4'b0011
      && m_axi_arlen_o < 8'd4);
  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> m_axi_awid_o == 4'd0 && m_axi_awburst_o == 2'b01
      && m_axi_awcache_o == 4'b0011 && m_axi_awsize_o == 3'b100 && m_axi_awlen_o < 8'd4);

  // Check read IDs against slot use
  a_ar_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    demand_ar_fire |-> !slot_out[m_axi_arid_o] && ar_seq != ld_seq
      && m_axi_arlen_o == {6'd0, entry_len[ar_seq]});
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> r_pf || slot_out[m_axi_rid_i]);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_demand |-> m_axi_rlast_i == (slot_rcv[m_axi_rid_i] == {1'b0, entry_len[slot_entry[m_axi_rid_i]]}));

  // Check each prefetch read: one beat at the start of the held line, ID 15
  a_pf_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && m_axi_aruser_o |-> m_axi_arid_o == PF_ID && m_axi_arlen_o == 8'd0
      && m_axi_arsize_o == 3'b100 && m_axi_araddr_o[5:0] == 6'd0);
  a_pf_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_ar_fire |-> pf_buffered && m_axi_araddr_o[39:6] == pf_buffered_line
      && m_axi_arprot_o == {2'b01, pf_buffered_priv});

  // Send a prefetch only from a held line, with EN set, no flush and no burst
  // offered, below the limit, into an empty AR buffer
  a_pf_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_issue_i |-> pf_hold && dsp_pf_en_i && !dsp_pf_flush_i && !ldu_ar_valid_i
      && pf_owed + 5'(pf_buffered) < 5'(PREFETCHES) && !m_axi_arvalid_o && ar_held == 0
      && !pf_buffered);
  a_pf_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_pf_ready_o |-> !pf_hold);

  // Keep ID 15 for prefetches or for one burst, never both
  a_pf_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(slot_out[PF_ID] && (pf_owed != '0 || pf_buffered))
      && pf_owed + 5'(pf_buffered) <= 5'(PREFETCHES));
  a_pf_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire && r_pf |-> m_axi_rlast_i);

  // Report a prefetch error with its line and the prefetch flag
  a_pf_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!berr_pf_o || (berr_valid_o && !berr_write_o && berr_addr_o == r_report_addr))
      && (!berr_valid_o || berr_write_o || berr_pf_o == r_report_pf));
  // The load unit keeps one entry per slot, so a burst counts until its last
  // transfer is released to it, not only until its slot is read out.
  a_reads_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reads_out <= 5'(SLOTS) && bursts_held <= 5'(SLOTS));

  // Check release order and last
  a_release_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_fire |-> rel_seq != ar_seq && entry_done[rel_seq]);
  a_release_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_fire |-> axi_rd_last_o == (release_beat == entry_len[rel_seq]));

  // Release no beat that has not arrived, and keep none once idle
  a_beats_once :
  assert property (@(posedge clk_i)
    !rst_ni || (beats_out <= beats_in && (!axi_idle_o || beats_out == beats_in)));
  a_pf_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_idle_o |-> !pf_hold && !pf_buffered && pf_owed == '0);

  // Check write bursts and responses
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> w_len_count != 0 && m_axi_wlast_o == (w_beat == w_len_queue[w_len_head]));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire |-> aw_out != 0 && w_done_out != 0);
  a_b_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_b_done_o == b_fire);
  a_writes_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    writes_held <= 4'(WRITES) && aw_out <= 4'(WRITES));

  // Check that an error report waits only with its ready low
  a_r_report_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_reports_due != 0 && !(berr_valid_o && !berr_write_o) |-> !m_axi_rready_o);
  a_b_report_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_reports_due != 0 && !(berr_valid_o && berr_write_o) |-> !m_axi_bready_o);
  a_reports_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_reports_due <= 1 && b_reports_due <= 1
      && !(berr_valid_o && !berr_write_o && r_reports_due == 0)
      && !(berr_valid_o && berr_write_o && b_reports_due == 0));
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_idle_o |-> bursts_held == 0 && writes_held == 0 && r_reports_due == 0
      && b_reports_due == 0 && ar_held == 0 && aw_held == 0 && w_held == 0);

  // Check that reset holds every valid and ready low
  a_reset_quiet :
  assert property (@(posedge clk_i)
    !rst_ni |-> !(m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_rready_o
      || m_axi_bready_o || axi_ar_ready_o || axi_aw_ready_o || axi_w_ready_o
      || axi_rd_valid_o || axi_b_done_o || berr_valid_o || axi_pf_ready_o || berr_pf_o));

endmodule

bind kdy_axi kdy_axi_sva u_kdy_axi_sva (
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
    .pf_issue_i     (pf_issue),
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
