[tasks]
prove
bmc

[options]
timeout 240
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I include -G SLOTS=4 -G PF_MAX=4 --top kdy_axi_rob kdy_ram_1r1w.v kdy_axi_rob.v kdy_axi_rob_sva.sv
bmc: read_slang -D FORMAL -D KDY_ROB_BOUNDED -I include --top kdy_axi_rob kdy_ram_1r1w.v kdy_axi_rob.v kdy_axi_rob_sva.sv
prep -top kdy_axi_rob
delete -output kdy_axi_rob/axi_rd_data_o kdy_axi_rob/rob_err_addr_o
opt_clean

[files]
include/kdy_cfg.vh ../rtl/include/kdy_cfg.vh
../rtl/ram/kdy_ram_1r1w.v
../rtl/axi/kdy_axi_rob.v
../dv/sva/kdy_axi_rob_sva.sv
