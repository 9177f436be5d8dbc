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
read_slang --top bat_fifo -G WIDTH=1 -G DEPTH=17 bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_fifo_formal.sv
prep -top bat_fifo

[files]
rtl/bat_ram_pkg.sv
rtl/bat_ram_sp_tile.sv
rtl/bat_ram_1rw.sv
rtl/bat_fifo_banks.sv
rtl/bat_fifo.sv
formal/bat_fifo_formal.sv
