-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_seq.sv
dv/checkers/bat_fifo_chk.sv
dv/checkers/bat_fifo_banks_chk.sv
dv/checkers/bat_seq_chk.sv
dv/unit/seq/bat_seq_tb.sv
--top-module bat_seq_tb
dv/unit/seq/bat_seq_tb.cpp
