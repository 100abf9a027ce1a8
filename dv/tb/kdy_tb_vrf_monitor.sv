// Register-file write monitor
module kdy_tb_vrf_monitor (
    input logic [  3:0] bank_wr_en,
    input logic [ 15:0] bank_wr_row,
    input logic [511:0] bank_wr_data,
    input logic [ 63:0] bank_wr_be
);

  import "DPI-C" context function void kdy_tb_vrf_register();
  import "DPI-C" function void kdy_tb_vrf_write(
    input int eg,
    input bit [127:0] data,
    input bit [15:0] enables
  );
  export "DPI-C" function kdy_tb_vrf_sample;

  // Report the writes that the coming edge performs
  function void kdy_tb_vrf_sample();
    for (int bank = 0; bank < 4; bank++) begin
      if (bank_wr_en[bank]) begin
        kdy_tb_vrf_write(4 * int'(bank_wr_row[4*bank+:4]) + bank, bank_wr_data[128*bank+:128],
                         bank_wr_be[16*bank+:16]);
      end
    end
  endfunction

  // Hand the scope to the testbench, which samples once per cycle
  initial kdy_tb_vrf_register();

endmodule

bind kdy_vrf kdy_tb_vrf_monitor u_kdy_tb_vrf_monitor (
    .bank_wr_en  (bank_wr_en),
    .bank_wr_row (bank_wr_row),
    .bank_wr_data(bank_wr_data),
    .bank_wr_be  (bank_wr_be)
);
