// =============================================================================
// bat_bench.cpp: bat_top testbench core
// =============================================================================

#include "bat_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <type_traits>
#include <utility>

#include "bat_regs.h"

namespace bat {

namespace {

// ===========================================================================
// Port access for any Verilator width
// ===========================================================================
template <typename T>
uint32_t pixel_of(const T& data, int index) {
  return uint32_t((uint64_t(data) >> (30 * index)) & 0x3FFFFFFFu);
}

template <std::size_t N>
uint32_t pixel_of(const VlWide<N>& data, int index) {
  uint32_t value = 0;
  for (int bit = 0; bit < 30; ++bit) {
    uint32_t position = uint32_t(30 * index + bit);
    value |= ((data[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// The compile-time pixel count must match the build's PIX_PER_CLK
using VideoData = std::remove_reference_t<decltype(std::declval<Vtb>().vid0_tdata)>;
static_assert(sizeof(VideoData) * 8 >= 30 * BAT_PIX_PER_CLK &&
                  sizeof(VideoData) * 8 < 30 * BAT_PIX_PER_CLK + 32,
              "BAT_PIX_PER_CLK differs from the width of vid0_tdata");

uint32_t q16(double value) { return uint32_t(int32_t(std::llround(value * 65536.0))); }
uint32_t q24(double value) { return uint32_t(int32_t(std::llround(value * 16777216.0))); }

// Pose turned about its view axis, quaternions in Q30
bat_pose_t rolled(const bat_pose_t& pose, double degrees) {
  const double one = double(1 << 30);
  double w = pose.q[0] / one, x = pose.q[1] / one, y = pose.q[2] / one, z = pose.q[3] / one;
  double c = std::cos(degrees * M_PI / 360.0), s = std::sin(degrees * M_PI / 360.0);
  double turned[4] = {w * c - z * s, x * c + y * s, y * c - x * s, z * c + w * s};
  bat_pose_t result = pose;
  for (int i = 0; i < 4; ++i) result.q[i] = int32_t(std::llround(turned[i] * one));
  return result;
}

}  // namespace

// ===========================================================================
// Construction
// ===========================================================================
Bench::Bench(const std::string& test, uint64_t seed, int argc, char** argv)
    : test_(test),
      context_(new VerilatedContext),
      mem_(seed * 7919 + 1),
      display_(seed * 104729 + 2),
      apb_(apb_pins_, [this]() { step(); }),
      model_([this](uint64_t addr) { return mem_.read8(addr); }) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Vtb(context_.get()));

  const char* cases_arg = context_->commandArgsPlusMatch("cases=");
  std::string cases = "dv/tests/cases";
  if (cases_arg != nullptr && *cases_arg) cases = std::string(cases_arg).substr(7);
  if (!load_poses(cases + "/poses.txt", pose_set_)) fail("cannot read " + cases + "/poses.txt");
  if (!load_meshes(cases + "/meshes.txt", mesh_set_)) fail("cannot read " + cases + "/meshes.txt");

  // Reset asserts on a falling edge of rst_n, as it does in hardware. Flops
  // behind the synchronizer that power up with the synchronized reset already
  // low see no edge and clear only at the first clock, so assertions are held
  // off for that one edge.
  context_->assertOn(false);
  top_->rst_n = 1;
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  steps(8);
}

Bench::~Bench() {
  if (top_) top_->final();
}

// ===========================================================================
// Clock
// ===========================================================================
void Bench::drive_inputs() {
  mem_.drive(axi_);
  display_.drive(vsync_, line_start_, video_);

  top_->apb_psel = apb_pins_.psel;
  top_->apb_penable = apb_pins_.penable;
  top_->apb_pwrite = apb_pins_.pwrite;
  top_->apb_paddr = apb_pins_.paddr;
  top_->apb_pwdata = apb_pins_.pwdata;
  top_->apb_pstrb = apb_pins_.pstrb;
  top_->apb_pprot = apb_pins_.pprot;

  top_->axi_arready = axi_.arready;
  top_->axi_rvalid = axi_.rvalid;
  top_->axi_rid = axi_.rid;
  top_->axi_rresp = axi_.rresp;
  top_->axi_rlast = axi_.rlast;
  for (int word = 0; word < 16; ++word) {
    const uint8_t* bytes = axi_.rdata + 4 * word;
    top_->axi_rdata[word] = uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 |
                            uint32_t(bytes[2]) << 16 | uint32_t(bytes[3]) << 24;
  }

  top_->vid0_tready = video_[0].tready;
  top_->vid1_tready = video_[1].tready;
  top_->disp_vsync = vsync_;
  top_->disp_line_start = line_start_;
}

void Bench::read_outputs() {
  axi_.arvalid = top_->axi_arvalid;
  axi_.arid = top_->axi_arid;
  axi_.araddr = top_->axi_araddr;
  axi_.arlen = top_->axi_arlen;
  axi_.arsize = top_->axi_arsize;
  axi_.arburst = top_->axi_arburst;
  axi_.arcache = top_->axi_arcache;
  axi_.arprot = top_->axi_arprot;
  axi_.arlock = top_->axi_arlock;
  axi_.arqos = top_->axi_arqos;
  axi_.rready = top_->axi_rready;

  apb_pins_.prdata = top_->apb_prdata;
  apb_pins_.pready = top_->apb_pready;
  apb_pins_.pslverr = top_->apb_pslverr;

  video_[0].tvalid = top_->vid0_tvalid;
  video_[0].tuser = top_->vid0_tuser;
  video_[0].tlast = top_->vid0_tlast;
  video_[1].tvalid = top_->vid1_tvalid;
  video_[1].tuser = top_->vid1_tuser;
  video_[1].tlast = top_->vid1_tlast;
  for (int p = 0; p < BAT_PIX_PER_CLK; ++p) {
    video_[0].pixel[p] = pixel_of(top_->vid0_tdata, p);
    video_[1].pixel[p] = pixel_of(top_->vid1_tdata, p);
  }
}

void Bench::step() {
  drive_inputs();
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  read_outputs();

  // Ports stay quiet until the synchronized reset is released, from the first
  // clock on (see the constructor)
  bool quiet = (in_reset_ || cycle_ < reset_rise_cycle_ + 3) && cycle_ != 0;
  if (quiet) {
    if (axi_.arvalid || axi_.rready || video_[0].tvalid || video_[1].tvalid || top_->irq ||
        apb_pins_.pready) {
      std::string high;
      if (axi_.arvalid) high += " arvalid";
      if (axi_.rready) high += " rready";
      if (video_[0].tvalid) high += " vid0_tvalid";
      if (video_[1].tvalid) high += " vid1_tvalid";
      if (top_->irq) high += " irq";
      if (apb_pins_.pready) high += " pready";
      check(false, "cycle " + std::to_string(cycle_) + ":" + high + " high during reset");
    }
  }

  // AXI4-Stream hold rules
  for (int eye = 0; eye < Display::EYES; ++eye) {
    if (video_waiting_[eye]) {
      const VideoPins& held = video_hold_[eye];
      bool same = video_[eye].tvalid && video_[eye].tuser == held.tuser &&
                  video_[eye].tlast == held.tlast;
      for (int p = 0; p < BAT_PIX_PER_CLK; ++p) same = same && video_[eye].pixel[p] == held.pixel[p];
      if (!same) {
        check(false, "cycle " + std::to_string(cycle_) + " eye " + std::to_string(eye) +
                         ": stream beat changed or dropped before tready");
      }
    }
    video_waiting_[eye] = !in_reset_ && video_[eye].tvalid && !video_[eye].tready;
    video_hold_[eye] = video_[eye];
  }

  // AR constants
  if (axi_.arvalid && (axi_.arcache != 3 || axi_.arprot != 0 || axi_.arlock || axi_.arqos != 0)) {
    check(false, "cycle " + std::to_string(cycle_) + ": ARCACHE, ARPROT, ARLOCK or ARQOS not fixed");
  }

  // Nothing is transferred in reset, which the quiet check above enforces
  apb_.sample();
  if (in_reset_) {
    AxiPins idle_axi = axi_;
    idle_axi.arvalid = false;
    idle_axi.rready = false;
    VideoPins idle_video[Display::EYES] = {video_[0], video_[1]};
    idle_video[0].tvalid = false;
    idle_video[1].tvalid = false;
    mem_.sample(idle_axi);
    display_.sample(idle_video);
  } else {
    mem_.sample(axi_);
    display_.sample(video_);
  }
  bool line_end[Display::EYES];
  for (int eye = 0; eye < Display::EYES; ++eye) {
    line_end[eye] = !in_reset_ && video_[eye].tvalid && video_[eye].tready && video_[eye].tlast;
  }
  for (BandModel* model : band_models_) model->step(cycle_, vsync_, line_start_, line_end);

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (cycle_ == 0) context_->assertOn(true);
  ++cycle_;

  if (context_->gotError()) fail("assertion or $error in the design");
  if (context_->gotFinish()) fail("$finish or $stop in the design");
  if (watchdog_limit_ != 0 && cycle_ > watchdog_limit_) fail("cycle watchdog expired");
  if (errors_.size() > 40) fail("too many errors");
}

// ===========================================================================
// Reset
// ===========================================================================
void Bench::assert_reset() {
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  mem_.reset();
  display_.set_running(false);
  display_.reset_stream_state();
  apb_pins_ = ApbPins();
  for (bool& waiting : video_waiting_) waiting = false;
}

void Bench::release_reset() {
  top_->rst_n = 1;
  in_reset_ = false;
  reset_rise_cycle_ = cycle_;
}

// ===========================================================================
// Registers
// ===========================================================================
void Bench::write_reg(uint32_t addr, uint32_t value) {
  if (!apb_.write(addr, value)) {
    check(false, "APB write to " + hex(addr) + " failed (PSLVERR or no PREADY)");
  }
}

uint32_t Bench::read_reg(uint32_t addr) {
  uint32_t value = 0;
  if (!apb_.read(addr, value)) {
    check(false, "APB read of " + hex(addr) + " failed (PSLVERR or no PREADY)");
  }
  return value;
}

void Bench::calibrate_time() {
  uint32_t low = read_reg(BAT_TIME_LO_OFFSET);
  uint32_t high = read_reg(BAT_TIME_HI_OFFSET);
  check(high == 0, "TIME_HI is not zero shortly after reset");
  // The read data was sampled at the edge that ended the access
  time_offset_ = (cycle_ - 1) - low;
}

// ===========================================================================
// Scenario setup
// ===========================================================================
void Bench::build(const Scenario& scenario) {
  scenario_ = scenario;
  mesh_swaps_.clear();
  const PanelTiming& timing = scenario.timing;
  FrameConfig& config = base_config_;
  config = FrameConfig();
  config.enable = true;
  config.active_width = timing.active_width;
  config.active_height = timing.active_height;
  config.slice_lines = scenario.slice_lines;
  config.pix_per_clk = BAT_PIX_PER_CLK;
  if (timing.pix_per_clk != BAT_PIX_PER_CLK) fail("panel timing has the wrong pixels per beat");

  // Buffers of both eyes
  EyeBuffer& buffer = config.buffer;
  buffer.valid = true;
  buffer.format = scenario.format;
  buffer.width = scenario.buffer_width;
  buffer.height = scenario.buffer_height;
  buffer.pitch = buffer_pitch(buffer.width, buffer.format, scenario.pad_tiles);
  buffer.base[0] = 0x1000000000ull + 0x40000ull;
  buffer.base[1] = 0x2000000000ull + 0x80000ull;
  buffer.render_pose = pose_set_[0];
  if (scenario.pose_mode == PoseMode::RENDER && scenario.eye[0].mesh == "identity") {
    // Identity pose keeps the identity warp exact
    buffer.render_pose = bat_pose_t{{1 << 30, 0, 0, 0}, {0, 0, 0}};
  }

  double focal = timing.active_width / 2.0;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const EyeScenario& es = scenario.eye[eye];
    if (scenario.write_buffers) {
      write_buffer(mem_, buffer.base[eye], buffer.pitch, buffer.format, buffer.width,
                   buffer.height, es.pattern, es.seed);
    }
    auto found = mesh_set_.find(es.mesh);
    if (found == mesh_set_.end()) fail("unknown mesh " + es.mesh);
    const MeshParams& params = found->second;

    EyeConfig& ec = config.eye[eye];
    ec.mesh_cell_log2 = params.cell_log2;
    ec.mesh_stride = mesh_stride(timing.active_width, params.cell_log2);
    ec.mesh_base = 0x3000000000ull + uint64_t(eye) * 0x100000ull;
    ec.mesh_valid = es.mesh_valid;
    write_mesh(mem_, ec.mesh_base, ec.mesh_stride, timing.active_width, timing.active_height,
               params, focal, timing.active_width / 2.0, timing.active_height / 2.0);
    ec.border_color = es.border_color;
    ec.fade_gain = es.fade_gain;

    // Source scale holds at the edge midpoints, where the mesh reaches its widest tangent
    bat_eye_geom_t& g = ec.geom;
    double edge_radial = 1.0 + params.k1 + params.k2;
    g.src_fx = int32_t(q16(focal * es.source_scale / edge_radial));
    g.src_fy = int32_t(q16(focal * es.source_scale / edge_radial));
    g.src_cx = int32_t(q16(buffer.width / 2.0 + es.shift_x));
    g.src_cy = int32_t(q16(buffer.height / 2.0 + es.shift_y));
    g.eye_ofs[0] = int32_t(q24(eye == 0 ? -0.032 : 0.032));
    g.eye_ofs[1] = 0;
    g.eye_ofs[2] = 0;
    for (int& k : g.kmesh) k = 0;
    g.kmesh[0] = 1 << 26;   // 2^-14 tangent per mesh unit
    g.kmesh[4] = 1 << 26;
    g.kmesh[8] = 1 << 28;   // 1.0
    g.plane_n[0] = 0;
    g.plane_n[1] = 0;
    g.plane_n[2] = 1 << 30;
    g.plane_inv_dist = int32_t(q24(0.5));
  }
  mem_.configure(scenario.memory);
}

void Bench::program(bool submit, uint32_t mesh_eyes) {
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    if (!(mesh_eyes >> eye & 1)) base_config_.eye[eye].mesh_valid = false;
  }
  if (!submit) base_config_.buffer.valid = false;
  const FrameConfig& config = base_config_;
  const Scenario& sc = scenario_;

  // Identification and reset values
  check(read_reg(BAT_ID_OFFSET) == BAT_ID_VALUE, "ID register mismatch");
  check(read_reg(BAT_CTRL_OFFSET) == 0, "CTRL not zero after reset");
  calibrate_time();

  // Frame registers
  write_reg(BAT_ACTIVE_WIDTH_OFFSET, config.active_width);
  write_reg(BAT_ACTIVE_HEIGHT_OFFSET, config.active_height);
  write_reg(BAT_FIRST_ACTIVE_OFFSET, sc.timing.first_active_line);
  write_reg(BAT_FRAME_LEAD_OFFSET, sc.frame_lead);
  write_reg(BAT_SLICE_LINES_OFFSET, sc.slice_lines);
  write_reg(BAT_LATCH_LEAD_OFFSET, sc.latch_lead);
  write_reg(BAT_LATCH_LEAD0_OFFSET, sc.latch_lead0);
  check(read_reg(BAT_ACTIVE_WIDTH_OFFSET) == config.active_width, "ACTIVE_WIDTH read-back");
  check(read_reg(BAT_SLICE_LINES_OFFSET) == sc.slice_lines, "SLICE_LINES read-back");

  // Plane, shared by the eyes
  const bat_eye_geom_t& g0 = config.eye[0].geom;
  write_reg(BAT_PLANE_NX_OFFSET, uint32_t(g0.plane_n[0]));
  write_reg(BAT_PLANE_NY_OFFSET, uint32_t(g0.plane_n[1]));
  write_reg(BAT_PLANE_NZ_OFFSET, uint32_t(g0.plane_n[2]));
  write_reg(BAT_PLANE_INV_DIST_OFFSET, uint32_t(g0.plane_inv_dist));

  // Per-eye geometry and mesh
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const EyeConfig& ec = config.eye[eye];
    const bat_eye_geom_t& g = ec.geom;
    write_reg(BAT_EYE_REG(eye, BAT_EYE_SRC_FX_OFFSET), uint32_t(g.src_fx));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_SRC_FY_OFFSET), uint32_t(g.src_fy));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_SRC_CX_OFFSET), uint32_t(g.src_cx));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_SRC_CY_OFFSET), uint32_t(g.src_cy));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_EYE_OFS_X_OFFSET), uint32_t(g.eye_ofs[0]));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_EYE_OFS_Y_OFFSET), uint32_t(g.eye_ofs[1]));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_EYE_OFS_Z_OFFSET), uint32_t(g.eye_ofs[2]));
    for (int row = 0; row < 3; ++row) {
      for (int column = 0; column < 3; ++column) {
        write_reg(BAT_EYE_REG(eye, BAT_EYE_KMESH_OFFSET(row, column)),
                  uint32_t(g.kmesh[row * 3 + column]));
      }
    }
    write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_LO_OFFSET), uint32_t(ec.mesh_base));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_HI_OFFSET), uint32_t(ec.mesh_base >> 32));
    write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_STRIDE_OFFSET), ec.mesh_stride);
    write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET), ec.mesh_cell_log2 - 4);
    if (ec.mesh_valid) {
      write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK);
    }
    write_reg(BAT_EYE_REG(eye, BAT_EYE_BORDER_COLOR_OFFSET), ec.border_color);
    write_reg(BAT_EYE_REG(eye, BAT_EYE_FADE_GAIN_OFFSET), ec.fade_gain);
  }

  // Submission
  const EyeBuffer& buffer = config.buffer;
  write_reg(BAT_SUB_ID_OFFSET, 0x1234);
  write_reg(BAT_SUB_FORMAT_OFFSET, buffer.format);
  write_reg(BAT_SUB_WIDTH_OFFSET, buffer.width);
  write_reg(BAT_SUB_HEIGHT_OFFSET, buffer.height);
  write_reg(BAT_SUB_PITCH_OFFSET, buffer.pitch);
  write_reg(BAT_SUB_BASE0_LO_OFFSET, uint32_t(buffer.base[0]));
  write_reg(BAT_SUB_BASE0_HI_OFFSET, uint32_t(buffer.base[0] >> 32));
  write_reg(BAT_SUB_BASE1_LO_OFFSET, uint32_t(buffer.base[1]));
  write_reg(BAT_SUB_BASE1_HI_OFFSET, uint32_t(buffer.base[1] >> 32));
  const uint32_t pose_regs[7] = {BAT_SUB_QW_OFFSET, BAT_SUB_QX_OFFSET, BAT_SUB_QY_OFFSET,
                                 BAT_SUB_QZ_OFFSET, BAT_SUB_TX_OFFSET, BAT_SUB_TY_OFFSET,
                                 BAT_SUB_TZ_OFFSET};
  for (int i = 0; i < 4; ++i) write_reg(pose_regs[i], uint32_t(buffer.render_pose.q[i]));
  for (int i = 0; i < 3; ++i) write_reg(pose_regs[4 + i], uint32_t(buffer.render_pose.t[i]));
  if (submit) {
    write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
    uint32_t status = read_reg(BAT_STATUS_OFFSET);
    check(((status & BAT_STATUS_SUB_PENDING_MASK) >> BAT_STATUS_SUB_PENDING_SHIFT) == 1,
          "STATUS does not show one pending submission");
  }

  // Interrupts and enable
  write_reg(BAT_IRQ_ENABLE_OFFSET, BAT_IRQ_ALL & ~BAT_IRQ_FRAME_START & ~BAT_IRQ_SUB_RETIRE);
  write_reg(BAT_CTRL_OFFSET, BAT_CTRL_ENABLE_MASK);
}

void Bench::start_display() {
  display_.configure(scenario_.timing);
  display_start_line_ = scenario_.timing.frame_lines - 4;
  display_.set_start_line(display_start_line_);
  display_.set_running(true);
  display_start_cycle_ = cycle_;
}

// ===========================================================================
// Pose schedule
// ===========================================================================
void Bench::schedule_poses(uint32_t frames, uint64_t first_vsync) {
  const PanelTiming& timing = scenario_.timing;
  uint32_t slices = (timing.active_height + scenario_.slice_lines - 1) / scenario_.slice_lines;
  uint64_t period = timing.line_cycles;
  uint64_t slice_cycles = uint64_t(scenario_.slice_lines) * period;
  frame_poses_.assign(frames, std::vector<bat_pose_t>(slices));
  pose_pushes_.clear();
  next_push_ = 0;
  uint32_t next_pose = scenario_.pose_first;
  for (uint32_t frame = 0; frame < frames; ++frame) {
    uint64_t vsync = first_vsync != 0
                         ? first_vsync + uint64_t(frame) * timing.frame_lines * period
                         : display_start_cycle_ + (uint64_t(timing.frame_lines - display_start_line_) +
                                                   uint64_t(frame) * timing.frame_lines) *
                                                      period;
    for (uint32_t slice = 0; slice < slices; ++slice) {
      bat_pose_t pose = base_config_.buffer.render_pose;
      if (scenario_.pose_mode == PoseMode::POSE_SET) {
        if (next_pose >= pose_set_.size()) next_pose = 1;
        pose = pose_set_[next_pose++];
      }
      if (scenario_.roll_degrees != 0.0) pose = rolled(pose, scenario_.roll_degrees);
      frame_poses_[frame][slice] = pose;
      uint32_t lead = slice == 0 ? scenario_.latch_lead0 : scenario_.latch_lead;
      uint64_t latch = vsync + latch_delay(timing.first_active_line, slice, scenario_.slice_lines,
                                           timing.line_cycles, lead);
      PosePush push;
      push.pose = pose;
      push.timestamp = latch - slice_cycles / 2 - time_offset_;
      push.push_time = latch - slice_cycles / 2 - 400;
      pose_pushes_.push_back(push);
    }
  }
}

void Bench::stage_pose(const bat_pose_t& pose, uint64_t timestamp) {
  stage_motion(pose);
  write_reg(BAT_POSE_TIME_LO_OFFSET, uint32_t(timestamp));
  write_reg(BAT_POSE_TIME_HI_OFFSET, uint32_t(timestamp >> 32));
}

void Bench::stage_motion(const bat_pose_t& pose) {
  write_reg(BAT_POSE_QW_OFFSET, uint32_t(pose.q[0]));
  write_reg(BAT_POSE_QX_OFFSET, uint32_t(pose.q[1]));
  write_reg(BAT_POSE_QY_OFFSET, uint32_t(pose.q[2]));
  write_reg(BAT_POSE_QZ_OFFSET, uint32_t(pose.q[3]));
  write_reg(BAT_POSE_TX_OFFSET, uint32_t(pose.t[0]));
  write_reg(BAT_POSE_TY_OFFSET, uint32_t(pose.t[1]));
  write_reg(BAT_POSE_TZ_OFFSET, uint32_t(pose.t[2]));
}

void Bench::service_poses() {
  while (next_push_ < pose_pushes_.size() && pose_pushes_[next_push_].push_time <= cycle_) {
    const PosePush& push = pose_pushes_[next_push_++];
    stage_pose(push.pose, push.timestamp);
    write_reg(BAT_POSE_PUSH_OFFSET, 1);
  }
}

// ===========================================================================
// Running
// ===========================================================================
void Bench::run_frames(uint32_t frames) {
  bool stopped = false;
  bool bytes_read = false;

  // FRAME_BYTES of frame 0 is the snapshot taken at the second frame start
  auto read_frame_bytes = [&]() {
    if (bytes_read || display_.vsync_count() < 2) return;
    bytes_read = true;

    // Cycles from the vsync pulse until the snapshot of eye 0 is visible, with
    // the first read set up after the frame-start cycle
    uint64_t vsync_cycle = cycle_ - 1;
    step();
    uint32_t first = read_reg(BAT_EYE_CNT_REG(0, BAT_EYE_FRAME_BYTES_LO_OFFSET));
    uint32_t polls = 0;
    while (first == 0 && polls++ < 32) {
      first = read_reg(BAT_EYE_CNT_REG(0, BAT_EYE_FRAME_BYTES_LO_OFFSET));
    }
    frame_bytes_latency_ = first != 0 ? uint32_t(cycle_ - 1 - vsync_cycle) : UINT32_MAX;
    std::printf("FRAME_BYTES snapshot of eye 0 seen %u cycles after the vsync pulse\n",
                frame_bytes_latency_);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      uint64_t low = read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET));
      uint64_t high = read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET));
      uint64_t bytes = high << 32 | low;
      EyeResult expected = model_frame(0).eye[eye];
      uint64_t unique = uint64_t(expected.tiles.size()) * expected.tile_bytes;
      double ratio = unique != 0 ? double(bytes) / double(unique) : 0.0;
      std::printf("overfetch eye %d frame 0: %llu bytes, %llu unique tile bytes, ratio %.3f\n",
                  eye, (unsigned long long)bytes, (unsigned long long)unique, ratio);
      check(bytes >= unique,
            "FRAME_BYTES below the unique tile bytes of eye " + std::to_string(eye));
      check(ratio <= 1.25, "overfetch above 1.25 on eye " + std::to_string(eye));
    }
  };

  while (display_.frames(0).size() < frames || display_.frames(1).size() < frames) {
    service_poses();
    if (!stopped && display_.vsync_count() >= frames) {
      stop_engine();
      stopped = true;
    }
    read_frame_bytes();
    step();
  }
  if (!stopped) stop_engine();

  // Let the disabling frame start, so counters hold the active frames only
  while (display_.vsync_count() < frames + 1) {
    read_frame_bytes();
    step();
  }
  read_frame_bytes();
  steps(64);
}

void Bench::stop_engine() { write_reg(BAT_CTRL_OFFSET, 0); }

void Bench::run_to_vsyncs(uint32_t vsyncs) {
  bool stopped = false;
  while (display_.vsync_count() < vsyncs) {
    service_poses();
    if (!stopped && display_.vsync_count() + 1 >= vsyncs) {
      stop_engine();
      stopped = true;
    }
    step();
  }
  steps(64);
}

void Bench::swap_mesh(int eye, const std::string& mesh, uint64_t base) {
  auto found = mesh_set_.find(mesh);
  if (found == mesh_set_.end()) fail("unknown mesh " + mesh);
  const PanelTiming& timing = scenario_.timing;
  MeshSwap swap;
  swap.eye = eye;
  swap.first_frame = uint32_t(display_.vsync_count());
  swap.config = base_config_.eye[eye];
  for (const auto& earlier : mesh_swaps_) {
    if (earlier.eye == eye) swap.config = earlier.config;
  }
  swap.config.mesh_base = base;
  swap.config.mesh_cell_log2 = found->second.cell_log2;
  swap.config.mesh_stride = mesh_stride(timing.active_width, found->second.cell_log2);
  write_mesh(mem_, base, swap.config.mesh_stride, timing.active_width, timing.active_height,
             found->second, timing.active_width / 2.0, timing.active_width / 2.0,
             timing.active_height / 2.0);
  write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_LO_OFFSET), uint32_t(base));
  write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_HI_OFFSET), uint32_t(base >> 32));
  write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_STRIDE_OFFSET), swap.config.mesh_stride);
  write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET), swap.config.mesh_cell_log2 - 4);
  write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK);
  if (uint32_t(display_.vsync_count()) != swap.first_frame) {
    fail("a frame started while the mesh swap was programmed");
  }
  mesh_swaps_.push_back(swap);
}

FrameConfig Bench::frame_config(uint32_t frame) const {
  FrameConfig config = base_config_;
  if (frame < frame_poses_.size()) config.slice_pose = frame_poses_[frame];
  for (const auto& swap : mesh_swaps_) {
    if (frame >= swap.first_frame) config.eye[swap.eye] = swap.config;
  }
  if (frame_adjust_) frame_adjust_(frame, config);
  return config;
}

// ===========================================================================
// Scoreboard
// ===========================================================================
uint32_t Bench::compare_frames(uint32_t first, uint32_t count, bool allow_error_tiles) {
  uint32_t total = 0;
  for (uint32_t frame = first; frame < first + count; ++frame) {
    FrameResult expected = model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (display_.frames(eye).size() <= frame) {
        check(false, "frame " + std::to_string(frame) + " of eye " + std::to_string(eye) +
                         " was not received");
        continue;
      }
      const Frame& seen = display_.frames(eye)[frame];
      const EyeResult& model = expected.eye[eye];
      uint32_t mismatches = 0;
      for (uint32_t y = 0; y < model.height; ++y) {
        for (uint32_t x = 0; x < model.width; ++x) {
          uint32_t want = model.at(x, y);
          uint32_t got = seen.at(x, y);
          bool ok = want == got;
          if (!ok && allow_error_tiles && !model.pixels_alt.empty()) {
            // Each channel may read the failed tile as border
            uint32_t alt = model.pixels_alt[size_t(y) * model.width + x];
            ok = true;
            for (int shift = 0; shift < 30; shift += 10) {
              uint32_t g = (got >> shift) & 1023;
              ok = ok && (g == ((want >> shift) & 1023) || g == ((alt >> shift) & 1023));
            }
          }
          if (ok) continue;
          if (mismatches < 8) {
            const ChannelSample& red = model.samples[(size_t(y) * model.width + x) * 3];
            char text[200];
            std::snprintf(text, sizeof text,
                          "frame %u eye %d pixel (%u, %u): expected 0x%08x seen 0x%08x "
                          "(red sample u %.3f v %.3f valid %d)",
                          frame, eye, x, y, want, got, red.u / 256.0, red.v / 256.0, red.valid);
            std::printf("mismatch %s\n", text);
          }
          ++mismatches;
        }
      }
      if (mismatches != 0) {
        check(false, std::to_string(mismatches) + " pixel mismatches in frame " +
                         std::to_string(frame) + " eye " + std::to_string(eye));
      }
      total += mismatches;
    }
  }
  return total;
}

void Bench::check_counters(uint32_t active_frames) {
  const PanelTiming& timing = scenario_.timing;
  uint32_t slices = (timing.active_height + scenario_.slice_lines - 1) / scenario_.slice_lines;
  auto expect = [&](uint32_t addr, uint64_t want, const char* name) {
    uint32_t got = read_reg(addr);
    if (got != want) {
      check(false, std::string(name) + " is " + std::to_string(got) + ", expected " +
                       std::to_string(want));
    }
  };

  expect(BAT_FRAMES_OFFSET, display_.vsync_count(), "FRAMES");
  expect(BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect(BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS");
  expect(BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect(BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect(BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  expect(BAT_LATCHES_OFFSET, uint64_t(active_frames) * slices, "LATCHES");
  uint32_t latch_max = read_reg(BAT_LATCH_MAX_OFFSET);
  std::printf("latch to first pixel: LATCH_MAX %u cycles\n", latch_max);
  check(latch_max != 0 && latch_max <= 10200, "LATCH_MAX outside 1 .. 10200 cycles");

  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint64_t stalls = 0;
    for (uint32_t frame = 0; frame < active_frames; ++frame) {
      stalls += model_frame(frame).eye[eye].step_stalls;
    }
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
           (prefix + "UNDERFLOW_LINES").c_str());
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
           (prefix + "ABANDONED_BANDS").c_str());
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET), stalls,
           (prefix + "STEP_STALLS").c_str());
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
           uint64_t(active_frames) * timing.active_height, (prefix + "LINES_SENT").c_str());
    std::printf("%sTAG_STALLS %u WALK_IDLE %u\n", prefix.c_str(),
                read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_TAG_STALLS_OFFSET)),
                read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET)));
  }
}

void Bench::check_protocol() {
  for (const auto& text : mem_.violations()) check(false, text);
  for (const auto& text : display_.violations()) check(false, text);
  check(mem_.bursts() > 0, "no AXI read was issued");
}

// ===========================================================================
// Verdict
// ===========================================================================
void Bench::check(bool condition, const std::string& text) {
  if (condition) return;
  std::printf("error: %s\n", text.c_str());
  errors_.push_back(text);
}

void Bench::fail(const std::string& text) {
  std::printf("error: %s\n", text.c_str());
  for (const auto& line : mem_.violations()) std::printf("  %s\n", line.c_str());
  for (const auto& line : display_.violations()) std::printf("  %s\n", line.c_str());
  std::printf("FAIL %s at cycle %llu: %s\n", test_.c_str(), (unsigned long long)cycle_,
              text.c_str());
  std::fflush(stdout);
  if (top_) top_->final();
  std::exit(1);
}

void Bench::pass() {
  if (!errors_.empty()) fail(std::to_string(errors_.size()) + " errors, first: " + errors_[0]);
  std::printf("PASS %s (%llu cycles, %llu AXI bursts)\n", test_.c_str(),
              (unsigned long long)cycle_, (unsigned long long)mem_.bursts());
  std::fflush(stdout);
}

}  // namespace bat
