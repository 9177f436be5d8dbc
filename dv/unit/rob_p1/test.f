-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_rob.sv
dv/checkers/bat_rob_chk.sv
dv/checkers/bat_rob_cov.sv
--top-module bat_rob
-GPIX_PER_CLK=1
-CFLAGS -DBAT_PIX_PER_CLK=1
-CFLAGS -I../../dv/unit/filter
dv/unit/rob/bat_rob_tb.cpp
