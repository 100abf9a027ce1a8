rtl/arith/kdy_arith_add.v
