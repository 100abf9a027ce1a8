[tasks]
prove
bmc

[options]
timeout 900
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla

[script]
read_slang -I include --top kdy_rob_formal kdy_ram_1r1w.v kdy_axi_rob.v kdy_rob_formal.sv
prep -top kdy_rob_formal

[files]
include/kdy_cfg.vh ../rtl/include/kdy_cfg.vh
../rtl/ram/kdy_ram_1r1w.v
../rtl/axi/kdy_axi_rob.v
kdy_rob_formal.sv
