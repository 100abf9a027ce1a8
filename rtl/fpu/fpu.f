rtl/fpu/kdy_fpu_fma_lzc.v
rtl/fpu/kdy_fpu_fma_unpack.v
rtl/fpu/kdy_fpu_fma_mul.v
rtl/fpu/kdy_fpu_fma_lane.v
rtl/fpu/kdy_fpu_fma.v
