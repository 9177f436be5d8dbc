// =============================================================================
// bat_regs_tb.sv: register bank harness with a field probe
// =============================================================================

module bat_regs_tb
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    input logic               seq_regs_frame_start,
    input logic               seq_regs_latch,
    input logic               seq_regs_timing_error,
    input logic               seq_regs_frame_restart,
    input logic               seq_regs_latch_cycles_valid,
    input logic [CYCLE_W-1:0] seq_regs_latch_cycles,
    input logic [CYCLE_W-1:0] seq_regs_line_period,

    input logic [NUM_EYES-1:0][7:0] eye_events,
    input logic [NUM_EYES-1:0]      rob_regs_timing_error,

    input logic                  axi_regs_mesh_beat,
    input logic                  axi_regs_mesh_error,
    input logic                  axi_regs_fill_error_valid,
    input logic [AXI_ADDR_W-1:0] axi_regs_fill_error_addr,

    input  logic [ 7:0] probe_select,
    output logic [31:0] probe_data,
    output logic        irq
);

  bat_frame_cfg_t                 regs_frame_cfg;
  bat_slice_cfg_t                 regs_slice_cfg;
  bat_mesh_cfg_t   [NUM_EYES-1:0] regs_mesh_cfg;
  logic            [NUM_EYES-1:0] regs_mesh_valid;
  bat_eye_buf_t    [NUM_EYES-1:0] regs_eye_buf;
  logic                           regs_buffer_changed;
  bat_pose_t                      regs_latched_pose;
  bat_pose_t                      regs_render_pose;
  logic            [  TIME_W-1:0] regs_time;
  bat_eye_events_t [NUM_EYES-1:0] eye_regs_events;

  assign eye_regs_events = eye_events;

  bat_regs u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_paddr                  (apb_paddr),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .seq_regs_frame_start       (seq_regs_frame_start),
      .seq_regs_latch             (seq_regs_latch),
      .seq_regs_timing_error      (seq_regs_timing_error),
      .seq_regs_frame_restart     (seq_regs_frame_restart),
      .seq_regs_latch_cycles_valid(seq_regs_latch_cycles_valid),
      .seq_regs_latch_cycles      (seq_regs_latch_cycles),
      .seq_regs_line_period       (seq_regs_line_period),
      .eye_regs_events            (eye_regs_events),
      .rob_regs_timing_error      (rob_regs_timing_error),
      .axi_regs_mesh_beat         (axi_regs_mesh_beat),
      .axi_regs_mesh_error        (axi_regs_mesh_error),
      .axi_regs_fill_error_valid  (axi_regs_fill_error_valid),
      .axi_regs_fill_error_addr   (axi_regs_fill_error_addr),
      .regs_frame_cfg             (regs_frame_cfg),
      .regs_slice_cfg             (regs_slice_cfg),
      .regs_mesh_cfg              (regs_mesh_cfg),
      .regs_mesh_valid            (regs_mesh_valid),
      .regs_eye_buf               (regs_eye_buf),
      .regs_buffer_changed        (regs_buffer_changed),
      .regs_latched_pose          (regs_latched_pose),
      .regs_render_pose           (regs_render_pose),
      .regs_time                  (regs_time),
      .irq                        (irq)
  );

  // ===========================================================================
  // Field probe
  // ===========================================================================
  function automatic logic [31:0] pose_word(bat_pose_t pose, logic [2:0] field);
    case (field)
      3'd0: return pose.qw;
      3'd1: return pose.qx;
      3'd2: return pose.qy;
      3'd3: return pose.qz;
      3'd4: return pose.tx;
      3'd5: return pose.ty;
      3'd6: return pose.tz;
      default: return '0;
    endcase
  endfunction

  always_comb begin
    probe_data = '0;
    case (probe_select) inside
      8'd0: probe_data = 32'(regs_frame_cfg.enable);
      8'd1: probe_data = 32'(regs_frame_cfg.active_width);
      8'd2: probe_data = 32'(regs_frame_cfg.active_height);
      8'd3: probe_data = 32'(regs_frame_cfg.first_active_line);
      8'd4: probe_data = regs_frame_cfg.frame_lead;
      8'd5: probe_data = 32'(regs_frame_cfg.slice_lines);
      8'd6: probe_data = regs_frame_cfg.latch_lead;
      8'd7: probe_data = regs_frame_cfg.latch_lead0;
      8'd8: probe_data = 32'(regs_frame_cfg.border_color[0]);
      8'd9: probe_data = 32'(regs_frame_cfg.border_color[1]);
      8'd10: probe_data = 32'(regs_frame_cfg.fade_gain[0]);
      8'd11: probe_data = 32'(regs_frame_cfg.fade_gain[1]);
      [8'd16 : 8'd18]: probe_data = regs_slice_cfg.plane_normal[probe_select[1:0]];
      8'd19: probe_data = regs_slice_cfg.plane_inv_dist;
      [8'd32 : 8'd63]: begin
        case (probe_select[3:0])
          4'd0: probe_data = regs_slice_cfg.eye[probe_select[4]].src_fx;
          4'd1: probe_data = regs_slice_cfg.eye[probe_select[4]].src_fy;
          4'd2: probe_data = regs_slice_cfg.eye[probe_select[4]].src_cx;
          4'd3: probe_data = regs_slice_cfg.eye[probe_select[4]].src_cy;
          4'd4, 4'd5, 4'd6:
          probe_data = regs_slice_cfg.eye[probe_select[4]].eye_offset[probe_select[3:0]-4'd4];
          default:
          probe_data = regs_slice_cfg.eye[probe_select[4]].kmesh_inv[probe_select[3:0]-4'd7];
        endcase
      end
      [8'd64 : 8'd71]: begin
        case (probe_select[1:0])
          2'd0: probe_data = regs_mesh_cfg[probe_select[2]].base[31:0];
          2'd1: probe_data = 32'(regs_mesh_cfg[probe_select[2]].base[AXI_ADDR_W-1:32]);
          2'd2: probe_data = 32'(regs_mesh_cfg[probe_select[2]].stride);
          default: probe_data = 32'(regs_mesh_cfg[probe_select[2]].cell_log2_sel);
        endcase
      end
      8'd72: probe_data = 32'(regs_mesh_valid);
      [8'd80 : 8'd95]: begin
        case (probe_select[2:0])
          3'd0: probe_data = 32'(regs_eye_buf[probe_select[3]].valid);
          3'd1: probe_data = regs_eye_buf[probe_select[3]].base[31:0];
          3'd2: probe_data = 32'(regs_eye_buf[probe_select[3]].base[AXI_ADDR_W-1:32]);
          3'd3: probe_data = 32'(regs_eye_buf[probe_select[3]].pitch);
          3'd4: probe_data = 32'(regs_eye_buf[probe_select[3]].width);
          3'd5: probe_data = 32'(regs_eye_buf[probe_select[3]].height);
          3'd6: probe_data = 32'(regs_eye_buf[probe_select[3]].format);
          default: probe_data = '0;
        endcase
      end
      [8'd96 : 8'd103]: probe_data = pose_word(regs_latched_pose, probe_select[2:0]);
      [8'd104 : 8'd111]: probe_data = pose_word(regs_render_pose, probe_select[2:0]);
      8'd112: probe_data = regs_time[31:0];
      8'd113: probe_data = regs_time[63:32];
      8'd114: probe_data = 32'(regs_buffer_changed);
      default: probe_data = '0;
    endcase
  end

endmodule
