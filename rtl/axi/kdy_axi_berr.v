// Bus-error capture

module kdy_axi_berr (
    clk_i,
    rst_ni,
    rob_err_valid_i,
    rob_err_addr_i,
    rob_err_pf_i,
    wr_err_valid_i,
    wr_err_addr_i,
    m_axi_rready_o,
    m_axi_bready_o,
    berr_valid_o,
    berr_addr_o,
    berr_write_o,
    berr_pf_o,
    berr_idle_o
);

  // Most shared constants are unused in this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;

  // Error responses of both channels
  input wire rob_err_valid_i;
  input wire [KDY_PA_W-1:0] rob_err_addr_i;
  input wire rob_err_pf_i;
  input wire wr_err_valid_i;
  input wire [KDY_PA_W-1:0] wr_err_addr_i;

  // Response readies
  output wire m_axi_rready_o;
  output wire m_axi_bready_o;

  // Report
  output wire berr_valid_o;
  output wire [KDY_PA_W-1:0] berr_addr_o;
  output wire berr_write_o;
  output wire berr_pf_o;

  output wire berr_idle_o;

  reg                 read_hold_q;
  reg  [KDY_PA_W-1:0] read_addr_q;
  reg                 read_pf_q;
  reg                 write_hold_q;
  reg  [KDY_PA_W-1:0] write_addr_q;
  reg                 write_first_q;
  reg                 rready_q;
  reg                 bready_q;

  wire                send_read;
  wire                send_write;
  wire                read_hold_d;
  wire                write_hold_d;
  wire                write_first_d;
  wire                send_read_d;
  wire                send_write_d;

  // Send one held report per cycle, alternating under contention
  assign send_read = read_hold_q & (~write_hold_q | ~write_first_q);
  assign send_write = write_hold_q & ~send_read;

  assign berr_valid_o = read_hold_q | write_hold_q;
  assign berr_write_o = send_write;
  assign berr_addr_o = send_write ? write_addr_q : read_addr_q;
  assign berr_pf_o = send_read & read_pf_q;

  // Look one cycle ahead for the readies
  assign read_hold_d = rob_err_valid_i | (read_hold_q & ~send_read);
  assign write_hold_d = wr_err_valid_i | (write_hold_q & ~send_write);
  assign write_first_d = send_read ? 1'b1 : (send_write ? 1'b0 : write_first_q);
  assign send_read_d = read_hold_d & (~write_hold_d | ~write_first_d);
  assign send_write_d = write_hold_d & ~send_read_d;

  // Drop a channel's ready while its report waits
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hold_q   <= 1'b0;
      read_pf_q     <= 1'b0;
      write_hold_q  <= 1'b0;
      write_first_q <= 1'b0;
      rready_q      <= 1'b0;
      bready_q      <= 1'b0;
    end else begin
      read_hold_q <= read_hold_d;
      if (rob_err_valid_i) begin
        read_pf_q <= rob_err_pf_i;
      end
      write_hold_q  <= write_hold_d;
      write_first_q <= write_first_d;
      rready_q      <= ~read_hold_d | send_read_d;
      bready_q      <= ~write_hold_d | send_write_d;
    end
  end

  always @(posedge clk_i) begin
    if (rob_err_valid_i) begin
      read_addr_q <= rob_err_addr_i;
    end
    if (wr_err_valid_i) begin
      write_addr_q <= wr_err_addr_i;
    end
  end

  assign m_axi_rready_o = rready_q;
  assign m_axi_bready_o = bready_q;

  assign berr_idle_o = ~read_hold_q & ~write_hold_q;

endmodule
