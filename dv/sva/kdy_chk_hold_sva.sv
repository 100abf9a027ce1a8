// Registered check answer checker

module kdy_chk_hold_sva #(
    parameter int Depth = 8,
    parameter int EgW   = 6,
    parameter int CntW  = 5,
    parameter int Srcs  = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          use_valid_i,
    input logic [       $clog2(Depth):0] use_id_i,
    input logic [               EgW-1:0] use_eg_i,
    input logic                          use_write_i,
    input logic [             Depth-1:0] entry_live_i,
    input logic [             Depth-1:0] entry_wrap_i,
    input logic [     Depth*(EgW+1)-1:0] entry_dst_next_i,
    input logic [     Depth*(EgW+1)-1:0] entry_dst_end_i,
    input logic [        Depth*CntW-1:0] entry_dst_rows_i,
    input logic [        Depth*CntW-1:0] entry_dst_row_i,
    input logic [Depth*Srcs*(EgW+1)-1:0] entry_src_next_i,
    input logic [Depth*Srcs*(EgW+1)-1:0] entry_src_end_i
);

  localparam int IdxW = $clog2(Depth);
  localparam int BoundW = EgW + 1;

  // Recompute the check from the entry state
  logic [Depth-1:0] older;
  logic [Depth-1:0] unwritten;
  logic [Depth-1:0] unread;
  logic             allowed;

  always_comb begin
    logic [  IdxW-1:0] use_idx;
    logic              use_wrap;
    logic [BoundW-1:0] eg;
    logic [  CntW-1:0] rows;

    use_idx  = use_id_i[IdxW-1:0];
    use_wrap = use_id_i[IdxW];
    eg       = {1'b0, use_eg_i};
    for (int e = 0; e < Depth; e++) begin
      // Same lap: lower index is older. Other lap: higher index is older.
      if (entry_wrap_i[e] == use_wrap) begin
        older[e] = entry_live_i[e] && IdxW'(e) < use_idx;
      end else begin
        older[e] = entry_live_i[e] && IdxW'(e) > use_idx;
      end

      // A segment load's rows below its row progress are written
      rows = entry_dst_rows_i[e*CntW+:CntW];
      unwritten[e] = eg >= entry_dst_next_i[e*BoundW+:BoundW] &&
          eg < entry_dst_end_i[e*BoundW+:BoundW];
      if (rows != '0 && (use_eg_i[CntW-1:0] & rows) < entry_dst_row_i[e*CntW+:CntW]) begin
        unwritten[e] = 1'b0;
      end

      unread[e] = 1'b0;
      for (int s = 0; s < Srcs; s++) begin
        if (eg >= entry_src_next_i[(e*Srcs+s)*BoundW+:BoundW] &&
            eg < entry_src_end_i[(e*Srcs+s)*BoundW+:BoundW]) begin
          unread[e] = 1'b1;
        end
      end
    end
    allowed = ~|(older & (unwritten | ({Depth{use_write_i}} & unread)));
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Check every use of a registered answer
  used_answer_allowed :
  assert property (use_valid_i |-> allowed)
  else
    $error(
        "%m: registered answer used for ID %0d EG %0d write %0d, which the live check blocks",
        use_id_i,
        use_eg_i,
        use_write_i
    );

  answer_used :
  cover property (use_valid_i);

endmodule
