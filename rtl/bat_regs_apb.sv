// =============================================================================
// bat_regs_apb.sv: APB completer, register words and read data
// =============================================================================

module bat_regs_apb
  import bat_pkg::*;
  import bat_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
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

    // Read-only state and counters
    input bat_regs_readback_t readback,
    input logic [COUNTER_GLOBAL_WORDS-1:0][31:0] counter_global_words,
    input logic [NUM_EYES-1:0][COUNTER_EYE_WORDS-1:0][31:0] counter_eye_words,

    // Commands
    output logic                write_pose_push,
    output logic                write_sub_submit,
    output logic                write_counter_clear,
    output logic                write_irq_status,
    output logic [NUM_EYES-1:0] write_mesh_swap,
    output logic                retire_pop,

    // Values as written, ahead of their shadow copies
    output bat_pose_entry_t                pose_staged,
    output bat_submission_t                sub_staged,
    output bat_frame_cfg_t                 frame_cfg_staged,
    output bat_slice_cfg_t                 slice_cfg_staged,
    output bat_mesh_cfg_t   [NUM_EYES-1:0] mesh_cfg_staged,
    output logic            [   IRQ_W-1:0] irq_enable
);

  localparam logic [31:0] ID_VALUE = 32'h4254_0100;

  localparam int GLOBAL_WORDS = 64;
  localparam int EYE_REG_WORDS = 32;

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_EYE = 4'h1;
  localparam logic [3:0] REGION_COUNTER = 4'h2;
  localparam logic [3:0] REGION_EYE_COUNTER = 4'h3;

  localparam int WORD_ID = 'h00;
  localparam int WORD_CTRL = 'h01;
  localparam int WORD_STATUS = 'h02;
  localparam int WORD_IRQ_STATUS = 'h03;
  localparam int WORD_IRQ_ENABLE = 'h04;
  localparam int WORD_TIME_LO = 'h05;
  localparam int WORD_TIME_HI = 'h06;
  localparam int WORD_COUNTER_CLEAR = 'h07;
  localparam int WORD_ACTIVE_WIDTH = 'h08;
  localparam int WORD_ACTIVE_HEIGHT = 'h09;
  localparam int WORD_FIRST_ACTIVE = 'h0A;
  localparam int WORD_FRAME_LEAD = 'h0B;
  localparam int WORD_SLICE_LINES = 'h0C;
  localparam int WORD_LATCH_LEAD = 'h0D;
  localparam int WORD_LATCH_LEAD0 = 'h0E;
  localparam int WORD_LINE_PERIOD = 'h0F;
  localparam int WORD_PLANE_NX = 'h10;
  localparam int WORD_PLANE_INV_DIST = 'h13;
  localparam int WORD_POSE_QW = 'h18;
  localparam int WORD_POSE_TIME_LO = 'h1F;
  localparam int WORD_POSE_TIME_HI = 'h20;
  localparam int WORD_POSE_PUSH = 'h21;
  localparam int WORD_SUB_ID = 'h28;
  localparam int WORD_SUB_FORMAT = 'h29;
  localparam int WORD_SUB_WIDTH = 'h2A;
  localparam int WORD_SUB_HEIGHT = 'h2B;
  localparam int WORD_SUB_PITCH = 'h2C;
  localparam int WORD_SUB_BASE0_LO = 'h2D;
  localparam int WORD_SUB_BASE0_HI = 'h2E;
  localparam int WORD_SUB_BASE1_LO = 'h2F;
  localparam int WORD_SUB_BASE1_HI = 'h30;
  localparam int WORD_SUB_QW = 'h31;
  localparam int WORD_SUB_SUBMIT = 'h38;
  localparam int WORD_RETIRE_ID = 'h39;
  localparam int WORD_CURRENT_ID = 'h3A;

  localparam int EYE_WORD_SRC_FX = 'h00;
  localparam int EYE_WORD_SRC_FY = 'h01;
  localparam int EYE_WORD_SRC_CX = 'h02;
  localparam int EYE_WORD_SRC_CY = 'h03;
  localparam int EYE_WORD_EYE_OFS_X = 'h04;
  localparam int EYE_WORD_KMESH_00 = 'h07;
  localparam int EYE_WORD_MESH_BASE_LO = 'h10;
  localparam int EYE_WORD_MESH_BASE_HI = 'h11;
  localparam int EYE_WORD_MESH_STRIDE = 'h12;
  localparam int EYE_WORD_MESH_CELL = 'h13;
  localparam int EYE_WORD_MESH_SWAP = 'h14;
  localparam int EYE_WORD_BORDER_COLOR = 'h15;
  localparam int EYE_WORD_FADE_GAIN = 'h16;

  // Writable bits of each read-write word; zero marks any other word
  localparam logic [31:0] GLOBAL_RW_MASK[GLOBAL_WORDS] = '{
      WORD_CTRL: 32'h0000_0001,
      WORD_IRQ_ENABLE: 32'h0000_07FF,
      WORD_ACTIVE_WIDTH: 32'h0000_1FFF,
      WORD_ACTIVE_HEIGHT: 32'h0000_1FFF,
      WORD_FIRST_ACTIVE: 32'h0000_FFFF,
      WORD_FRAME_LEAD: 32'hFFFF_FFFF,
      WORD_SLICE_LINES: 32'h0000_00FF,
      WORD_LATCH_LEAD: 32'hFFFF_FFFF,
      WORD_LATCH_LEAD0: 32'hFFFF_FFFF,
      6'h10: 32'hFFFF_FFFF,
      6'h11: 32'hFFFF_FFFF,
      6'h12: 32'hFFFF_FFFF,
      6'h13: 32'hFFFF_FFFF,
      6'h18: 32'hFFFF_FFFF,
      6'h19: 32'hFFFF_FFFF,
      6'h1A: 32'hFFFF_FFFF,
      6'h1B: 32'hFFFF_FFFF,
      6'h1C: 32'hFFFF_FFFF,
      6'h1D: 32'hFFFF_FFFF,
      6'h1E: 32'hFFFF_FFFF,
      6'h1F: 32'hFFFF_FFFF,
      6'h20: 32'hFFFF_FFFF,
      WORD_SUB_ID: 32'h0000_FFFF,
      WORD_SUB_FORMAT: 32'h0000_0003,
      WORD_SUB_WIDTH: 32'h0000_FFFF,
      WORD_SUB_HEIGHT: 32'h0000_FFFF,
      WORD_SUB_PITCH: 32'h00FF_FFFF,
      WORD_SUB_BASE0_LO: 32'hFFFF_FFFF,
      WORD_SUB_BASE0_HI: 32'h0000_00FF,
      WORD_SUB_BASE1_LO: 32'hFFFF_FFFF,
      WORD_SUB_BASE1_HI: 32'h0000_00FF,
      6'h31: 32'hFFFF_FFFF,
      6'h32: 32'hFFFF_FFFF,
      6'h33: 32'hFFFF_FFFF,
      6'h34: 32'hFFFF_FFFF,
      6'h35: 32'hFFFF_FFFF,
      6'h36: 32'hFFFF_FFFF,
      6'h37: 32'hFFFF_FFFF,
      default: 32'h0
  };

  localparam logic [31:0] EYE_RW_MASK[EYE_REG_WORDS] = '{
      EYE_WORD_MESH_BASE_HI: 32'h0000_00FF,
      EYE_WORD_MESH_STRIDE: 32'h00FF_FFFF,
      EYE_WORD_MESH_CELL: 32'h0000_0003,
      EYE_WORD_MESH_SWAP: 32'h0000_0000,
      EYE_WORD_BORDER_COLOR: 32'h3FFF_FFFF,
      EYE_WORD_FADE_GAIN: 32'h000F_FFFF,
      5'h17: 32'h0000_0000,
      5'h18: 32'h0000_0000,
      5'h19: 32'h0000_0000,
      5'h1A: 32'h0000_0000,
      5'h1B: 32'h0000_0000,
      5'h1C: 32'h0000_0000,
      5'h1D: 32'h0000_0000,
      5'h1E: 32'h0000_0000,
      5'h1F: 32'h0000_0000,
      default: 32'hFFFF_FFFF
  };

  // Listed words that are not read-write
  localparam logic [GLOBAL_WORDS-1:0] GLOBAL_OTHER_MAPPED =
      (64'd1 << WORD_ID) | (64'd1 << WORD_STATUS) | (64'd1 << WORD_IRQ_STATUS) |
      (64'd1 << WORD_TIME_LO) | (64'd1 << WORD_TIME_HI) | (64'd1 << WORD_COUNTER_CLEAR) |
      (64'd1 << WORD_LINE_PERIOD) | (64'd1 << WORD_POSE_PUSH) | (64'd1 << WORD_SUB_SUBMIT) |
      (64'd1 << WORD_RETIRE_ID) | (64'd1 << WORD_CURRENT_ID);

  localparam int LAST_EYE_WORD = EYE_WORD_FADE_GAIN;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  typedef struct packed {
    logic       mapped;
    logic [3:0] region;
    logic       eye;
    logic [5:0] word;
  } decode_t;

  function automatic decode_t decode(logic [APB_ADDR_W-1:0] addr);
    decode_t result;
    result.region = addr[11:8];
    result.eye    = 1'b0;
    result.word   = addr[7:2];
    result.mapped = 1'b0;
    case (addr[11:8])
      REGION_GLOBAL: begin
        result.mapped = (GLOBAL_RW_MASK[addr[7:2]] != '0) || GLOBAL_OTHER_MAPPED[addr[7:2]];
      end
      REGION_EYE: begin
        result.eye    = addr[7];
        result.word   = {1'b0, addr[6:2]};
        result.mapped = (addr[6:2] <= 5'(LAST_EYE_WORD));
      end
      REGION_COUNTER: begin
        result.mapped = (addr[7:2] < 6'(COUNTER_GLOBAL_WORDS));
      end
      REGION_EYE_COUNTER: begin
        result.eye    = addr[6];
        result.word   = {2'b0, addr[5:2]};
        result.mapped = !addr[7] && (addr[5:2] < 4'(COUNTER_EYE_WORDS));
      end
      default: result.mapped = 1'b0;
    endcase
    if (addr[1:0] != 2'b00) begin
      result.mapped = 1'b0;
    end
    return result;
  endfunction

  // ===========================================================================
  // APB transfer
  // ===========================================================================
  // Read data and the error response are registered from the cycle before
  // the access completes. PREADY stays low until the first cycle after reset
  // has refreshed them, which holds an access that started during reset.
  logic                     apb_ready_q;
  logic    [APB_DATA_W-1:0] apb_rdata_q;
  logic                     apb_error_q;
  decode_t                  access_q;
  logic                     apb_capture;
  logic                     apb_complete;
  logic                     apb_write_fire;
  logic                     apb_read_fire;
  decode_t                  setup_decode;
  logic    [APB_DATA_W-1:0] setup_rdata;
  logic                     setup_error;

  assign apb_capture    = apb_psel && !(apb_penable && apb_ready_q);
  assign apb_complete   = apb_psel && apb_penable && apb_ready_q;
  assign apb_write_fire = apb_complete && apb_pwrite && access_q.mapped;
  assign apb_read_fire  = apb_complete && !apb_pwrite && access_q.mapped;
  assign setup_decode   = decode(apb_paddr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_rdata_q <= '0;
      apb_error_q <= 1'b0;
      access_q    <= '0;
    end else begin
      apb_ready_q <= 1'b1;
      if (apb_capture) begin
        apb_rdata_q <= apb_pwrite ? '0 : setup_rdata;
        apb_error_q <= setup_error;
        access_q    <= setup_decode;
      end
    end
  end

  assign apb_pready  = apb_psel && apb_penable && apb_ready_q;
  assign apb_pslverr = apb_complete && apb_error_q;
  assign apb_prdata  = apb_complete ? apb_rdata_q : '0;

  // Write data under byte strobes
  logic [APB_DATA_W-1:0] strobe_mask;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      strobe_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  function automatic logic [31:0] merge_write(logic [31:0] old_value, logic [31:0] field_mask,
                                              logic [31:0] byte_mask, logic [31:0] wdata);
    logic [31:0] write_mask;
    write_mask = field_mask & byte_mask;
    return (old_value & ~write_mask) | (wdata & write_mask);
  endfunction

  // ===========================================================================
  // Write decode
  // ===========================================================================
  logic global_write;
  logic eye_write;

  assign global_write = apb_write_fire && (access_q.region == REGION_GLOBAL);
  assign eye_write = apb_write_fire && (access_q.region == REGION_EYE);
  assign write_irq_status = global_write && (access_q.word == 6'(WORD_IRQ_STATUS));
  assign write_counter_clear = global_write && (access_q.word == 6'(WORD_COUNTER_CLEAR)) &&
      apb_pwdata[0];
  assign write_pose_push = global_write && (access_q.word == 6'(WORD_POSE_PUSH));
  assign write_sub_submit = global_write && (access_q.word == 6'(WORD_SUB_SUBMIT)) && !apb_error_q;

  always_comb begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      write_mesh_swap[eye] = eye_write && (access_q.eye == 1'(eye)) &&
          (access_q.word == 6'(EYE_WORD_MESH_SWAP)) && apb_pwdata[0];
    end
  end

  // ===========================================================================
  // Read-write registers
  // ===========================================================================
  // Each word is built on its own with its constant field mask, so that bits
  // outside the mask and unlisted words hold no flop. A shared array indexed
  // by the access address would keep every bit, because synthesis does not
  // see that the looked-up mask is constant per word.
  logic [31:0] global_rw[GLOBAL_WORDS];
  logic [31:0] eye_rw   [    NUM_EYES] [EYE_REG_WORDS];

  for (genvar word = 0; word < GLOBAL_WORDS; word++) begin : g_global_rw
    localparam logic [31:0] FIELD_MASK = GLOBAL_RW_MASK[word];

    if (FIELD_MASK != '0) begin : g_stored
      logic        word_write;
      logic [31:0] value_q;

      assign word_write = global_write && (access_q.word == 6'(word));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
        end else if (word_write) begin
          value_q <= merge_write(value_q, FIELD_MASK, strobe_mask, apb_pwdata);
        end
      end

      assign global_rw[word] = value_q & FIELD_MASK;
    end else begin : g_none
      assign global_rw[word] = '0;
    end
  end

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye_rw
    for (genvar word = 0; word < EYE_REG_WORDS; word++) begin : g_word
      localparam logic [31:0] FIELD_MASK = EYE_RW_MASK[word];

      if (FIELD_MASK != '0) begin : g_stored
        logic        word_write;
        logic [31:0] value_q;

        assign word_write = eye_write && (access_q.eye == 1'(eye)) &&
            (access_q.word[4:0] == 5'(word));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            value_q <= '0;
          end else if (word_write) begin
            value_q <= merge_write(value_q, FIELD_MASK, strobe_mask, apb_pwdata);
          end
        end

        assign eye_rw[eye][word] = value_q & FIELD_MASK;
      end else begin : g_none
        assign eye_rw[eye][word] = '0;
      end
    end
  end

  // ===========================================================================
  // Staged pose and submission
  // ===========================================================================
  logic sub_aligned;

  function automatic bat_pose_t pose_from_words(logic [31:0] qw, logic [31:0] qx, logic [31:0] qy,
                                                logic [31:0] qz, logic [31:0] tx, logic [31:0] ty,
                                                logic [31:0] tz);
    bat_pose_t pose;
    pose.qw = qw;
    pose.qx = qx;
    pose.qy = qy;
    pose.qz = qz;
    pose.tx = tx;
    pose.ty = ty;
    pose.tz = tz;
    return pose;
  endfunction

  assign pose_staged.pose = pose_from_words(
      global_rw[WORD_POSE_QW],
      global_rw[WORD_POSE_QW+1],
      global_rw[WORD_POSE_QW+2],
      global_rw[WORD_POSE_QW+3],
      global_rw[WORD_POSE_QW+4],
      global_rw[WORD_POSE_QW+5],
      global_rw[WORD_POSE_QW+6]
  );
  assign pose_staged.timestamp = {global_rw[WORD_POSE_TIME_HI], global_rw[WORD_POSE_TIME_LO]};

  assign sub_staged.id = global_rw[WORD_SUB_ID][SUB_ID_W-1:0];
  assign sub_staged.format = bat_format_e'(global_rw[WORD_SUB_FORMAT][1:0]);
  assign sub_staged.width = global_rw[WORD_SUB_WIDTH][TEXEL_W-1:0];
  assign sub_staged.height = global_rw[WORD_SUB_HEIGHT][TEXEL_W-1:0];
  assign sub_staged.pitch = global_rw[WORD_SUB_PITCH][23:0];
  assign sub_staged.base[0] = {
    global_rw[WORD_SUB_BASE0_HI][AXI_ADDR_W-33:0], global_rw[WORD_SUB_BASE0_LO]
  };
  assign sub_staged.base[1] = {
    global_rw[WORD_SUB_BASE1_HI][AXI_ADDR_W-33:0], global_rw[WORD_SUB_BASE1_LO]
  };
  assign sub_staged.render_pose = pose_from_words(
      global_rw[WORD_SUB_QW],
      global_rw[WORD_SUB_QW+1],
      global_rw[WORD_SUB_QW+2],
      global_rw[WORD_SUB_QW+3],
      global_rw[WORD_SUB_QW+4],
      global_rw[WORD_SUB_QW+5],
      global_rw[WORD_SUB_QW+6]
  );

  // RGBA16F tiles are 128 bytes, so that format needs one more zero bit
  logic [6:0] align_bits;

  assign align_bits = sub_staged.base[0][6:0] | sub_staged.base[1][6:0] | sub_staged.pitch[6:0];
  assign sub_aligned = (align_bits[5:0] == '0) &&
      ((sub_staged.format != FMT_RGBA16F) || !align_bits[6]);

  // ===========================================================================
  // Retire FIFO pop
  // ===========================================================================
  // Only a read that returned a valid ID pops it
  assign retire_pop = apb_read_fire && (access_q.region == REGION_GLOBAL) &&
      (access_q.word == 6'(WORD_RETIRE_ID)) && apb_rdata_q[31];

  // ===========================================================================
  // Staged configuration
  // ===========================================================================
  always_comb begin
    frame_cfg_staged.enable            = global_rw[WORD_CTRL][0];
    frame_cfg_staged.active_width      = global_rw[WORD_ACTIVE_WIDTH][XPOS_W-1:0];
    frame_cfg_staged.active_height     = global_rw[WORD_ACTIVE_HEIGHT][LINE_W-1:0];
    frame_cfg_staged.first_active_line = global_rw[WORD_FIRST_ACTIVE][FRAME_LINE_W-1:0];
    frame_cfg_staged.frame_lead        = global_rw[WORD_FRAME_LEAD];
    frame_cfg_staged.slice_lines       = global_rw[WORD_SLICE_LINES][7:0];
    frame_cfg_staged.latch_lead        = global_rw[WORD_LATCH_LEAD];
    frame_cfg_staged.latch_lead0       = global_rw[WORD_LATCH_LEAD0];
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      frame_cfg_staged.border_color[eye] = eye_rw[eye][EYE_WORD_BORDER_COLOR][PIXEL_W-1:0];
      frame_cfg_staged.fade_gain[eye]    = eye_rw[eye][EYE_WORD_FADE_GAIN][19:0];
    end
  end

  always_comb begin
    for (int axis = 0; axis < 3; axis++) begin
      slice_cfg_staged.plane_normal[axis] = global_rw[WORD_PLANE_NX+axis];
    end
    slice_cfg_staged.plane_inv_dist = global_rw[WORD_PLANE_INV_DIST];
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      slice_cfg_staged.eye[eye].src_fx = eye_rw[eye][EYE_WORD_SRC_FX];
      slice_cfg_staged.eye[eye].src_fy = eye_rw[eye][EYE_WORD_SRC_FY];
      slice_cfg_staged.eye[eye].src_cx = eye_rw[eye][EYE_WORD_SRC_CX];
      slice_cfg_staged.eye[eye].src_cy = eye_rw[eye][EYE_WORD_SRC_CY];
      for (int axis = 0; axis < 3; axis++) begin
        slice_cfg_staged.eye[eye].eye_offset[axis] = eye_rw[eye][EYE_WORD_EYE_OFS_X+axis];
      end
      for (int entry = 0; entry < 9; entry++) begin
        slice_cfg_staged.eye[eye].kmesh_inv[entry] = eye_rw[eye][EYE_WORD_KMESH_00+entry];
      end
    end
  end

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_mesh
    bat_mesh_cfg_t mesh_staged;
    logic [1:0] cell_select;

    assign cell_select = eye_rw[eye][EYE_WORD_MESH_CELL][1:0];
    assign mesh_staged.base = {
      eye_rw[eye][EYE_WORD_MESH_BASE_HI][AXI_ADDR_W-33:0], eye_rw[eye][EYE_WORD_MESH_BASE_LO]
    };
    assign mesh_staged.stride = eye_rw[eye][EYE_WORD_MESH_STRIDE][23:0];
    assign mesh_staged.cell_log2_sel = (cell_select == 2'd3) ? 2'd2 : cell_select;

    assign mesh_cfg_staged[eye] = mesh_staged;
  end

  assign irq_enable = global_rw[WORD_IRQ_ENABLE][IRQ_W-1:0];

  // ===========================================================================
  // Time snapshot
  // ===========================================================================
  // A TIME_LO read keeps the upper half of the same value for TIME_HI.
  logic [31:0] time_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi_q <= '0;
    end else if (apb_capture && !apb_pwrite && (setup_decode.region == REGION_GLOBAL) &&
                 (setup_decode.word == 6'(WORD_TIME_LO)) && setup_decode.mapped) begin
      time_hi_q <= readback.time_base[63:32];
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [31:0] status_word;
  logic [31:0] global_word;

  always_comb begin
    status_word        = '0;
    status_word[0]     = readback.enable;
    status_word[1]     = readback.current_valid;
    status_word[4:2]   = readback.pending_count;
    status_word[11:8]  = readback.pose_count;
    status_word[15:12] = readback.retire_count;
    status_word[17:16] = readback.swap_pending;
    status_word[19:18] = readback.mesh_valid;
  end

  always_comb begin
    case (setup_decode.word)
      6'(WORD_ID): global_word = ID_VALUE;
      6'(WORD_STATUS): global_word = status_word;
      6'(WORD_IRQ_STATUS): global_word = 32'(readback.irq_status);
      6'(WORD_TIME_LO): global_word = readback.time_base[31:0];
      6'(WORD_TIME_HI): global_word = time_hi_q;
      6'(WORD_LINE_PERIOD): global_word = readback.line_period;
      6'(WORD_RETIRE_ID):
      global_word = {readback.retire_valid, 15'd0, readback.retire_valid ? readback.retire_id : '0};
      6'(WORD_CURRENT_ID):
      global_word = {
        readback.current_valid, 15'd0, readback.current_valid ? readback.current_id : '0
      };
      default: global_word = global_rw[setup_decode.word];
    endcase
  end

  always_comb begin
    setup_rdata = '0;
    if (setup_decode.mapped) begin
      case (setup_decode.region)
        REGION_GLOBAL: setup_rdata = global_word;
        REGION_EYE: setup_rdata = eye_rw[setup_decode.eye][setup_decode.word[4:0]];
        REGION_COUNTER: setup_rdata = counter_global_words[setup_decode.word[3:0]];
        REGION_EYE_COUNTER:
        setup_rdata = counter_eye_words[setup_decode.eye][setup_decode.word[3:0]];
        default: setup_rdata = '0;
      endcase
    end
  end

  assign setup_error = !setup_decode.mapped || (apb_pwrite && (setup_decode.region == REGION_GLOBAL)
      && (setup_decode.word == 6'(WORD_SUB_SUBMIT)) && !sub_aligned);

  // Protection type is accepted and not checked
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
