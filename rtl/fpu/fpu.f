rtl/fpu/kdy_fpu_fma_lzc.v
rtl/fpu/kdy_fpu_fma_unpack.v
rtl/fpu/kdy_fpu_fma_mul.v
rtl/fpu/kdy_fpu_fma_prefix.v
rtl/fpu/kdy_fpu_fma_add.v
rtl/fpu/kdy_fpu_fma_lane.v
rtl/fpu/kdy_fpu_fma.v
rtl/fpu/kdy_fpu_est_table.v
rtl/fpu/kdy_fpu_elem.v
rtl/fpu/kdy_fpu_cvt.v
rtl/fpu/kdy_fpu_lane.v
rtl/fpu/kdy_fpu_widen.v
rtl/fpu/kdy_fpu_dseq.v
rtl/fpu/kdy_fpu_dec.v
rtl/fpu/kdy_fpu_opnd.v
rtl/fpu/kdy_fpu_wb.v
rtl/fpu/kdy_fpu_fetch.v
rtl/fpu/kdy_fpu_exec.v
rtl/fpu/kdy_fpu.v
