rtl/lsu/kdy_lsu_youngest.v
rtl/lsu/kdy_lsu_gen_tail.v
rtl/lsu/kdy_lsu_shape.v
