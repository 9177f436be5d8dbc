-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_mesh.sv
dv/checkers/bat_mesh_chk.sv
dv/unit/mesh/bat_mesh_tb.sv
--top-module bat_mesh_tb
-CFLAGS -std=c++17
dv/unit/mesh/bat_mesh_tb.cpp
