-f rtl/bat_common.f
-f dv/macros/macros.f
rtl/bat_regs_pkg.sv
rtl/bat_pose_queue.sv
rtl/bat_sub_queue.sv
rtl/bat_counters.sv
rtl/bat_regs_apb.sv
rtl/bat_regs.sv
dv/checkers/bat_regs_chk.sv
dv/checkers/bat_regs_apb_chk.sv
dv/checkers/bat_pose_queue_cov.sv
dv/checkers/bat_regs_cov.sv
dv/unit/regs/bat_regs_tb.sv
--top-module bat_regs_tb
-CFLAGS -I../../sw
dv/unit/regs/bat_regs_tb.cpp
