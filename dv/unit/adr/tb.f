+incdir+rtl/include
rtl/adr/kdy_adr_gen.v
rtl/adr/kdy_adr_unit.v
rtl/adr/kdy_adr_elem.v
rtl/adr/kdy_adr_perm.v
rtl/adr/kdy_adr_tlb.v
rtl/adr/kdy_adr_pf.v
rtl/adr/kdy_adr.v
dv/sva/kdy_adr_sva.sv
dv/unit/adr/tb_adr.sv
