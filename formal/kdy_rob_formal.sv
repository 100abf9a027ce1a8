// Reorder buffer beat proof

module kdy_rob_formal (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         active_i,
    input logic         ldu_ar_valid_i,
    input logic [ 39:0] ldu_ar_addr_i,
    input logic [  2:0] ldu_ar_size_i,
    input logic [  1:0] ldu_ar_len_i,
    input logic [  2:0] ldu_ar_prot_i,
    input logic         ldu_rd_ready_i,
    input logic         m_axi_arready_i,
    input logic [  3:0] m_axi_rid_i,
    input logic [127:0] m_axi_rdata_i,
    input logic [  1:0] m_axi_rresp_i,
    input logic         m_axi_rlast_i,
    input logic         m_axi_rvalid_i,
    input logic         m_axi_rready_i
);

  localparam int SLOTS = 16;
  localparam int MAX_HELD = 64;

  logic         axi_ar_ready;
  logic         axi_rd_valid;
  logic [127:0] axi_rd_data;
  logic         axi_rd_last;
  logic [  3:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         rob_err_valid;
  logic [ 39:0] rob_err_addr;
  logic         rob_idle;

  kdy_axi_rob u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_i),
      .ldu_ar_valid_i (ldu_ar_valid_i),
      .axi_ar_ready_o (axi_ar_ready),
      .ldu_ar_addr_i  (ldu_ar_addr_i),
      .ldu_ar_size_i  (ldu_ar_size_i),
      .ldu_ar_len_i   (ldu_ar_len_i),
      .ldu_ar_prot_i  (ldu_ar_prot_i),
      .axi_rd_valid_o (axi_rd_valid),
      .axi_rd_data_o  (axi_rd_data),
      .axi_rd_last_o  (axi_rd_last),
      .ldu_rd_ready_i (ldu_rd_ready_i),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_i (m_axi_rready_i),
      .rob_err_valid_o(rob_err_valid),
      .rob_err_addr_o (rob_err_addr),
      .rob_idle_o     (rob_idle)
  );

  logic ar_fire;
  logic r_fire;
  logic rd_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && m_axi_rready_i;
  assign rd_fire = axi_rd_valid && ldu_rd_ready_i;

  // Track the bursts the subordinate owes
  logic [SLOTS-1:0] slot_out;
  logic [      1:0] slot_len  [SLOTS];
  logic [      1:0] slot_rcv  [SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_out <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_len[i] <= '0;
        slot_rcv[i] <= '0;
      end
    end else begin
      if (r_fire) begin
        slot_rcv[m_axi_rid_i] <= slot_rcv[m_axi_rid_i] + 1'b1;
        if (m_axi_rlast_i) slot_out[m_axi_rid_i] <= 1'b0;
      end
      if (ar_fire) begin
        slot_out[m_axi_arid] <= 1'b1;
        slot_len[m_axi_arid] <= m_axi_arlen[1:0];
        slot_rcv[m_axi_arid] <= '0;
      end
    end
  end

  // Count the beats held between R and the load unit. A difference replaces
  // the two 32-bit totals of the simulation checker to keep the state small.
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

  // Look inside the buffer
  logic [ 3:0] release_ptr;
  logic [ 4:0] slot_count;
  logic [ 4:0] open_count;
  logic [ 1:0] release_beat;
  logic [ 1:0] out_count;
  logic        out_rd_ptr;
  logic        land_valid;
  logic        land_last;
  logic [15:0] slot_done;
  logic        ar_pending;
  logic [ 3:0] ar_id;

  assign release_ptr  = u_rob.release_ptr_q;
  assign slot_count   = u_rob.slot_count_q;
  assign open_count   = u_rob.open_count_q;
  assign release_beat = u_rob.release_beat_q;
  assign out_count    = u_rob.out_count_q;
  assign out_rd_ptr   = u_rob.out_rd_ptr_q;
  assign land_valid   = u_rob.land_valid_q;
  assign land_last    = u_rob.land_last_q;
  assign slot_done    = u_rob.slot_done_q;
  assign ar_pending   = u_rob.ar_valid_q;
  assign ar_id        = u_rob.ar_id_q;

  // Count the beats each slot holds in the RAM
  logic [2:0] slot_held[SLOTS];
  logic       ram_read;

  assign ram_read = u_rob.ram_rd_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SLOTS; i++) slot_held[i] <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_held[i] <= slot_held[i] + 3'(r_fire && m_axi_rid_i == 4'(i)) -
                        3'(ram_read && release_ptr == 4'(i));
      end
    end
  end

  logic [SLOTS-1:0] slot_used;
  logic [SLOTS-1:0] slot_ok;
  logic [      7:0] stored;
  logic [      1:0] lasts_out;
  logic [      1:0] trailing;
  logic             pipe_last;
  logic [      1:0] taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken <= '0;
    else if (rd_fire) taken <= axi_rd_last ? 2'd0 : taken + 2'd1;
  end

  always_comb begin
    stored = 8'd0;
    for (int i = 0; i < SLOTS; i++) begin
      logic [3:0] age;
      age = 4'(i) - release_ptr;
      slot_used[i] = slot_count == 5'd16 || {1'b0, age} < slot_count;
      if (!slot_used[i]) begin
        slot_ok[i] = !slot_out[i] && u_rob.slot_beat_q[i] == 2'd0 && !slot_done[i];
      end else if (ar_pending && ar_id == 4'(i)) begin
        slot_ok[i] = !slot_out[i] && u_rob.slot_beat_q[i] == 2'd0 && !slot_done[i] &&
                     u_rob.ar_len_q == u_rob.slot_len_q[i];
      end else if (slot_done[i]) begin
        slot_ok[i] = !slot_out[i] && u_rob.slot_beat_q[i] == 2'd0;
      end else begin
        slot_ok[i] = slot_out[i] && slot_rcv[i] == u_rob.slot_beat_q[i] &&
                     slot_len[i] == u_rob.slot_len_q[i] && slot_rcv[i] <= slot_len[i];
      end
      slot_ok[i] = slot_ok[i] && 3'(slot_held[i]) ==
          (!slot_used[i] ? 3'd0 :
           (slot_done[i] ? 3'(u_rob.slot_len_q[i]) + 3'd1 : 3'(u_rob.slot_beat_q[i])) -
           (4'(i) == release_ptr ? 3'(release_beat) : 3'd0));
      stored = stored + 8'(slot_held[i]);
    end
    stored = stored + 8'(land_valid) + 8'(out_count);

    lasts_out = 2'd0;
    if (out_count != 2'd0 && u_rob.out_last_q[out_rd_ptr]) lasts_out = lasts_out + 2'd1;
    if (out_count == 2'd2 && u_rob.out_last_q[!out_rd_ptr]) lasts_out = lasts_out + 2'd1;

    trailing = 2'd0;
    if (out_count != 2'd0) trailing = u_rob.out_last_q[out_rd_ptr] ? 2'd0 : trailing + 2'd1;
    if (out_count == 2'd2) trailing = u_rob.out_last_q[!out_rd_ptr] ? 2'd0 : trailing + 2'd1;
    if (land_valid) trailing = land_last ? 2'd0 : trailing + 2'd1;
    pipe_last = land_last || lasts_out != 2'd0;
  end

  // Strengthen the induction with the buffer bookkeeping
  a_pointers :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_rob.alloc_ptr_q == release_ptr + slot_count[3:0] && slot_count <= 5'd16 &&
       open_count <= 5'd16 && open_count == slot_count + 5'(land_last) + 5'(lasts_out)));

  a_ar_youngest :
  assert property (@(posedge clk_i) !rst_ni || !ar_pending ||
      (slot_count != 5'd0 && ar_id == u_rob.alloc_ptr_q - 4'd1));

  a_slots :
  assert property (@(posedge clk_i) !rst_ni || &slot_ok);

  a_head :
  assert property (@(posedge clk_i) !rst_ni || release_beat == 2'd0 ||
      (slot_count != 5'd0 && slot_done[release_ptr] &&
       release_beat <= u_rob.slot_len_q[release_ptr]));

  a_pipe :
  assert property (@(posedge clk_i) !rst_ni ||
      (out_count <= 2'd2 && 3'(out_count) + 3'(land_valid) <= 3'd2 &&
       (!land_last || land_valid) &&
       u_rob.out_wr_ptr_q == (out_rd_ptr ^ (out_count == 2'd1)) &&
       3'(release_beat) == 3'(trailing) + (pipe_last ? 3'd0 : 3'(taken))));

  a_held :
  assert property (@(posedge clk_i) !rst_ni || held == stored);

  // Start the proof in reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  // Return only owed beats, with RLAST on the last one
  m_r_owed :
  assume property (@(posedge clk_i) !rst_ni || !r_fire || slot_out[m_axi_rid_i]);

  m_r_last :
  assume property (@(posedge clk_i) !rst_ni || !r_fire ||
      m_axi_rlast_i == (slot_rcv[m_axi_rid_i] == slot_len[m_axi_rid_i]));

  // Release no beat that has not arrived, and keep none once idle
  a_beats_once :
  assert property (@(posedge clk_i) !rst_ni ||
      (!released_early && held <= 8'(MAX_HELD) && (!rob_idle || held == 8'd0)));

endmodule
