rtl/alu/kdy_alu_fetch.v
rtl/alu/kdy_alu_mask.v
-f rtl/arith/arith.f
-f rtl/fpu/fpu.f
-f rtl/fpu/fpu_div.f
