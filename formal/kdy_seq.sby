[tasks]
prove
bmc

[options]
timeout 240
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -I include -G IFT_DEPTH=2 -G SB_PORTS=2 --top kdy_seq kdy_seq_age.v kdy_seq_chk.v kdy_seq_ift.v kdy_seq_rspq.v kdy_seq.v kdy_seq_sva.sv
bmc: read_slang -D FORMAL -I include --top kdy_seq kdy_seq_age.v kdy_seq_chk.v kdy_seq_ift.v kdy_seq_rspq.v kdy_seq.v kdy_seq_sva.sv
prep -top kdy_seq

[files]
include/kdy_cfg.vh ../rtl/include/kdy_cfg.vh
include/kdy_uop.vh ../rtl/include/kdy_uop.vh
../rtl/seq/kdy_seq_age.v
../rtl/seq/kdy_seq_chk.v
../rtl/seq/kdy_seq_ift.v
../rtl/seq/kdy_seq_rspq.v
../rtl/seq/kdy_seq.v
../dv/sva/kdy_seq_sva.sv
