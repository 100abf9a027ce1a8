+incdir+rtl/include
rtl/dsp/kdy_dsp_dec.v
dv/unit/dec/tb_dec.sv
