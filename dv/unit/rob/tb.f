+incdir+rtl/include
rtl/axi/kdy_axi.v
rtl/axi/kdy_axi_skid.v
rtl/axi/kdy_axi_rob.v
rtl/axi/kdy_axi_pf.v
rtl/axi/kdy_axi_wr.v
rtl/axi/kdy_axi_berr.v
rtl/ram/kdy_ram_1r1w.v
dv/sva/kdy_axi_sva.sv
dv/sva/kdy_axi_rob_sva.sv
dv/unit/rob/tb_rob.sv
