rtl/alu/kdy_alu_dec.v
rtl/alu/kdy_alu_fetch.v
rtl/alu/kdy_alu_repeat.v
rtl/alu/kdy_alu_widen.v
rtl/alu/kdy_alu_lane.v
rtl/alu/kdy_alu_round.v
rtl/alu/kdy_alu_narrow.v
rtl/alu/kdy_alu_mask.v
rtl/alu/kdy_alu_srcprog.v
rtl/alu/kdy_alu_wb.v
rtl/alu/kdy_alu_queue.v
rtl/alu/kdy_alu.v
