[tasks]
prove
bmc
tag
lanes

[options]
prove: mode prove
lanes: mode bmc
lanes: depth 10
bmc: mode bmc
bmc: depth 20
tag: mode bmc
tag: depth 12
timeout 180

[engines]
prove: abc pdr
lanes: abc bmc3
bmc: smtbmc yices
tag: abc bmc3

[script]
prove: read_slang --top bat_tag_bank -G SLOTS=16 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_bank.sv bat_tag_bank_formal.sv
bmc: read_slang --top bat_tag_bank -G SLOTS=16 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_bank.sv bat_tag_bank_formal.sv
tag: read_slang -D BAT_WATCH_TAG --top bat_tag_bank -G SLOTS=16 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_bank.sv bat_tag_bank_formal.sv
lanes: read_slang --top bat_tag_bank -G SLOTS=16 -G PAIR_LANES=2 -G JOB_DEPTH=2 -G RESULT_DEPTH=2 -G MISS_DEPTH=2 bat_pkg.sv bat_tag_pkg.sv bat_ram_pkg.sv bat_ram_sp_tile.sv bat_ram_1rw.sv bat_fifo_banks.sv bat_fifo.sv bat_tag_bank.sv bat_tag_bank_formal.sv
prep -top bat_tag_bank

[files]
rtl/bat_pkg.sv
rtl/bat_tag_pkg.sv
rtl/bat_ram_pkg.sv
rtl/bat_ram_sp_tile.sv
rtl/bat_ram_1rw.sv
rtl/bat_fifo_banks.sv
rtl/bat_fifo.sv
rtl/bat_tag_bank.sv
formal/bat_tag_bank_formal.sv
