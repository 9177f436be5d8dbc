-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_walk_pkg.sv
rtl/bat_mesh.sv
rtl/bat_walk_corner.sv
rtl/bat_walk_fade.sv
rtl/bat_walk_pair_queue.sv
rtl/bat_walk_column_queue.sv
rtl/bat_walk_interp.sv
rtl/bat_walk_band_ends.sv
rtl/bat_walk.sv
dv/checkers/bat_fifo_chk.sv
dv/checkers/bat_fifo_banks_chk.sv
dv/checkers/bat_mesh_chk.sv
dv/checkers/bat_walk_chk.sv
dv/checkers/bat_walk_pair_queue_chk.sv
dv/checkers/bat_walk_column_queue_chk.sv
dv/checkers/bat_walk_cov.sv
+define+BAT_WALK_PIX_PER_CLK=1
dv/unit/walk/bat_walk_tb.sv
--top-module bat_walk_tb
-CFLAGS -I../../dv/model
-CFLAGS -std=c++17
dv/model/bat_model.cpp
dv/unit/walk/bat_walk_tb.cpp
