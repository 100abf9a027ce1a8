+incdir+rtl/include
rtl/ldu/kdy_ldu_row.v
dv/unit/ldu_row/tb_ldu_row.sv
