rtl/ram/kdy_ram_1r1w.v
