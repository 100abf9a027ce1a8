+incdir+rtl/include
-f rtl/dsp/dsp.f
-f rtl/seq/seq.f
-f rtl/vrf/vrf.f
-f rtl/alu/alu.f
-f rtl/fpu/fpu.f
-f rtl/arith/arith.f
-f rtl/mul/mul.f
-f rtl/div/div.f
-f rtl/aes/aes.f
-f rtl/fpu/fpu_div.f
-f rtl/prm/prm.f
-f rtl/adr/adr.f
-f rtl/lsu/lsu.f
-f rtl/ldu/ldu.f
-f rtl/stu/stu.f
-f rtl/axi/axi.f
-f rtl/pfu/pfu.f
-f rtl/ram/ram.f
rtl/top/kdy_vpu.v
