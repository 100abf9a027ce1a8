+incdir+rtl/include
rtl/dsp/kdy_dsp_dec_opv.v
rtl/dsp/kdy_dsp_dec.v
rtl/dsp/kdy_dsp_chk.v
dv/unit/dec/tb_dec.sv
