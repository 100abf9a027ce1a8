rtl/axi/kdy_axi.v
rtl/axi/kdy_axi_skid.v
rtl/axi/kdy_axi_rob.v
rtl/axi/kdy_axi_pf.v
rtl/axi/kdy_axi_wr.v
rtl/axi/kdy_axi_berr.v
