rtl/pfu/kdy_pfu_queue.v
rtl/pfu/kdy_pfu_gen.v
rtl/pfu/kdy_pfu.v
