[tasks]
prove
bmc
tag
lanes

[options]
prove: mode prove
prove: depth 3
lanes: mode bmc
lanes: depth 10
bmc: mode bmc
bmc: depth 20
tag: mode bmc
tag: depth 12
prove: timeout 600
bmc: timeout 600
tag: timeout 600
lanes: timeout 600

[engines]
prove: smtbmc bitwuzla
lanes: abc bmc3
bmc: abc bmc3
tag: abc bmc3

[script]
prove: read_slang --top bat_tag_bank -G SLOTS=16 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 -G RELEASE_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_rf_tile.sv bat_ram_1rw.sv bat_ram_1r1w.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_release.sv bat_tag_bank.sv bat_tag_bank_formal.sv
bmc: read_slang --top bat_tag_bank -G SLOTS=16 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 -G RELEASE_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_rf_tile.sv bat_ram_1rw.sv bat_ram_1r1w.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_release.sv bat_tag_bank.sv bat_tag_bank_formal.sv
tag: read_slang -D BAT_WATCH_TAG --top bat_tag_bank -G SLOTS=16 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 -G RELEASE_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_rf_tile.sv bat_ram_1rw.sv bat_ram_1r1w.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_release.sv bat_tag_bank.sv bat_tag_bank_formal.sv
lanes: read_slang --top bat_tag_bank -G SLOTS=16 -G PAIR_LANES=2 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 -G RELEASE_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_rf_tile.sv bat_ram_1rw.sv bat_ram_1r1w.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_release.sv bat_tag_bank.sv bat_tag_bank_formal.sv
prep -top bat_tag_bank

[files]
rtl/bat_pkg.sv
rtl/bat_tag_pkg.sv
rtl/bat_ram_pkg.sv
rtl/bat_ram_sp_tile.sv
rtl/bat_ram_rf_tile.sv
rtl/bat_ram_1rw.sv
rtl/bat_ram_1r1w.sv
rtl/bat_fifo_banks.sv
rtl/bat_fifo.sv
rtl/bat_tag_release.sv
rtl/bat_tag_bank.sv
formal/bat_tag_bank_formal.sv
