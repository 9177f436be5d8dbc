-f rtl/bat_top.f
-f dv/macros/macros.f
dv/checkers/bat_fifo_chk.sv
dv/checkers/bat_fifo_banks_chk.sv
dv/checkers/bat_axi_rd_chk.sv
dv/checkers/bat_axi_tracker_chk.sv
dv/checkers/bat_filter_chk.sv
dv/checkers/bat_hom_chk.sv
dv/checkers/bat_mesh_chk.sv
dv/checkers/bat_regs_chk.sv
dv/checkers/bat_regs_apb_chk.sv
dv/checkers/bat_rob_chk.sv
dv/checkers/bat_eye_chk.sv
dv/checkers/bat_seq_chk.sv
dv/checkers/bat_tag_bank_chk.sv
dv/checkers/bat_tag_frontier_chk.sv
dv/checkers/bat_tag_chk.sv
dv/checkers/bat_texstore_chk.sv
dv/checkers/bat_top_chk.sv
dv/checkers/bat_vxform_chk.sv
dv/checkers/bat_walk_chk.sv
dv/checkers/bat_walk_pair_queue_chk.sv
dv/checkers/bat_walk_column_queue_chk.sv
dv/checkers/bat_pose_queue_cov.sv
dv/checkers/bat_regs_cov.sv
dv/checkers/bat_rob_cov.sv
dv/checkers/bat_tag_bank_cov.sv
dv/checkers/bat_tag_map_cov.sv
dv/checkers/bat_walk_cov.sv
dv/checkers/bat_unpack_cov.sv
--top-module bat_top
-GOUTSTANDING=256
-CFLAGS -DBAT_OUTSTANDING=256
-CFLAGS -I../../dv/top
-CFLAGS -I../../dv/model
-CFLAGS -I../../sw
dv/top/bat_top_tests.cpp
dv/top/bat_directed_tests.cpp
dv/top/bat_gap_tests.cpp
dv/top/bat_random_tests.cpp
dv/top/bat_shadow_tests.cpp
dv/top/bat_timing_tests.cpp
dv/top/bat_tag_stress_tests.cpp
dv/top/bat_feature_tests.cpp
dv/top/bat_port_tests.cpp
dv/top/bat_spec_tests.cpp
dv/top/bat_latch_stall_tests.cpp
dv/top/bat_wait_tests.cpp
dv/top/bat_width_tests.cpp
dv/top/bat_latch_tests.cpp
dv/top/bat_late_read_tests.cpp
dv/top/bat_reg_map.cpp
dv/top/bat_bench.cpp
dv/top/bat_axi_mem.cpp
dv/top/bat_display.cpp
dv/top/bat_stimulus.cpp
dv/model/bat_model.cpp
dv/model/bat_frame_model.cpp
dv/model/bat_band_model.cpp
dv/model/bat_geom_ref.cpp
