-f rtl/bat_common.f
rtl/bat_hom_seq_pkg.sv
rtl/bat_tag_pkg.sv
rtl/bat_walk_pkg.sv
rtl/bat_regs_pkg.sv
rtl/bat_counters.sv
rtl/bat_pose_queue.sv
rtl/bat_sub_queue.sv
rtl/bat_regs_apb.sv
rtl/bat_regs.sv
rtl/bat_seq.sv
rtl/bat_homography.sv
rtl/bat_recip_seed.sv
rtl/bat_recip.sv
rtl/bat_vxform.sv
rtl/bat_srgb_table.sv
rtl/bat_unpack.sv
rtl/bat_axi_tracker.sv
rtl/bat_axi_rd.sv
rtl/bat_mesh.sv
rtl/bat_walk_corner.sv
rtl/bat_walk_fade.sv
rtl/bat_walk_pair_queue.sv
rtl/bat_walk_column_queue.sv
rtl/bat_walk_interp.sv
rtl/bat_walk_band_ends.sv
rtl/bat_walk.sv
rtl/bat_tag_map.sv
rtl/bat_tag_release.sv
rtl/bat_tag_bank.sv
rtl/bat_tag_miss.sv
rtl/bat_tag_frontier.sv
rtl/bat_tag_queue.sv
rtl/bat_tag.sv
rtl/bat_texstore_lane.sv
rtl/bat_texstore.sv
rtl/bat_filter.sv
rtl/bat_rob.sv
rtl/bat_eye.sv
rtl/bat_top.sv
