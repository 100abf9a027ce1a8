rtl/prm/kdy_prm_dec.v
rtl/prm/kdy_prm_simd.v
rtl/prm/kdy_prm_red.v
rtl/prm/kdy_prm_mask.v
rtl/prm/kdy_prm_opq.v
rtl/prm/kdy_prm_step.v
rtl/prm/kdy_prm_wb.v
rtl/prm/kdy_prm_elem.v
rtl/prm/kdy_prm_exec.v
rtl/prm/kdy_prm.v
