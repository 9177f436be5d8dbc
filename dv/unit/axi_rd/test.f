-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_srgb_table.sv
rtl/bat_unpack.sv
rtl/bat_axi_tracker.sv
rtl/bat_axi_rd.sv
dv/checkers/bat_axi_rd_chk.sv
dv/checkers/bat_axi_tracker_chk.sv
dv/checkers/bat_unpack_cov.sv
dv/unit/axi_rd/bat_axi_rd_tb.sv
--top-module bat_axi_rd_tb
dv/unit/axi_rd/bat_axi_rd_tb.cpp
dv/model/bat_model.cpp
-CFLAGS -I../../dv/model
