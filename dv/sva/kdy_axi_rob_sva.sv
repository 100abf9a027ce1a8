// Reorder buffer checker

module kdy_axi_rob_sva #(
    parameter int Slots = 16
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     ar_valid_i,
    input logic                     ar_ready_i,
    input logic [              3:0] ar_id_i,
    input logic [              1:0] ar_len_i,
    input logic [              3:0] m_axi_rid_i,
    input logic                     m_axi_rlast_i,
    input logic                     m_axi_rvalid_i,
    input logic                     m_axi_rready_i,
    input logic                     axi_rd_valid_i,
    input logic                     axi_rd_last_i,
    input logic                     ldu_rd_ready_i,
    input logic                     rob_idle_i,
    input logic [$clog2(Slots)-1:0] alloc_ptr_i,
    input logic [$clog2(Slots)-1:0] release_ptr_i,
    input logic [  $clog2(Slots):0] slot_count_i,
    input logic [  $clog2(Slots):0] open_count_i,
    input logic [              1:0] release_beat_i,
    input logic [        Slots-1:0] slot_done_i,
    input logic [              1:0] slot_beat_i   [Slots],
    input logic [              1:0] slot_len_i    [Slots],
    input logic                     ram_rd_en_i,
    input logic                     land_valid_i,
    input logic                     land_last_i,
    input logic [              1:0] out_count_i,
    input logic                     out_rd_ptr_i,
    input logic                     out_wr_ptr_i,
    input logic [              1:0] out_last_i
);

  localparam int SlotW = $clog2(Slots);
  localparam int CountW = SlotW + 1;
  localparam int MaxHeld = Slots * 4;

  logic             ar_fire;
  logic             r_fire;
  logic             rd_fire;
  logic [SlotW-1:0] ar_slot;
  logic [SlotW-1:0] r_slot;
  logic             r_in_range;

  assign ar_fire    = ar_valid_i && ar_ready_i;
  assign r_fire     = m_axi_rvalid_i && m_axi_rready_i;
  assign rd_fire    = axi_rd_valid_i && ldu_rd_ready_i;
  assign ar_slot    = ar_id_i[SlotW-1:0];
  assign r_slot     = m_axi_rid_i[SlotW-1:0];
  assign r_in_range = 32'(m_axi_rid_i) < Slots;

  // Track the bursts the subordinate owes
  logic [Slots-1:0] slot_out;
  logic [      1:0] slot_len [Slots];
  logic [      1:0] slot_rcv [Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_out <= '0;
      for (int i = 0; i < Slots; i++) begin
        slot_len[i] <= '0;
        slot_rcv[i] <= '0;
      end
    end else begin
      if (r_fire) begin
        slot_rcv[r_slot] <= slot_rcv[r_slot] + 1'b1;
        if (m_axi_rlast_i) slot_out[r_slot] <= 1'b0;
      end
      if (ar_fire) begin
        slot_out[ar_slot] <= 1'b1;
        slot_len[ar_slot] <= ar_len_i;
        slot_rcv[ar_slot] <= '0;
      end
    end
  end

  // Count the beats held between R and the load unit. A difference stands in
  // for two running totals, because the proof needs bounded state.
  logic [7:0] held;
  logic       released_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held           <= '0;
      released_early <= 1'b0;
    end else begin
      held <= held + 8'(r_fire) - 8'(rd_fire);
      if (rd_fire && !r_fire && held == 8'd0) released_early <= 1'b1;
    end
  end

  // Count the beats each slot holds in the RAM
  logic [2:0] slot_held[Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) slot_held[i] <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        slot_held[i] <= slot_held[i] + 3'(r_fire && r_slot == SlotW'(i)) -
            3'(ram_rd_en_i && release_ptr_i == SlotW'(i));
      end
    end
  end

  // Count the transfers of the burst at the head that the load unit took
  logic [1:0] taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken <= '0;
    else if (rd_fire) taken <= axi_rd_last_i ? 2'd0 : taken + 2'd1;
  end

  // Relate the shadow counts to the slot table and the release pipeline
  logic [Slots-1:0] slot_used;
  logic [Slots-1:0] slot_ok;
  logic [      7:0] stored;
  logic [      1:0] lasts_out;
  logic [      1:0] trailing;
  logic             pipe_last;

  always_comb begin
    stored = 8'd0;
    for (int i = 0; i < Slots; i++) begin
      logic [SlotW-1:0] age;
      age = SlotW'(i) - release_ptr_i;
      slot_used[i] = slot_count_i == CountW'(Slots) || {1'b0, age} < slot_count_i;
      if (!slot_used[i]) begin
        slot_ok[i] = !slot_out[i] && slot_beat_i[i] == 2'd0 && !slot_done_i[i];
      end else if (slot_done_i[i]) begin
        slot_ok[i] = !slot_out[i] && slot_beat_i[i] == 2'd0;
      end else begin
        slot_ok[i] = slot_out[i] && slot_rcv[i] == slot_beat_i[i] &&
            slot_len[i] == slot_len_i[i] && slot_rcv[i] <= slot_len[i];
      end
      slot_ok[i] = slot_ok[i] && slot_held[i] ==
          (!slot_used[i] ? 3'd0 :
           (slot_done_i[i] ? 3'(slot_len_i[i]) + 3'd1 : 3'(slot_beat_i[i])) -
           (SlotW'(i) == release_ptr_i ? 3'(release_beat_i) : 3'd0));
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
  end

  // Check the bookkeeping that carries the beat count through induction
  a_pointers :
  assert property (@(posedge clk_i) !rst_ni ||
      (alloc_ptr_i == release_ptr_i + slot_count_i[SlotW-1:0] &&
       slot_count_i <= CountW'(Slots) && open_count_i <= CountW'(Slots) &&
       open_count_i == slot_count_i + CountW'(land_last_i) + CountW'(lasts_out)))
  else $error("slot pointers disagree with the slot counts");

  a_slots :
  assert property (@(posedge clk_i) !rst_ni || &slot_ok)
  else $error("slot state disagrees with the bursts owed and held");

  a_head :
  assert property (@(posedge clk_i) !rst_ni || release_beat_i == 2'd0 ||
      (slot_count_i != '0 && slot_done_i[release_ptr_i] &&
       release_beat_i <= slot_len_i[release_ptr_i]))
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

  // Release no beat that has not arrived, and keep none once idle
  a_beats_once :
  assert property (@(posedge clk_i) !rst_ni ||
      (!released_early && held <= 8'(MaxHeld) && (!rob_idle_i || held == 8'd0)))
  else $error("beat released before it arrived, or held while idle");

`ifdef FORMAL
  // Start the proof in reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // Take a burst only while a slot is free, as the AR buffer's ready does
  m_ar_room :
  assume property (@(posedge clk_i) !rst_ni || !ar_ready_i || open_count_i != CountW'(Slots));

  // Return only owed beats, with RLAST on the last one
  m_r_owed :
  assume property (@(posedge clk_i) !rst_ni || !r_fire || (r_in_range && slot_out[r_slot]));

  m_r_last :
  assume property (@(posedge clk_i) !rst_ni || !r_fire ||
      m_axi_rlast_i == (slot_rcv[r_slot] == slot_len[r_slot]));
`else
  // Check that the AR buffer takes a burst only while a slot is free
  a_ar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_ready_i |-> open_count_i != CountW'(Slots))
  else $error("AR buffer ready with every slot open");

  // Check that the subordinate returns only owed beats, with RLAST on the last one
  a_r_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> r_in_range && slot_out[r_slot])
  else $error("R beat for ID %0d, which owes none", m_axi_rid_i);

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> m_axi_rlast_i == (slot_rcv[r_slot] == slot_len[r_slot]))
  else $error("RLAST on the wrong beat of ID %0d", m_axi_rid_i);
`endif

endmodule

bind kdy_axi_rob kdy_axi_rob_sva #(
    .Slots(SLOTS)
) u_kdy_axi_rob_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ar_valid_i    (ldu_ar_valid_i),
    .ar_ready_i    (ar_ready_i),
    .ar_id_i       (rob_ar_id_o),
    .ar_len_i      (ldu_ar_len_i),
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
    .slot_count_i  (slot_count_q),
    .open_count_i  (open_count_q),
    .release_beat_i(release_beat_q),
    .slot_done_i   (slot_done_q),
    .slot_beat_i   (slot_beat_q),
    .slot_len_i    (slot_len_q),
    .ram_rd_en_i   (ram_rd_en),
    .land_valid_i  (land_valid_q),
    .land_last_i   (land_last_q),
    .out_count_i   (out_count_q),
    .out_rd_ptr_i  (out_rd_ptr_q),
    .out_wr_ptr_i  (out_wr_ptr_q),
    .out_last_i    (out_last_q)
);
