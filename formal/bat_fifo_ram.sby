[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
timeout 60

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang --top bat_fifo -G WIDTH=1 -G DEPTH=17 bat_fifo.sv bat_ram_1r1w.sv bat_fifo_formal.sv
prep -top bat_fifo

[files]
rtl/bat_fifo.sv
rtl/bat_ram_1r1w.sv
formal/bat_fifo_formal.sv
