// Integer pipe source progress

module kdy_alu_srcprog (
    clk_i,
    rst_ni,
    fetch_valid_i,
    fetch_slot_i,
    fetch_prog_i,
    v0_set_i,
    v0_slot_i,
    v0_prog_i,
    head_i,
    tail_i,
    enq_i,
    done_i,
    slot_id_i,
    upd_valid_o,
    upd_id_o,
    upd_prog_o
);

  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"

  localparam PROG_W = KDY_EGCNT_W;
  localparam ID_W = KDY_IFT_ID_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [2:0] fetch_valid_i;
  input wire [2:0] fetch_slot_i;
  input wire [3*PROG_W-1:0] fetch_prog_i;
  input wire v0_set_i;
  input wire v0_slot_i;
  input wire [PROG_W-1:0] v0_prog_i;
  input wire head_i;
  input wire tail_i;
  input wire enq_i;
  input wire done_i;
  input wire [2*ID_W-1:0] slot_id_i;
  output wire [KDY_SRCS-1:0] upd_valid_o;
  output wire [ID_W-1:0] upd_id_o;
  output reg [KDY_SRCS*PROG_W-1:0] upd_prog_o;

  // Source slot fed by each fetch path (A, B, C)
  function integer src_of;
    input integer fetch_path;
    begin
      case (fetch_path)
        0: src_of = KDY_SRC_S2;
        1: src_of = KDY_SRC_S1;
        default: src_of = KDY_SRC_S3;
      endcase
    end
  endfunction

  // Progress held per pipe slot until the update port takes it
  reg [PROG_W-1:0] prog_q[0:1][0:KDY_SRCS-1];
  reg [KDY_SRCS-1:0] dirty_q[0:1];

  wire sel = (|dirty_q[head_i]) ? head_i : ~head_i;
  wire blocked = done_i & (sel == head_i);
  wire [KDY_SRCS-1:0] send = blocked ? {KDY_SRCS{1'b0}} : dirty_q[sel];

  integer path;
  integer src;

  // Mark new progress and clear what was sent
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q[0] <= {KDY_SRCS{1'b0}};
      dirty_q[1] <= {KDY_SRCS{1'b0}};
    end else begin
      dirty_q[sel] <= dirty_q[sel] & ~send;
      for (path = 0; path < 3; path = path + 1) begin
        if (fetch_valid_i[path]) begin
          dirty_q[fetch_slot_i[path]][src_of(path)] <= 1'b1;
        end
      end
      if (v0_set_i) begin
        dirty_q[v0_slot_i][KDY_SRC_V0] <= 1'b1;
      end
      if (done_i) begin
        dirty_q[head_i] <= {KDY_SRCS{1'b0}};
      end
      if (enq_i) begin
        dirty_q[tail_i] <= {KDY_SRCS{1'b0}};
      end
    end
  end

  // Record the values
  always @(posedge clk_i) begin
    for (path = 0; path < 3; path = path + 1) begin
      if (fetch_valid_i[path]) begin
        prog_q[fetch_slot_i[path]][src_of(path)] <= fetch_prog_i[path*PROG_W+:PROG_W];
      end
    end
    if (v0_set_i) begin
      prog_q[v0_slot_i][KDY_SRC_V0] <= v0_prog_i;
    end
  end

  always @* begin
    for (src = 0; src < KDY_SRCS; src = src + 1) begin
      upd_prog_o[src*PROG_W+:PROG_W] = prog_q[sel][src];
    end
  end

  assign upd_valid_o = send;
  assign upd_id_o    = slot_id_i[sel*ID_W+:ID_W];

endmodule
