rtl/dsp/kdy_dsp_queue.v
rtl/dsp/kdy_dsp_dec_opv.v
rtl/dsp/kdy_dsp_dec.v
rtl/dsp/kdy_dsp_chk.v
rtl/dsp/kdy_dsp_csr.v
rtl/dsp/kdy_dsp.v
