rtl/fpu/kdy_fpu_div_unpack.v
rtl/fpu/kdy_fpu_div_round.v
rtl/fpu/kdy_fpu_div.v
