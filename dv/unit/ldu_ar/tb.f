+incdir+rtl/include
rtl/ldu/kdy_ldu_ar.v
dv/unit/ldu_ar/tb_ldu_ar.sv
