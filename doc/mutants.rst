.. =============================================================================
.. mutants.rst: one-line RTL faults for mutation testing
.. =============================================================================

================
Mutation Table
================

The rows below are deliberate test bugs. Each is a one-line fault on a line
drawn with shuf across the units, with its fault taken from a fixed list of
operators by ``scripts/mutants.py draw``. ``make mutants`` applies each row to
a copy of the repository under ``build/mutants/`` and runs the named test run
on it. A row is killed when that run fails, its cycle watchdog included. A
build error or a wall-clock time-out is not a kill. The product source is
never changed. Rows are only added by later draws, and a row leaves only if
it no longer builds or its line is gone.

Row M023 is caught by regs_random_1 rather than by the first regs run it was
drawn with. The rows that survive their runs are listed with their reasons in
``dv/mutant_known.list`` and among the README's known issues, and they are
reported by ``make mutants`` without failing it.

Row M016 left the table because it did not build (its part-select fell
outside the vector), and row M031 was drawn in its place.

.. csv-table:: One-line RTL faults
   :header: "Id", "Unit", "Location", "Kind", "Old text", "New text", "Test run"
   :widths: 6, 12, 22, 8, 40, 40, 16

   "M001","bat_tag","rtl/bat_tag_bank.sv:472","control","if (!rst_n) begin","if (rst_n) begin","tag_walk_s1"
   "M002","bat_tag","rtl/bat_tag_bank.sv:428","control","line_count_q[line] <= '0;","line_count_q[line] <= '1;","tag_walk_s1"
   "M003","bat_tag","rtl/bat_tag_bank.sv:129","control","if (!rst_n) begin","if (rst_n) begin","tag_walk_s1"
   "M004","bat_tag","rtl/bat_tag_bank.sv:302","control","forward_valid_q <= 1'b0;","forward_valid_q <= 1'b1;","tag_walk_s1"
   "M005","bat_tag","rtl/bat_tag_map.sv:233","data","mapped_s2.lane_tile = '0;","mapped_s2.lane_tile = '1;","tag_walk_s1"
   "M006","bat_tag","rtl/bat_tag_map.sv:164","data","delta_x = texel_x_s1[1][chan] - texel_x_s1[0][chan];","delta_x = texel_x_s1[1][chan] + texel_x_s1[0][chan];","tag_walk_s1"
   "M007","bat_walk","rtl/bat_walk_corner.sv:93","control","&& ((cell_x_s1 == '0) || mesh_walk_rd_vertex_valid[0][1])","&& ((cell_x_s1 == '0) && mesh_walk_rd_vertex_valid[0][1])","walk_random_c16"
   "M008","bat_walk","rtl/bat_walk_interp.sv:215","control","&& left_q[1][channel].valid_point","|| left_q[1][channel].valid_point","walk_random_c16"
   "M009","bat_walk","rtl/bat_walk_interp.sv:108","data","frame_first_q <= 1'b0;","frame_first_q <= 1'b1;","walk_random_c16"
   "M010","bat_walk","rtl/bat_walk.sv:658","data","assign work_waiting = (bands_open_q != '0)","assign work_waiting = (bands_open_q == '0)","walk_random_c16"
   "M011","bat_mesh","rtl/bat_mesh.sv:307","control","assign slot_count = axi_mesh_beat_valid && (state_q == MESH_FETCH)","assign slot_count = axi_mesh_beat_valid || (state_q == MESH_FETCH)","mesh_random_s1"
   "M012","bat_mesh","rtl/bat_mesh.sv:275","data","fetch_row_q  <= fetch_row_q + ROW_CNT_W'(1);","fetch_row_q  <= fetch_row_q - ROW_CNT_W'(1);","mesh_random_s1"
   "M013","bat_axi_tracker","rtl/bat_axi_tracker.sv:128","control","if (!rst_n) begin","if (!(!rst_n)) begin","axi_rd_os512_s1"
   "M014","bat_unpack","rtl/bat_unpack.sv:55","data","sign = value[HALF_W-1];","sign = value[HALF_W+1];","axi_rd_os512_s1"
   "M015","bat_filter","rtl/bat_filter.sv:182","control","if (needed_s0[pix][chan][texel] && (bank_s0[pix][chan][texel] == BANK_W'(bank))) begin","if (!(needed_s0[pix][chan][texel] && (bank_s0[pix][chan][texel] == BANK_W'(bank)))) begin","filter_s1"
   "M017","bat_filter","rtl/bat_filter.sv:169","data","&& !tag_filter_req.samp[pix][chan].outside[texel];","&& tag_filter_req.samp[pix][chan].outside[texel];","filter_s1"
   "M018","bat_rob","rtl/bat_rob.sv:189","control","pending_valid_q <= 1'b0;","pending_valid_q <= 1'b1;","rob_s1"
   "M019","bat_rob","rtl/bat_rob.sv:185","control","pending_valid_q <= 1'b0;","pending_valid_q <= 1'b1;","rob_s1"
   "M020","bat_rob","rtl/bat_rob.sv:135","data","epoch_q <= !epoch_q;","epoch_q <= epoch_q;","rob_s1"
   "M021","bat_regs","rtl/bat_regs.sv:485","control","assign retire_pop = apb_read_fire && (access_q.region == REGION_GLOBAL) &&","assign retire_pop = apb_read_fire && (access_q.region != REGION_GLOBAL) &&","regs_directed"
   "M022","bat_sub_queue","rtl/bat_sub_queue.sv:83","control","pending_head_q  <= '0;","pending_head_q  <= '1;","regs_directed"
   "M023","bat_counters","rtl/bat_counters.sv:121","data","mesh_errors_q    <= '0;","mesh_errors_q    <= '1;","regs_random_1"
   "M024","bat_seq","rtl/bat_seq.sv:396","control","if (!rst_n) begin","if (!(!rst_n)) begin","seq_directed"
   "M025","bat_seq","rtl/bat_seq.sv:276","data",".A_SIGNED(1'b0),",".A_SIGNED(1'b1),","seq_directed"
   "M026","bat_homography","rtl/bat_homography.sv:87","control","store_pending_q <= '0;","store_pending_q <= '1;","homography_s1"
   "M027","bat_homography","rtl/bat_homography.sv:85","data","step_q          <= '0;","step_q          <= '1;","homography_s1"
   "M028","bat_vxform","rtl/bat_vxform.sv:343","data","numer_q[stage] <= numer_q[stage-1];","numer_q[stage] <= numer_q[stage+1];","vxform_s1"
   "M029","bat_recip","rtl/bat_recip.sv:102","data","y0_delay_q[stage] <= y0_delay_q[stage-1];","y0_delay_q[stage] <= y0_delay_q[stage+1];","vxform_s1"
   "M030","bat_vxform","rtl/bat_vxform.sv:371","data",".B_SIGNED(1'b0)",".B_SIGNED(1'b1)","vxform_s1"
   "M031","bat_filter","rtl/bat_filter.sv:164","data","assign y_low = samp_y_low + 3'(DY);","assign y_low = samp_y_low - 3'(DY);","filter_s1"
