rtl/arith/kdy_arith_seg_add.v
rtl/arith/kdy_arith_add.v
