[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
prove: timeout 120
bmc: timeout 60

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang --top bat_axi_tracker -G OUTSTANDING=4 -G ENTRY_W=1 -G BEAT_CNT_W=2 bat_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
bmc: read_slang --top bat_axi_tracker -G OUTSTANDING=8 -G ENTRY_W=2 bat_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
prep -top bat_axi_tracker

[files]
rtl/bat_pkg.sv
rtl/bat_ram_pkg.sv
rtl/bat_ram_sp_tile.sv
rtl/bat_ram_1rw.sv
rtl/bat_fifo_banks.sv
rtl/bat_fifo.sv
rtl/bat_axi_tracker.sv
formal/bat_axi_tracker_formal.sv
