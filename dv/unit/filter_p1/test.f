-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_filter.sv
dv/checkers/bat_filter_chk.sv
--top-module bat_filter
-GPIX_PER_CLK=1
-CFLAGS -DBAT_PIX_PER_CLK=1
-CFLAGS -I../../dv/model
-CFLAGS -I../../dv/unit/filter
dv/unit/filter/bat_filter_tb.cpp
dv/model/bat_model.cpp
