rtl/mul/kdy_mul_heap.v
rtl/mul/kdy_mul_tree.v
rtl/mul/kdy_mul_lane.v
rtl/mul/kdy_mul.v
