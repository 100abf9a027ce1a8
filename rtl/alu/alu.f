rtl/alu/kdy_alu_fetch.v
rtl/alu/kdy_alu_lane.v
rtl/alu/kdy_alu_mask.v
rtl/alu/kdy_alu.v
