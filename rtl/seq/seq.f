rtl/seq/kdy_seq_age.v
rtl/seq/kdy_seq_chk.v
rtl/seq/kdy_seq_ift.v
rtl/seq/kdy_seq_rspq.v
rtl/seq/kdy_seq.v
