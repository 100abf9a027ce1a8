+incdir+rtl/include
rtl/fpu/kdy_fpu_cvt.v
dv/unit/cvt/tb_cvt.sv
