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
prove: read_slang -D FORMAL -I include -G SLOTS=4 --top kdy_axi_rob kdy_ram_1r1w.v kdy_axi_rob.v kdy_axi_rob_sva.sv
bmc: read_slang -D FORMAL -I include --top kdy_axi_rob kdy_ram_1r1w.v kdy_axi_rob.v kdy_axi_rob_sva.sv
prep -top kdy_axi_rob

[files]
include/kdy_cfg.vh ../rtl/include/kdy_cfg.vh
../rtl/ram/kdy_ram_1r1w.v
../rtl/axi/kdy_axi_rob.v
../dv/sva/kdy_axi_rob_sva.sv
