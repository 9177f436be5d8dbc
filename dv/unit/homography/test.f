-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_hom_seq_pkg.sv
rtl/bat_homography.sv
dv/checkers/bat_hom_chk.sv
--top-module bat_homography
--public-flat-rw
-CFLAGS -I../../dv/model
-CFLAGS -I../../dv/unit/homography
dv/model/bat_model.cpp
dv/unit/homography/bat_homography_tb.cpp
