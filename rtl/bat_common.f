rtl/bat_pkg.sv
rtl/bat_ram_pkg.sv
rtl/bat_ram_sp_tile.sv
rtl/bat_ram_rf_tile.sv
rtl/bat_ram_1r1w.sv
rtl/bat_ram_1rw.sv
rtl/bat_fifo_banks.sv
rtl/bat_fifo.sv
rtl/bat_reset_sync.sv
rtl/bat_mul.sv
