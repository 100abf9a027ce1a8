// Integer pipe operand fetch

module kdy_alu_fetch #(
    parameter DEPTH  = 3,
    parameter PTR_W  = 2,
    parameter CNT_W  = 2,
    parameter IDX_W  = 4,
    parameter EG_W   = 6,
    parameter ID_W   = 4,
    parameter DATA_W = 128
) (
    clk_i,
    rst_ni,
    enq_valid_i,
    enq_slot_i,
    enq_base_i,
    enq_first_i,
    slot_valid_i,
    slot_need_i,
    slot_base_i,
    slot_first_i,
    slot_last_i,
    slot_id_i,
    chk_valid_o,
    chk_id_o,
    chk_eg_o,
    chk_ok_i,
    rd_req_o,
    rd_eg_o,
    rd_gnt_i,
    rd_data_i,
    head_valid_o,
    head_data_o,
    pop_i,
    prog_valid_o,
    prog_slot_o,
    prog_o
);

  input wire clk_i;
  input wire rst_ni;
  input wire enq_valid_i;
  input wire enq_slot_i;
  input wire [EG_W-1:0] enq_base_i;
  input wire [IDX_W-1:0] enq_first_i;
  input wire [1:0] slot_valid_i;
  input wire [1:0] slot_need_i;
  input wire [2*EG_W-1:0] slot_base_i;
  input wire [2*IDX_W-1:0] slot_first_i;
  input wire [2*IDX_W-1:0] slot_last_i;
  input wire [2*ID_W-1:0] slot_id_i;
  output wire chk_valid_o;
  output wire [ID_W-1:0] chk_id_o;
  output wire [EG_W-1:0] chk_eg_o;
  input wire chk_ok_i;
  output wire rd_req_o;
  output wire [EG_W-1:0] rd_eg_o;
  input wire rd_gnt_i;
  input wire [DATA_W-1:0] rd_data_i;
  output wire head_valid_o;
  output wire [DATA_W-1:0] head_data_o;
  input wire pop_i;
  output wire prog_valid_o;
  output wire prog_slot_o;
  output wire [IDX_W:0] prog_o;

  // Walk state
  reg               slot_q;
  reg  [ IDX_W-1:0] cnt_q;
  reg  [       1:0] done_q;
  reg  [  EG_W-1:0] eg_q;

  // Operand queue, head in entry 0
  reg  [DATA_W-1:0] mem                                           [0:DEPTH-1];
  reg  [ DEPTH-1:0] landed_q;
  reg  [ CNT_W-1:0] count_q;
  reg               arrive_q;
  reg  [ PTR_W-1:0] arrive_pos_q;

  wire [ IDX_W-1:0] first = slot_first_i[slot_q*IDX_W+:IDX_W];
  wire [ IDX_W-1:0] last = slot_last_i[slot_q*IDX_W+:IDX_W];
  wire [ IDX_W-1:0] idx = first + cnt_q;
  wire              live = slot_valid_i[slot_q] & ~done_q[slot_q];
  wire              need = slot_need_i[slot_q];
  wire              skip = live & ~need;
  wire              room = (count_q != DEPTH[CNT_W-1:0]);
  wire              grant = rd_req_o & rd_gnt_i;
  wire              at_last = (idx == last);
  wire              step = (grant & at_last) | skip;

  assign chk_valid_o = live & need;
  assign chk_id_o    = slot_id_i[slot_q*ID_W+:ID_W];
  assign chk_eg_o    = eg_q;
  assign rd_req_o    = chk_valid_o & chk_ok_i & room;
  assign rd_eg_o     = chk_eg_o;

  // Compute the start addresses of a filling slot and of the other slot
  wire              other = ~slot_q;
  wire              fill_same = enq_valid_i & (enq_slot_i == slot_q);
  wire              fill_other = enq_valid_i & (enq_slot_i == other);
  wire [ IDX_W-1:0] other_first = slot_first_i[other*IDX_W+:IDX_W];
  wire [  EG_W-1:0] other_base = slot_base_i[other*EG_W+:EG_W];
  wire [  EG_W-1:0] enq_eg = enq_base_i + {{(EG_W - IDX_W) {1'b0}}, enq_first_i};
  wire [  EG_W-1:0] other_eg = other_base + {{(EG_W - IDX_W) {1'b0}}, other_first};

  // Track the EG address a cycle ahead to keep the slot select and the adder
  // off the read request. The late step only picks between ready values.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_q <= {EG_W{1'b0}};
    end else if (step) begin
      eg_q <= fill_other ? enq_eg : other_eg;
    end else if (fill_same) begin
      eg_q <= enq_eg;
    end else if (grant) begin
      eg_q <= eg_q + 1'b1;
    end
  end

  // Advance through the source EGs of each instruction
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      cnt_q  <= {IDX_W{1'b0}};
      done_q <= 2'b00;
    end else begin
      if (step) begin
        done_q[slot_q] <= 1'b1;
        slot_q         <= ~slot_q;
        cnt_q          <= {IDX_W{1'b0}};
      end else if (grant) begin
        cnt_q <= cnt_q + 1'b1;
      end
      if (enq_valid_i) begin
        done_q[enq_slot_i] <= 1'b0;
      end
    end
  end

  // Entries move down by one at every pop, so the head is always entry 0 and
  // its select never waits on a pointer decode ahead of the lanes
  wire [PTR_W-1:0] alloc_pos = pop_i ? count_q[PTR_W-1:0] - 1'b1 : count_q[PTR_W-1:0];
  wire [PTR_W-1:0] land_pos = pop_i ? arrive_pos_q - 1'b1 : arrive_pos_q;
  wire             land = arrive_q & ~(pop_i & (arrive_pos_q == {PTR_W{1'b0}}));

  wire [DEPTH-1:0] landed_down;

  generate
    if (DEPTH > 1) begin : g_shift
      assign landed_down = {1'b0, landed_q[DEPTH-1:1]};
    end else begin : g_single
      assign landed_down = 1'b0;
    end
  endgenerate

  integer entry;

  // Track allocated and landed entries
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q     <= {DEPTH{1'b0}};
      count_q      <= {CNT_W{1'b0}};
      arrive_q     <= 1'b0;
      arrive_pos_q <= {PTR_W{1'b0}};
    end else begin
      arrive_q <= grant;
      if (grant) begin
        arrive_pos_q <= alloc_pos;
      end
      if (pop_i) begin
        landed_q <= landed_down;
      end
      if (land) begin
        landed_q[land_pos] <= 1'b1;
      end
      if (grant && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (!grant && pop_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Shift on a pop and capture returning data
  always @(posedge clk_i) begin
    if (pop_i) begin
      for (entry = 0; entry < DEPTH - 1; entry = entry + 1) begin
        mem[entry] <= mem[entry+1];
      end
    end
    if (land) begin
      mem[land_pos] <= rd_data_i;
    end
  end

  // Hand out the head, straight from the register file in its arrival cycle
  wire head_arriving = arrive_q & (arrive_pos_q == {PTR_W{1'b0}});

  assign head_valid_o = (count_q != {CNT_W{1'b0}}) & (landed_q[0] | head_arriving);
  assign head_data_o  = landed_q[0] ? mem[0] : rd_data_i;

  // A source EG counts as read at its grant, because the bank captures it at that edge
  assign prog_valid_o = grant;
  assign prog_slot_o  = slot_q;
  assign prog_o       = {1'b0, idx} + 1'b1;

endmodule
