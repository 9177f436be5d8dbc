-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_recip_seed.sv
rtl/bat_recip.sv
rtl/bat_vxform.sv
dv/checkers/bat_vxform_chk.sv
--top-module bat_vxform
-CFLAGS -I../../dv/model
-CFLAGS -I../../dv/unit/homography
dv/model/bat_model.cpp
dv/unit/vxform/bat_vxform_tb.cpp
