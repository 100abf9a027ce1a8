// Register file checker

module kdy_vrf_sva #(
    parameter int RD_PORTS = 4,
    parameter int WR_PORTS = 2,
    parameter int BANKS    = 4,
    parameter int WR_AGE   = 3
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [  RD_PORTS-1:0] rd_req,
    input logic [RD_PORTS*6-1:0] rd_eg,
    input logic [  RD_PORTS-1:0] rd_gnt,
    input logic [  WR_PORTS-1:0] wr_req,
    input logic [WR_PORTS*6-1:0] wr_eg,
    input logic [  WR_PORTS-1:0] wr_gnt,
    input logic [     BANKS-1:0] bank_wr_en,
    input logic [   BANKS*4-1:0] bank_wr_row
);

  // Requesters per bank
  logic [RD_PORTS-1:0] rd_on_bank[BANKS];
  logic [WR_PORTS-1:0] wr_on_bank[BANKS];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < RD_PORTS; p++) rd_on_bank[b][p] = rd_gnt[p] && (rd_eg[6*p+:2] == b[1:0]);
      for (int p = 0; p < WR_PORTS; p++) wr_on_bank[b][p] = wr_gnt[p] && (wr_eg[6*p+:2] == b[1:0]);
    end
  end

  // Grants follow requests
  a_rd_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt & ~rd_req) == '0);
  a_wr_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_gnt & ~wr_req) == '0);

  // One grant per bank and port kind, and every write shows on its bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_rd_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_on_bank[b]));
    a_wr_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_on_bank[b]));
    a_wr_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_wr_en[b] == (|wr_on_bank[b]));
  end

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_wr_row
    a_wr_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wr_gnt[p] |-> bank_wr_row[4*wr_eg[6*p+:2]+:4] == wr_eg[6*p+2+:4]);
  end

  // Bound the wait of a request held on one EG
  int rd_wait[RD_PORTS];
  int wr_wait[WR_PORTS];
  logic [RD_PORTS*6-1:0] rd_eg_q;
  logic [WR_PORTS*6-1:0] wr_eg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < RD_PORTS; p++) rd_wait[p] <= 0;
      for (int p = 0; p < WR_PORTS; p++) wr_wait[p] <= 0;
      rd_eg_q <= '0;
      wr_eg_q <= '0;
    end else begin
      rd_eg_q <= rd_eg;
      wr_eg_q <= wr_eg;
      for (int p = 0; p < RD_PORTS; p++) begin
        if (rd_req[p] && !rd_gnt[p]) begin
          rd_wait[p] <= (rd_wait[p] != 0 && rd_eg_q[6*p+:6] != rd_eg[6*p+:6]) ? 1 : rd_wait[p] + 1;
        end else begin
          rd_wait[p] <= 0;
        end
      end
      for (int p = 0; p < WR_PORTS; p++) begin
        if (wr_req[p] && !wr_gnt[p]) begin
          wr_wait[p] <= (wr_wait[p] != 0 && wr_eg_q[6*p+:6] != wr_eg[6*p+:6]) ? 1 : wr_wait[p] + 1;
        end else begin
          wr_wait[p] <= 0;
        end
      end
    end
  end

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rd_wait
    a_rd_starve :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_wait[p] < RD_PORTS);
  end
  // An execution pipe loses at most once to each other writer
  for (genvar p = 0; p < WR_PORTS; p++) begin : g_exe_wait
    if (p != 1) begin : g_exe
      a_exe_starve :
      assert property (@(posedge clk_i) disable iff (!rst_ni) wr_wait[p] <= WR_PORTS - 1);
    end
  end
  a_ldu_starve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_wait[1] <= WR_AGE);

endmodule

bind kdy_vrf kdy_vrf_sva #(
    .RD_PORTS(KDY_VRF_RD_PORTS),
    .WR_PORTS(KDY_VRF_WR_PORTS),
    .WR_AGE  (KDY_VRF_WR_AGE)
) u_vrf_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rd_req     (vrf_rd_req_i),
    .rd_eg      (vrf_rd_eg_i),
    .rd_gnt     (vrf_rd_gnt_o),
    .wr_req     (vrf_wr_req_i),
    .wr_eg      (vrf_wr_eg_i),
    .wr_gnt     (vrf_wr_gnt_o),
    .bank_wr_en (bank_wr_en),
    .bank_wr_row(bank_wr_row)
);
