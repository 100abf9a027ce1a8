// Memory access shape from the issue bus

module kdy_lsu_shape (
    dsp_iss_bus_i,
    shape_index_o,
    shape_seg_o,
    shape_eew_o,
    shape_fshift_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [KDY_ISS_W-1:0] dsp_iss_bus_i;
  output wire shape_index_o;
  output wire shape_seg_o;
  output wire [1:0] shape_eew_o;
  output wire [1:0] shape_fshift_o;

  // Take SEW as the data width of indexed accesses
  wire [2:0] mode = dsp_iss_bus_i[KDY_ISS_MEM_MODE+:3];
  wire [2:0] nf = dsp_iss_bus_i[KDY_ISS_MEM_NF+:3];
  wire [1:0] sew = dsp_iss_bus_i[KDY_ISS_SEW+:2];
  wire [2:0] lmul = dsp_iss_bus_i[KDY_ISS_LMUL+:3];
  assign shape_index_o = (mode == KDY_MEM_IDX_UNO) || (mode == KDY_MEM_IDX_ORD);
  assign shape_eew_o   = shape_index_o ? sew : dsp_iss_bus_i[KDY_ISS_MEM_EEW+:2];
  assign shape_seg_o   = (nf != 3'd0) && (mode != KDY_MEM_WHOLE);

  // Size one field in registers, EMUL carried as log2 + 3
  wire [3:0] lmul_bias = lmul[2] ? {1'b0, lmul} - 4'd5 : {1'b0, lmul} + 4'd3;
  wire [3:0] emul_bias = lmul_bias + {2'd0, shape_eew_o} - {2'd0, sew};
  wire [3:0] data_bias = shape_index_o ? lmul_bias : emul_bias;
  wire [3:0] fshift = (data_bias > 4'd3) ? data_bias - 4'd3 : 4'd0;
  assign shape_fshift_o = fshift[1:0];

  // A field never spans more than eight registers, so the shift fits in two bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, dsp_iss_bus_i, fshift[3:2]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
