+incdir+rtl/include
rtl/fpu/kdy_fpu_fma_lzc.v
rtl/fpu/kdy_fpu_fma_unpack.v
rtl/fpu/kdy_fpu_fma_mul.v
rtl/fpu/kdy_fpu_fma_prefix.v
rtl/fpu/kdy_fpu_fma_add.v
rtl/fpu/kdy_fpu_fma_lane.v
rtl/fpu/kdy_fpu_fma.v
dv/sva/kdy_fpu_fma_sva.sv
dv/unit/fma/tb_fma.sv
