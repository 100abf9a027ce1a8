rtl/ldu/kdy_ldu_ar.v
rtl/ldu/kdy_ldu_burst.v
rtl/ldu/kdy_ldu.v
rtl/ldu/kdy_ldu_row.v
