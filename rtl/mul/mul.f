rtl/mul/kdy_mul_lane.v
rtl/mul/kdy_mul.v
