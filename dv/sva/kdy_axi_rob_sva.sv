// Reorder buffer checker

module kdy_axi_rob_sva #(
    parameter int Slots = 16,
    parameter int PfMax = 16
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       ar_valid_i,
    input logic                       ar_ready_i,
    input logic [                3:0] ar_id_i,
    input logic [                1:0] ar_len_i,
    input logic                       ar_open_i,
    input logic                       pf_issue_i,
    input logic                       pf_room_i,
    input logic                       pf_pop_i,
    input logic                       err_pf_i,
    input logic [                3:0] m_axi_rid_i,
    input logic                       m_axi_rlast_i,
    input logic                       m_axi_rvalid_i,
    input logic                       m_axi_rready_i,
    input logic                       axi_rd_valid_i,
    input logic                       axi_rd_last_i,
    input logic                       ldu_rd_ready_i,
    input logic                       rob_idle_i,
    input logic [  $clog2(Slots)-1:0] alloc_ptr_i,
    input logic [  $clog2(Slots)-1:0] release_ptr_i,
    input logic [  $clog2(Slots)-1:0] free_ptr_i,
    input logic [  $clog2(Slots)-1:0] order_i       [Slots],
    input logic [    $clog2(Slots):0] slot_count_i,
    input logic [          Slots-1:0] slot_busy_i,
    input logic [$clog2(PfMax+1)-1:0] pf_count_i,
    input logic [                1:0] release_beat_i,
    input logic [  $clog2(Slots)-1:0] release_slot_i,
    input logic [          Slots-1:0] slot_done_i,
    input logic [                1:0] slot_beat_i   [Slots],
    input logic [                1:0] slot_len_i    [Slots],
    input logic                       ram_wr_en_i,
    input logic                       ram_rd_en_i,
    input logic [  $clog2(Slots)+1:0] ram_wr_addr_i,
    input logic [  $clog2(Slots)+1:0] ram_rd_addr_i,
    input logic                       land_valid_i,
    input logic                       land_last_i,
    input logic [                1:0] out_count_i,
    input logic                       out_rd_ptr_i,
    input logic                       out_wr_ptr_i,
    input logic [                1:0] out_last_i
);

  localparam int SlotW = $clog2(Slots);
  localparam int CountW = SlotW + 1;
  localparam int PfW = $clog2(PfMax + 1);
  localparam int MaxHeld = Slots * 4;
  localparam int PfSlot = Slots - 1;

  logic             ar_fire;
  logic             r_fire;
  logic             rd_fire;
  logic [SlotW-1:0] ar_slot;
  logic [SlotW-1:0] r_slot;
  logic             r_in_range;
  logic             ar_in_range;
  logic             r_pf;
  logic             r_demand;

  // Sort beats by what the subordinate owes: while a prefetch is owed, an
  // ID 15 beat is a prefetch beat
  logic [  PfW-1:0] pf_owed;

  assign ar_fire     = ar_valid_i && ar_ready_i;
  assign r_fire      = m_axi_rvalid_i && m_axi_rready_i;
  assign rd_fire     = axi_rd_valid_i && ldu_rd_ready_i;
  assign ar_slot     = ar_id_i[SlotW-1:0];
  assign r_slot      = m_axi_rid_i[SlotW-1:0];
  assign r_in_range  = 32'(m_axi_rid_i) < Slots;
  assign ar_in_range = 32'(ar_id_i) < Slots;
  assign r_pf        = 32'(m_axi_rid_i) == PfSlot && pf_owed != '0;
  assign r_demand    = r_fire && !r_pf;

  // Track the bursts and prefetches the subordinate owes
  logic [Slots-1:0] slot_out;
  logic [      1:0] slot_len [Slots];
  logic [      1:0] slot_rcv [Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_out <= '0;
      pf_owed  <= '0;
      for (int i = 0; i < Slots; i++) begin
        slot_len[i] <= '0;
        slot_rcv[i] <= '0;
      end
    end else begin
      if (r_demand) begin
        slot_rcv[r_slot] <= slot_rcv[r_slot] + 1'b1;
        if (m_axi_rlast_i) slot_out[r_slot] <= 1'b0;
      end
      if (ar_fire) begin
        slot_out[ar_slot] <= 1'b1;
        slot_len[ar_slot] <= ar_len_i;
        slot_rcv[ar_slot] <= '0;
      end
      pf_owed <= pf_owed + PfW'(pf_issue_i) - PfW'(r_fire && r_pf);
    end
  end

  // Keep the allocation order of the bursts, and the open prediction
  logic [SlotW-1:0] alloc_order[Slots];
  logic [SlotW-1:0] slot_pos   [Slots];
  logic [SlotW-1:0] order_tail;
  logic [SlotW-1:0] order_head;
  logic             open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_tail <= '0;
      order_head <= '0;
      open_q     <= 1'b0;
      for (int i = 0; i < Slots; i++) begin
        alloc_order[i] <= '0;
        slot_pos[i]    <= '0;
      end
    end else begin
      if (ar_fire) begin
        alloc_order[order_tail] <= ar_slot;
        slot_pos[ar_slot] <= order_tail;
        order_tail <= order_tail + 1'b1;
      end
      if (ram_rd_en_i && release_beat_i == slot_len[alloc_order[order_head]]) begin
        order_head <= order_head + 1'b1;
      end
      open_q <= ar_open_i;
    end
  end

  // Count the demand beats held between R and the load unit. A difference
  // stands in for two running totals, because the proof needs bounded state.
  logic [7:0] held;
  logic       released_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held           <= '0;
      released_early <= 1'b0;
    end else begin
      held <= held + 8'(r_demand) - 8'(rd_fire);
      if (rd_fire && !r_demand && held == 8'd0) released_early <= 1'b1;
    end
  end

  // Count the beats each slot holds in the RAM
  logic [2:0] slot_held[Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) slot_held[i] <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        slot_held[i] <= slot_held[i] + 3'(ram_wr_en_i && r_slot == SlotW'(i)) -
            3'(ram_rd_en_i && release_slot_i == SlotW'(i));
      end
    end
  end

  // Count the transfers of the burst at the head that the load unit took
  logic [1:0] taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken <= '0;
    else if (rd_fire) taken <= axi_rd_last_i ? 2'd0 : taken + 2'd1;
  end

  // Relate the shadow counts to the slot table, the delivery order and the
  // release pipeline
  logic [ Slots-1:0] slot_used;
  logic [ Slots-1:0] slot_ok;
  logic [ Slots-1:0] order_ok;
  logic [ Slots-1:0] pos_open;
  logic [ Slots-1:0] pos_unread;
  logic [CountW-1:0] open_count;
  logic [       7:0] stored;
  logic [       1:0] lasts_out;
  logic [       1:0] trailing;
  logic              pipe_last;
  logic              room;
  logic              lowest_ok;

  always_comb begin
    open_count = '0;
    for (int i = 0; i < Slots; i++) open_count = open_count + CountW'(slot_busy_i[i]);

    // Each busy slot sits in the order from the free pointer at the place
    // where it was queued, and the slots not yet read out follow the release
    // pointer in allocation order
    for (int p = 0; p < Slots; p++) begin
      logic [SlotW-1:0] free_age;
      logic [SlotW-1:0] release_age;
      free_age = SlotW'(p) - free_ptr_i;
      release_age = SlotW'(p) - release_ptr_i;
      pos_open[p] = open_count == CountW'(Slots) || {1'b0, free_age} < open_count;
      pos_unread[p] = slot_count_i == CountW'(Slots) || {1'b0, release_age} < slot_count_i;
      order_ok[p] = (!pos_open[p] ||
                     (slot_busy_i[order_i[p]] && slot_pos[order_i[p]] == SlotW'(p))) &&
          (!pos_unread[p] || (pos_open[p] && order_i[p] == alloc_order[p]));
    end
    for (int i = 0; i < Slots; i++) begin
      slot_used[i] = slot_busy_i[i] && pos_unread[slot_pos[i]];
      if (slot_busy_i[i] && (order_i[slot_pos[i]] != SlotW'(i) || !pos_open[slot_pos[i]])) begin
        order_ok[i] = 1'b0;
      end
    end

    stored = 8'd0;
    for (int i = 0; i < Slots; i++) begin
      if (!slot_used[i]) begin
        slot_ok[i] = !slot_out[i] && slot_beat_i[i] == 2'd0 && !slot_done_i[i];
      end else if (slot_done_i[i]) begin
        slot_ok[i] = slot_busy_i[i] && !slot_out[i] && slot_beat_i[i] == 2'd0 &&
            slot_len[i] == slot_len_i[i];
      end else begin
        slot_ok[i] = slot_busy_i[i] && slot_out[i] && slot_rcv[i] == slot_beat_i[i] &&
            slot_len[i] == slot_len_i[i] && slot_rcv[i] <= slot_len[i];
      end
      slot_ok[i] = slot_ok[i] && slot_held[i] ==
          (!slot_used[i] ? 3'd0 :
           (slot_done_i[i] ? 3'(slot_len_i[i]) + 3'd1 : 3'(slot_beat_i[i])) -
           (SlotW'(i) == release_slot_i ? 3'(release_beat_i) : 3'd0));
      stored = stored + 8'(slot_held[i]);
    end
    stored = stored + 8'(land_valid_i) + 8'(out_count_i);

    lasts_out = 2'd0;
    if (out_count_i != 2'd0 && out_last_i[out_rd_ptr_i]) lasts_out = lasts_out + 2'd1;
    if (out_count_i == 2'd2 && out_last_i[!out_rd_ptr_i]) lasts_out = lasts_out + 2'd1;

    trailing = 2'd0;
    if (out_count_i != 2'd0) trailing = out_last_i[out_rd_ptr_i] ? 2'd0 : trailing + 2'd1;
    if (out_count_i == 2'd2) trailing = out_last_i[!out_rd_ptr_i] ? 2'd0 : trailing + 2'd1;
    if (land_valid_i) trailing = land_last_i ? 2'd0 : trailing + 2'd1;
    pipe_last = land_last_i || lasts_out != 2'd0;

    // A burst finds a slot below the prefetch slot, or that slot while no
    // prefetch is owed; it takes the lowest one
    room = !(&slot_busy_i[Slots-2:0]) || (!slot_busy_i[PfSlot] && pf_owed == '0);
    lowest_ok = 1'b1;
    for (int i = 0; i < Slots - 1; i++) begin
      if (!slot_busy_i[i] && SlotW'(i) < ar_slot) lowest_ok = 1'b0;
    end
  end

  // Check the invariants that carry the proof through induction. The bounded
  // check leaves them out, because it needs none and with them it runs past
  // its time limit.
`ifndef KDY_ROB_BOUNDED
  a_pointers :
  assert property (@(posedge clk_i) !rst_ni ||
      (alloc_ptr_i == release_ptr_i + slot_count_i[SlotW-1:0] &&
       alloc_ptr_i == free_ptr_i + open_count[SlotW-1:0] &&
       alloc_ptr_i == order_tail && release_ptr_i == order_head &&
       slot_count_i <= CountW'(Slots) &&
       open_count == slot_count_i + CountW'(land_last_i) + CountW'(lasts_out)))
  else $error("slot pointers disagree with the slot counts");

  a_order :
  assert property (@(posedge clk_i) !rst_ni || &order_ok)
  else $error("delivery order disagrees with the busy slots or the allocation order");

  a_slots :
  assert property (@(posedge clk_i) !rst_ni || &slot_ok)
  else $error("slot state disagrees with the bursts owed and held");

  a_head :
  assert property (@(posedge clk_i) !rst_ni || release_beat_i == 2'd0 ||
      (slot_count_i != '0 && slot_done_i[release_slot_i] &&
       release_beat_i <= slot_len_i[release_slot_i]))
  else $error("release beat outside a complete head slot");

  a_pipe :
  assert property (@(posedge clk_i) !rst_ni ||
      (out_count_i <= 2'd2 && 3'(out_count_i) + 3'(land_valid_i) <= 3'd2 &&
       (!land_last_i || land_valid_i) &&
       out_wr_ptr_i == (out_rd_ptr_i ^ (out_count_i == 2'd1)) &&
       3'(release_beat_i) == 3'(trailing) + (pipe_last ? 3'd0 : 3'(taken))))
  else $error("release pipeline disagrees with the release beat");

  a_held :
  assert property (@(posedge clk_i) !rst_ni || held == stored)
  else $error("beats held disagree with the RAM and the release pipeline");
`endif

  // Release no beat that has not arrived, and keep none once idle
  a_beats_once :
  assert property (@(posedge clk_i) !rst_ni ||
      (!released_early && held <= 8'(MaxHeld) && (!rob_idle_i || held == 8'd0)))
  else $error("beat released before it arrived, or held while idle");

  // Never read and write one RAM row in the same cycle
  a_ram_rows :
  assert property (@(posedge clk_i) !rst_ni || !(ram_wr_en_i && ram_rd_en_i &&
      ram_wr_addr_i == ram_rd_addr_i))
  else $error("RAM row %0d read and written in one cycle", ram_rd_addr_i);

  // Release slots in allocation order
  a_release_order :
  assert property (@(posedge clk_i) !rst_ni || !ram_rd_en_i ||
      release_slot_i == alloc_order[order_head])
  else $error("slot %0d released out of allocation order", release_slot_i);

  // Allocate a free slot, the lowest one, and the prefetch slot only while
  // every other is busy and no prefetch is owed
  a_open :
  assert property (@(posedge clk_i) !rst_ni || !open_q || room)
  else $error("AR buffer opened without a slot for a burst");

  a_alloc :
  assert property (@(posedge clk_i) !rst_ni || !ar_fire ||
      (ar_in_range && !slot_busy_i[ar_slot] && lowest_ok &&
       (32'(ar_slot) != PfSlot || (&slot_busy_i[Slots-2:0] && pf_owed == '0 && !pf_issue_i))))
  else $error("burst given slot %0d, which is busy or not the lowest free", ar_id_i);

  // Keep prefetches off the reorder buffer: their beats never reach the RAM,
  // and no burst holds the prefetch slot while one is owed
  a_pf_beat :
  assert property (@(posedge clk_i) !rst_ni || !r_fire ||
      (ram_wr_en_i == r_demand && pf_pop_i == r_pf && err_pf_i == r_pf))
  else $error("prefetch beat written to the reorder buffer, or a burst beat dropped");

  a_pf_slot :
  assert property (@(posedge clk_i) !rst_ni ||
      (pf_count_i == pf_owed && 32'(pf_owed) <= PfMax &&
       !(slot_busy_i[PfSlot] && pf_owed != '0) && !(slot_out[PfSlot] && pf_owed != '0) &&
       (!rob_idle_i || (pf_owed == '0 && slot_busy_i == '0))))
  else $error("prefetch slot holds a burst while a prefetch is owed");

  a_pf_room :
  assert property (@(posedge clk_i) !rst_ni || !pf_room_i ||
      (32'(pf_owed) < PfMax && !slot_busy_i[PfSlot]))
  else $error("prefetch room reported beyond the limit or with the slot busy");

`ifdef FORMAL
  // Start the proof in reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // Take a burst only where the registered ready allows, as the AR buffer does
  m_ar_room :
  assume property (@(posedge clk_i) !rst_ni || !ar_ready_i || open_q);

  // Issue a prefetch only with room and without a burst offered
  m_pf_issue :
  assume property (@(posedge clk_i) !rst_ni || !pf_issue_i || (pf_room_i && !ar_valid_i));

  // Return only owed beats, with RLAST on the last one
  m_r_owed :
  assume property (@(posedge clk_i) !rst_ni || !r_fire || r_pf || (r_in_range && slot_out[r_slot]));

  m_r_last :
  assume property (@(posedge clk_i) !rst_ni || !r_fire ||
      m_axi_rlast_i == (r_pf || slot_rcv[r_slot] == slot_len[r_slot]));
`else
  // Check that the AR buffer takes a burst only where its registered ready allows
  a_ar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ready_i |-> open_q)
  else $error("AR buffer ready without a slot");

  // Check that a prefetch issues only with room and without a burst offered
  a_pf_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_issue_i |-> pf_room_i && !ar_valid_i)
  else $error("prefetch issued without room or beside a burst");

  // Check that the subordinate returns only owed beats, with RLAST on the last one
  a_r_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> r_pf || (r_in_range && slot_out[r_slot]))
  else $error("R beat for ID %0d, which owes none", m_axi_rid_i);

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> m_axi_rlast_i == (r_pf || slot_rcv[r_slot] == slot_len[r_slot]))
  else $error("RLAST on the wrong beat of ID %0d", m_axi_rid_i);
`endif

endmodule

bind kdy_axi_rob kdy_axi_rob_sva #(
    .Slots(SLOTS),
    .PfMax(PF_MAX)
) u_kdy_axi_rob_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ar_valid_i    (ldu_ar_valid_i),
    .ar_ready_i    (ar_ready_i),
    .ar_id_i       (rob_ar_id_o),
    .ar_len_i      (ldu_ar_len_i),
    .ar_open_i     (rob_ar_open_o),
    .pf_issue_i    (pf_issue_i),
    .pf_room_i     (rob_pf_room_o),
    .pf_pop_i      (rob_pf_pop_o),
    .err_pf_i      (rob_err_pf_o),
    .m_axi_rid_i   (m_axi_rid_i),
    .m_axi_rlast_i (m_axi_rlast_i),
    .m_axi_rvalid_i(m_axi_rvalid_i),
    .m_axi_rready_i(m_axi_rready_i),
    .axi_rd_valid_i(axi_rd_valid_o),
    .axi_rd_last_i (axi_rd_last_o),
    .ldu_rd_ready_i(ldu_rd_ready_i),
    .rob_idle_i    (rob_idle_o),
    .alloc_ptr_i   (alloc_ptr_q),
    .release_ptr_i (release_ptr_q),
    .free_ptr_i    (free_ptr_q),
    .order_i       (order_q),
    .slot_count_i  (slot_count_q),
    .slot_busy_i   (slot_busy_q),
    .pf_count_i    (pf_count_q),
    .release_beat_i(release_beat_q),
    .release_slot_i(release_slot),
    .slot_done_i   (slot_done_q),
    .slot_beat_i   (slot_beat_q),
    .slot_len_i    (slot_len_q),
    .ram_wr_en_i   (ram_wr_en),
    .ram_rd_en_i   (ram_rd_en),
    .ram_wr_addr_i (ram_wr_addr),
    .ram_rd_addr_i (ram_rd_addr),
    .land_valid_i  (land_valid_q),
    .land_last_i   (land_last_q),
    .out_count_i   (out_count_q),
    .out_rd_ptr_i  (out_rd_ptr_q),
    .out_wr_ptr_i  (out_wr_ptr_q),
    .out_last_i    (out_last_q)
);
