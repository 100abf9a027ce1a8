[tasks]
prove
cond
bmc
cover

[options]
timeout 240
prove: mode prove
prove: depth 2
cond: mode prove
cond: depth 2
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cond: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -I include --top kdy_ldu kdy_lsu_youngest.v kdy_lsu_gen_tail.v kdy_lsu_shape.v kdy_ldu_ar.v kdy_ldu_burst.v kdy_ldu_row.v kdy_ldu.v kdy_ldu_props.sv
cond: read_slang -D FORMAL -D LDU_PRED -D LDU_LEMMAS_ASSUMED -I include --top kdy_ldu kdy_lsu_youngest.v kdy_lsu_gen_tail.v kdy_lsu_shape.v kdy_ldu_ar.v kdy_ldu_burst.v kdy_ldu_row.v kdy_ldu.v kdy_ldu_props.sv
bmc: read_slang -D FORMAL -D LDU_PRED -I include --top kdy_ldu kdy_lsu_youngest.v kdy_lsu_gen_tail.v kdy_lsu_shape.v kdy_ldu_ar.v kdy_ldu_burst.v kdy_ldu_row.v kdy_ldu.v kdy_ldu_props.sv
cover: read_slang -D FORMAL -D LDU_PRED -D LDU_LEMMAS_ASSUMED -D LDU_COVER -I include --top kdy_ldu kdy_lsu_youngest.v kdy_lsu_gen_tail.v kdy_lsu_shape.v kdy_ldu_ar.v kdy_ldu_burst.v kdy_ldu_row.v kdy_ldu.v kdy_ldu_props.sv
prep -top kdy_ldu
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
include/kdy_cfg.vh ../rtl/include/kdy_cfg.vh
include/kdy_isa.vh ../rtl/include/kdy_isa.vh
include/kdy_uop.vh ../rtl/include/kdy_uop.vh
../rtl/lsu/kdy_lsu_youngest.v
../rtl/lsu/kdy_lsu_gen_tail.v
../rtl/lsu/kdy_lsu_shape.v
../rtl/ldu/kdy_ldu_ar.v
../rtl/ldu/kdy_ldu_burst.v
../rtl/ldu/kdy_ldu_row.v
../rtl/ldu/kdy_ldu.v
kdy_ldu_props.sv
