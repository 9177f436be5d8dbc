-f rtl/bat_common.f
-f dv/macros/macros.f
dv/checkers/bat_fifo_chk.sv
dv/checkers/bat_fifo_banks_chk.sv
dv/unit/wrappers/bat_wrappers_tb.sv
--top-module bat_wrappers_tb
dv/unit/wrappers/bat_wrappers_tb.cpp
