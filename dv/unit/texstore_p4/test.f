-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_texstore_lane.sv
rtl/bat_texstore.sv
dv/checkers/bat_texstore_chk.sv
dv/unit/texstore/bat_texstore_tb.sv
--top-module bat_texstore_tb
-GPIX_PER_CLK=4
-CFLAGS -DBAT_PIX_PER_CLK=4
dv/unit/texstore/bat_texstore_tb.cpp
