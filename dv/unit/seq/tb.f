+incdir+rtl/include
rtl/seq/kdy_seq_age.v
rtl/seq/kdy_seq_chk.v
rtl/seq/kdy_seq_ift.v
rtl/seq/kdy_seq_rspq.v
rtl/seq/kdy_seq.v
dv/sva/kdy_seq_sva.sv
dv/unit/seq/tb_seq.sv
