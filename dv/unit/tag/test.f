-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_tag_pkg.sv
rtl/bat_tag_map.sv
rtl/bat_tag_release.sv
rtl/bat_tag_bank.sv
rtl/bat_tag_frontier.sv
rtl/bat_tag_miss.sv
rtl/bat_tag_queue.sv
rtl/bat_tag.sv
dv/checkers/bat_fifo_chk.sv
dv/checkers/bat_fifo_banks_chk.sv
dv/checkers/bat_tag_bank_chk.sv
dv/checkers/bat_tag_frontier_chk.sv
dv/checkers/bat_tag_chk.sv
dv/checkers/bat_tag_bank_cov.sv
dv/checkers/bat_tag_map_cov.sv
--top-module bat_tag
-CFLAGS -I../../dv/model
dv/unit/tag/bat_tag_tb.cpp
dv/model/bat_model.cpp
