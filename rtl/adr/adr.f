rtl/adr/kdy_adr_gen.v
rtl/adr/kdy_adr_unit.v
rtl/adr/kdy_adr_elem.v
rtl/adr/kdy_adr_perm.v
rtl/adr/kdy_adr_tlb.v
rtl/adr/kdy_adr_pf.v
rtl/adr/kdy_adr.v
