[tasks]
prove
bmc
shared
shared_bmc
shared_cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
shared: mode prove
shared_bmc: mode bmc
shared_bmc: depth 14
shared_cover: mode cover
shared_cover: depth 12
prove: timeout 120
bmc: timeout 60
shared: timeout 180
shared_bmc: timeout 120
shared_cover: timeout 60

[engines]
prove: abc pdr
bmc: abc bmc3
shared: abc pdr
shared_bmc: abc bmc3
shared_cover: smtbmc yices

[script]
prove: read_slang --top bat_axi_tracker -G OUTSTANDING=4 -G ENTRY_W=1 -G BEAT_CNT_W=2 bat_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
bmc: read_slang --top bat_axi_tracker -G OUTSTANDING=8 -G ENTRY_W=2 bat_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
shared: read_slang --top bat_axi_tracker -D BAT_FORMAL_ID_W=1 -G OUTSTANDING=4 -G ENTRY_W=1 -G BEAT_CNT_W=2 bat_axi_tracker_id_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
shared_cover: read_slang --top bat_axi_tracker -D BAT_FORMAL_ID_W=1 -G OUTSTANDING=4 -G ENTRY_W=1 -G BEAT_CNT_W=2 bat_axi_tracker_id_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
shared_bmc: read_slang --top bat_axi_tracker -D BAT_FORMAL_ID_W=2 -G OUTSTANDING=8 -G ENTRY_W=2 bat_axi_tracker_id_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_axi_tracker.sv bat_axi_tracker_formal.sv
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
formal/bat_axi_tracker_id_pkg.sv
