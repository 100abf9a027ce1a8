// Page permission check

module kdy_adr_perm (
    store_i,
    priv_i,
    sum_i,
    mxr_i,
    r_i,
    w_i,
    x_i,
    u_i,
    a_i,
    d_i,
    fault_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire store_i;
  input wire [1:0] priv_i;
  input wire sum_i;
  input wire mxr_i;
  input wire r_i;
  input wire w_i;
  input wire x_i;
  input wire u_i;
  input wire a_i;
  input wire d_i;
  output wire fault_o;

  wire user_mode;
  wire user_denied;
  wire read_denied;
  wire write_denied;

  // Check privilege against the U bit
  assign user_mode = (priv_i == KDY_PRIV_U);
  assign user_denied = user_mode ? ~u_i : (u_i & ~sum_i);

  // Check access type and accessed and dirty bits
  assign read_denied = ~store_i & ~(r_i | (x_i & mxr_i));
  assign write_denied = store_i & ~(w_i & d_i);

  assign fault_o = user_denied | read_denied | write_denied | ~a_i;

endmodule
