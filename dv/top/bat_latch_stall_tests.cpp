// =============================================================================
// bat_latch_stall_tests.cpp: seeded latch measurement under output stalls
// =============================================================================

#include "bat_latch_stall_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iterator>
#include <map>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

// ===========================================================================
// Run constants
// ===========================================================================
constexpr uint32_t PANEL_WIDTH = 32;
constexpr uint32_t PANEL_HEIGHT = 48;
constexpr uint32_t LATCH_PLACES = 4;
constexpr uint64_t HOMOGRAPHY_SPACING = 105;
constexpr uint64_t READ_LATENCY = 8;
constexpr uint64_t REGISTER_GUARD = 24;
constexpr uint64_t NEVER = ~0ull;
constexpr size_t BRANCH_LIMIT = 16;

// A line start this close to the last beat of the line ahead may find that
// line sent or not, because the engine sees the pulse three cycles after the
// port does
constexpr uint64_t START_BEFORE = 2;
constexpr uint64_t START_AFTER = 3;

// A latch this close to its slice's first beat may be measured or not
constexpr uint64_t LATCH_NEAR = 2;

// ===========================================================================
// Port log
// ===========================================================================
struct Pulse {
  uint64_t cycle = 0;
  bool vsync = false;
};

struct Access {
  uint64_t cycle = 0;  // access phase, the cycle in which a read completes
  bool write = false;
  uint32_t addr = 0;
  uint32_t value = 0;
};

struct PortLog {
  std::vector<Pulse> pulses;
  std::vector<uint64_t> first_beats;  // left eye
  std::vector<uint64_t> last_beats;
  std::vector<uint32_t> line_counts;  // display's lines since tuser at each first beat
  std::vector<Access> accesses;
};

// ===========================================================================
// Port watch
// ===========================================================================
// APB transfers step the bench without the test, so the display pulses of
// their cycles are replayed from its counters and the left-eye beats placed
// from the beat count. An access without wait states takes two cycles, which
// places every beat exactly.
class PortWatch {
 public:
  PortWatch(Bench& bench, PortLog& log, uint32_t line_beats)
      : bench_(bench), log_(log), line_beats_(line_beats) {}

  void step(bool force_vsync = false) {
    const Snapshot before = snapshot();
    if (force_vsync) bench_.display().force_vsync();
    bench_.step();
    follow(before, force_vsync);
  }

  void write(uint32_t addr, uint32_t value) {
    const Snapshot before = snapshot();
    bench_.check(bench_.apb().write(addr, value), "APB write to " + hex(addr) + " failed");
    finish(before, true, addr, value);
  }

  uint32_t read(uint32_t addr) {
    const Snapshot before = snapshot();
    uint32_t value = 0;
    bench_.check(bench_.apb().read(addr, value), "APB read of " + hex(addr) + " failed");
    finish(before, false, addr, value);
    return value;
  }

 private:
  struct Snapshot {
    uint64_t cycle;
    uint64_t beats;
    uint32_t line;
    uint32_t line_cycle;
  };

  Snapshot snapshot() const {
    const Display& display = bench_.display();
    return {bench_.cycle(), display.beats(0), display.display_line(), display.line_cycle()};
  }

  void finish(const Snapshot& before, bool write, uint32_t addr, uint32_t value) {
    bench_.check(bench_.apb().last_wait_cycles() == 0,
                 "APB access to " + hex(addr) + " took a wait state");
    follow(before, false);
    log_.accesses.push_back({bench_.cycle() - 1, write, addr, value});
  }

  void follow(const Snapshot& before, bool forced) {
    const Display& display = bench_.display();
    const PanelTiming& timing = display.timing();
    const uint64_t cycles = bench_.cycle() - before.cycle;

    // Pulses from the display counters
    uint32_t line = before.line;
    uint32_t line_cycle = before.line_cycle;
    for (uint64_t i = 0; i < cycles; ++i) {
      if (i == 0 && forced) {
        line = 0;
        line_cycle = 0;
      }
      if (line_cycle == 0) log_.pulses.push_back({before.cycle + i, line == 0});
      if (++line_cycle == timing.line_cycles) {
        line_cycle = 0;
        if (++line == timing.frame_lines) line = 0;
      }
    }
    if (line != display.display_line() || line_cycle != display.line_cycle()) {
      bench_.fail("display counters not followed at cycle " + std::to_string(bench_.cycle()));
    }

    // Left-eye beats
    const uint64_t beats = display.beats(0) - before.beats;
    if (beats == cycles) {
      for (uint64_t i = 0; i < cycles; ++i) add_beat(before.cycle + i);
    } else if (beats == 1) {
      add_beat(display.last_beat_cycle(0));
    } else if (beats != 0) {
      bench_.fail("beats of an APB access cannot be placed");
    }
  }

  void add_beat(uint64_t cycle) {
    const uint64_t position = beat_count_ % line_beats_;
    if (position == 0) log_.first_beats.push_back(cycle);
    if (position + 1 == line_beats_) log_.last_beats.push_back(cycle);
    ++beat_count_;
  }

  Bench& bench_;
  PortLog& log_;
  uint64_t line_beats_;
  uint64_t beat_count_ = 0;
};

// ===========================================================================
// Frame registers
// ===========================================================================
struct LatchConfig {
  uint32_t slice_lines = 8;
  uint32_t lead0 = 0;
  uint32_t lead = 0;
};

uint32_t slice_count(uint32_t height, uint32_t slice_lines) {
  return (height + slice_lines - 1) / slice_lines;
}

// Latch cycles of one frame, before any frame start cuts them
std::vector<uint64_t> latch_cycles(uint64_t vsync, uint64_t period, uint32_t first_active,
                                   uint32_t height, const LatchConfig& config) {
  std::vector<uint64_t> cycles;
  const uint32_t slices = slice_count(height, config.slice_lines);
  for (uint32_t slice = 0; slice < slices; ++slice) {
    const uint32_t lead = slice == 0 ? config.lead0 : config.lead;
    uint64_t cycle = vsync + latch_delay(first_active, slice, config.slice_lines,
                                         uint32_t(period), lead);
    if (!cycles.empty()) cycle = std::max(cycle, cycles.back() + HOMOGRAPHY_SPACING);
    cycles.push_back(cycle);
  }
  return cycles;
}

// ===========================================================================
// Reference model of the measurement
// ===========================================================================
struct LineId {
  uint32_t frame = 0;
  uint32_t line = 0;
  bool operator<(const LineId& other) const {
    return frame != other.frame ? frame < other.frame : line < other.line;
  }
};

enum class Outcome { PENDING, MEASURED, UNMEASURED, UNDECIDED };

struct SliceResult {
  Outcome outcome = Outcome::PENDING;
  uint32_t value = 0;
  uint64_t beat = 0;
  std::string reason;
  bool operator==(const SliceResult& other) const {
    return outcome == other.outcome && value == other.value && beat == other.beat;
  }
};

struct LatchRecord {
  uint32_t frame = 0;
  uint32_t slice = 0;
  uint32_t line = 0;
  uint64_t cycle = 0;
  bool near_frame_start = false;
};

struct FrameRecord {
  uint64_t vsync = 0;
  uint64_t period = 0;
  bool early = false;
  LatchConfig config;
};

using Values = std::set<uint32_t>;

// One reading of the line starts. A start near the last beat of the line
// ahead forks the reading, and the line counts the display sees after each
// tuser remove the readings that do not match the stream.
struct Branch {
  enum class Place { WAITING, MAYBE, LATE };
  struct Entry {
    size_t record;
    Place place;
  };
  struct Change {
    uint64_t cycle;
    Values last;
    Values max;
  };

  std::vector<LineId> accepted;
  std::map<LineId, size_t> accepted_index;
  std::map<uint32_t, uint32_t> lines_of_frame;
  int64_t frame = -1;
  uint32_t display_line = 0;
  size_t beats_done = 0;
  std::vector<Entry> entries;
  std::vector<Change> history{{0, {0}, {0}}};
  std::vector<std::pair<uint64_t, uint32_t>> measurements;
  std::vector<SliceResult> results;
  std::vector<Values> reads;
  std::set<size_t> crossed;  // slices waiting while a line of an earlier frame was taken
  uint32_t waited = 0;
  uint32_t ignored = 0;
  uint32_t old_lines = 0;
  bool alive = true;
  std::string death;
};

class MeasureModel {
 public:
  MeasureModel(const PortLog& log, const LatchConfig& initial, uint32_t first_active,
               uint32_t height)
      : log_(log), first_active_(first_active), height_(height) {
    frames_from_log(initial);
    latches_from_frames();
    for (size_t i = 0; i < log_.accesses.size(); ++i) {
      const Access& access = log_.accesses[i];
      if (!access.write && (access.addr == BAT_LATCH_LAST_OFFSET ||
                            access.addr == BAT_LATCH_MAX_OFFSET)) {
        read_index_[i] = reads_.size();
        reads_.push_back(i);
      }
    }
  }

  void run();

  const std::vector<FrameRecord>& frames() const { return frames_; }
  const std::vector<LatchRecord>& latches() const { return latches_; }
  const std::vector<size_t>& reads() const { return reads_; }
  const std::vector<Branch>& branches() const { return branches_; }
  const std::vector<std::string>& deaths() const { return deaths_; }
  uint32_t forks() const { return forks_; }
  std::string setup_error() const { return setup_error_; }

  // Combined over the readings left at the end
  Values read_values(size_t read) const {
    Values all;
    for (const Branch& branch : branches_) {
      all.insert(branch.reads[read].begin(), branch.reads[read].end());
    }
    return all;
  }
  SliceResult slice_result(size_t record) const {
    SliceResult result = branches_.front().results[record];
    for (const Branch& branch : branches_) {
      if (!(branch.results[record] == result)) {
        SliceResult undecided;
        undecided.outcome = Outcome::UNDECIDED;
        undecided.reason = "readings of the line starts differ";
        return undecided;
      }
    }
    return result;
  }

 private:
  enum class Kind { PULSE, LATCH, BEAT, ACCESS };
  struct Event {
    uint64_t cycle;
    Kind kind;
    size_t index;
    bool operator<(const Event& other) const {
      return cycle != other.cycle ? cycle < other.cycle : kind < other.kind;
    }
  };

  void frames_from_log(const LatchConfig& initial);
  void latches_from_frames();

  void vsync(Branch& branch, size_t frame);
  int line_start(const Branch& branch, uint64_t cycle) const;
  void accept(Branch& branch, bool take);
  void latch(Branch& branch, size_t record);
  void first_beat(Branch& branch, size_t beat);
  void clear(Branch& branch, uint64_t cycle);
  void read(Branch& branch, size_t access);

  void kill(Branch& branch, const std::string& why) {
    if (!branch.alive) return;
    branch.alive = false;
    branch.death = why;
  }
  void set_result(Branch& branch, size_t record, Outcome outcome, const std::string& reason,
                  uint32_t value = 0, uint64_t beat = 0) {
    SliceResult& result = branch.results[record];
    if (result.outcome == Outcome::UNDECIDED) return;
    result.outcome = outcome;
    result.reason = reason;
    result.value = value;
    result.beat = beat;
  }
  void measure(Branch& branch, uint64_t cycle, uint32_t value, bool decided);
  uint64_t last_beat(size_t line) const {
    return line < log_.last_beats.size() ? log_.last_beats[line] : NEVER;
  }

  const PortLog& log_;
  uint32_t first_active_;
  uint32_t height_;
  std::vector<FrameRecord> frames_;
  std::vector<LatchRecord> latches_;
  std::vector<size_t> reads_;
  std::map<size_t, size_t> read_index_;
  std::vector<Branch> branches_;
  std::vector<std::string> deaths_;
  uint32_t forks_ = 0;
  size_t pulse_ = 0;
  std::string setup_error_;
};

// ---------------------------------------------------------------------------
// Frames and latches from the log
// ---------------------------------------------------------------------------
void MeasureModel::frames_from_log(const LatchConfig& initial) {
  LatchConfig written = initial;
  size_t next_access = 0;
  uint32_t starts_since_vsync = 0;
  bool frame_open = false;
  for (size_t i = 0; i < log_.pulses.size(); ++i) {
    const Pulse& pulse = log_.pulses[i];
    if (!pulse.vsync) {
      ++starts_since_vsync;
      continue;
    }

    // Frame registers written before the frame start, none near it
    while (next_access < log_.accesses.size() &&
           log_.accesses[next_access].cycle <= pulse.cycle + 2) {
      const Access& access = log_.accesses[next_access++];
      if (!access.write) continue;
      const bool frame_register = access.addr == BAT_SLICE_LINES_OFFSET ||
                                  access.addr == BAT_LATCH_LEAD0_OFFSET ||
                                  access.addr == BAT_LATCH_LEAD_OFFSET;
      if (frame_register && access.cycle + 2 >= pulse.cycle) {
        setup_error_ = "frame register written in cycle " + std::to_string(access.cycle) +
                       ", next to the vsync in cycle " + std::to_string(pulse.cycle);
      }
      if (access.addr == BAT_SLICE_LINES_OFFSET) written.slice_lines = access.value;
      if (access.addr == BAT_LATCH_LEAD0_OFFSET) written.lead0 = access.value;
      if (access.addr == BAT_LATCH_LEAD_OFFSET) written.lead = access.value;
    }

    FrameRecord frame;
    frame.vsync = pulse.cycle;
    frame.period = i >= 2 ? log_.pulses[i - 1].cycle - log_.pulses[i - 2].cycle : 0;
    frame.early = frame_open && starts_since_vsync + 1 < first_active_ + height_;
    frame.config = written;
    frames_.push_back(frame);
    frame_open = true;
    starts_since_vsync = 0;
  }
}

void MeasureModel::latches_from_frames() {
  uint64_t log_end = 0;
  if (!log_.accesses.empty()) log_end = std::max(log_end, log_.accesses.back().cycle);
  if (!log_.pulses.empty()) log_end = std::max(log_end, log_.pulses.back().cycle);
  for (size_t f = 0; f < frames_.size(); ++f) {
    const FrameRecord& frame = frames_[f];
    const uint64_t next = f + 1 < frames_.size() ? frames_[f + 1].vsync : NEVER;
    const std::vector<uint64_t> cycles =
        latch_cycles(frame.vsync, frame.period, first_active_, height_, frame.config);
    for (uint32_t slice = 0; slice < cycles.size(); ++slice) {
      const uint64_t cycle = cycles[slice];
      if (next != NEVER && cycle > next + 2) break;
      if (next == NEVER && cycle > log_end) break;
      LatchRecord record;
      record.frame = uint32_t(f);
      record.slice = slice;
      record.line = slice * frame.config.slice_lines;
      record.cycle = cycle;
      record.near_frame_start = next != NEVER && cycle + 2 >= next;
      latches_.push_back(record);
    }
  }
}

// ---------------------------------------------------------------------------
// Events
// ---------------------------------------------------------------------------
void MeasureModel::run() {
  std::vector<Event> events;
  for (size_t i = 0; i < log_.pulses.size(); ++i) {
    events.push_back({log_.pulses[i].cycle, Kind::PULSE, i});
  }
  for (size_t i = 0; i < latches_.size(); ++i) {
    events.push_back({latches_[i].cycle, Kind::LATCH, i});
  }
  for (size_t i = 0; i < log_.first_beats.size(); ++i) {
    events.push_back({log_.first_beats[i], Kind::BEAT, i});
  }
  for (size_t i = 0; i < log_.accesses.size(); ++i) {
    events.push_back({log_.accesses[i].cycle, Kind::ACCESS, i});
  }
  std::stable_sort(events.begin(), events.end());

  Branch first;
  first.results.assign(latches_.size(), SliceResult());
  first.reads.assign(reads_.size(), Values());
  branches_.push_back(first);
  size_t frame = 0;

  for (const Event& event : events) {
    if (event.kind == Kind::PULSE && log_.pulses[event.index].vsync) {
      for (Branch& branch : branches_) vsync(branch, frame);
      ++frame;
    } else if (event.kind == Kind::PULSE) {
      pulse_ = event.index;
      std::vector<Branch> forked;
      for (Branch& branch : branches_) {
        if (!branch.alive) continue;
        const int decision = line_start(branch, event.cycle);
        if (decision == 2) {
          Branch other = branch;
          accept(branch, true);
          accept(other, false);
          forked.push_back(other);
          ++forks_;
        } else if (decision >= 0) {
          accept(branch, decision == 1);
        } else {
          ++branch.display_line;
        }
      }
      for (Branch& branch : forked) branches_.push_back(branch);
    } else if (event.kind == Kind::LATCH) {
      for (Branch& branch : branches_) latch(branch, event.index);
    } else if (event.kind == Kind::BEAT) {
      for (Branch& branch : branches_) first_beat(branch, event.index);
    } else {
      const Access& access = log_.accesses[event.index];
      for (Branch& branch : branches_) {
        if (access.write && access.addr == BAT_COUNTER_CLEAR_OFFSET &&
            (access.value & BAT_COUNTER_CLEAR_CLEAR_MASK)) {
          clear(branch, access.cycle);
        } else if (read_index_.count(event.index)) {
          read(branch, event.index);
        }
      }
    }

    // Readings that the stream has ruled out
    std::vector<Branch> alive;
    for (Branch& branch : branches_) {
      if (branch.alive) {
        alive.push_back(std::move(branch));
      } else {
        deaths_.push_back(branch.death);
      }
    }
    branches_ = std::move(alive);
    if (branches_.empty() || branches_.size() > BRANCH_LIMIT) return;
  }

  // Every accepted line must have been sent by the end of the run
  std::vector<Branch> complete;
  for (Branch& branch : branches_) {
    if (branch.accepted.size() == log_.first_beats.size()) {
      complete.push_back(std::move(branch));
    } else {
      deaths_.push_back("the reading accepts " + std::to_string(branch.accepted.size()) +
                        " lines and the stream sent " +
                        std::to_string(log_.first_beats.size()));
    }
  }
  branches_ = std::move(complete);
}

void MeasureModel::vsync(Branch& branch, size_t frame) {
  if (!branch.alive) return;
  const bool early = frames_[frame].early;

  // Line waiting behind an unsent line is dropped by an early vsync
  if (early && branch.frame >= 0) {
    const size_t lines = branch.accepted.size();
    size_t unsent = 0;
    for (size_t line = lines > 3 ? lines - 3 : 0; line < lines; ++line) {
      if (last_beat(line) >= frames_[frame].vsync) ++unsent;
    }
    if (unsent == 2) {
      branch.accepted_index.erase(branch.accepted.back());
      branch.accepted.pop_back();
    }
  }

  // Places of the frame before
  std::vector<Branch::Entry> kept;
  for (const Branch::Entry& entry : branch.entries) {
    const LatchRecord& record = latches_[entry.record];
    if (entry.place == Branch::Place::LATE) {
      kept.push_back(entry);
      continue;
    }
    auto found = branch.accepted_index.find({record.frame, record.line});
    const bool pending = found != branch.accepted_index.end() && found->second >= branch.beats_done;
    if (pending) {
      kept.push_back({entry.record, Branch::Place::MAYBE});
      set_result(branch, entry.record, Outcome::UNDECIDED,
                 "first line sent after the next frame start");
    } else {
      set_result(branch, entry.record, Outcome::UNMEASURED, "first line never sent");
    }
  }
  branch.entries = kept;
  branch.frame = int64_t(frame);
  branch.display_line = 0;
}

// Returns -1 for no active line, 0 ignored, 1 accepted, 2 undecided
int MeasureModel::line_start(const Branch& branch, uint64_t cycle) const {
  const uint32_t display_line = branch.display_line + 1;
  if (branch.frame < 0 || display_line < first_active_ ||
      display_line >= first_active_ + height_) {
    return -1;
  }
  uint32_t sure = 0, unsure = 0;
  const size_t lines = branch.accepted.size();
  for (size_t line = lines > 3 ? lines - 3 : 0; line < lines; ++line) {
    const uint64_t end = last_beat(line);
    if (end != NEVER && end + START_BEFORE < cycle) continue;
    if (end == NEVER || end > cycle + START_AFTER) {
      ++sure;
    } else {
      ++unsure;
    }
  }
  const bool can_take = sure < 2;
  const bool can_ignore = sure + unsure >= 2;
  if (can_take && can_ignore) return 2;
  return can_take ? 1 : 0;
}

void MeasureModel::accept(Branch& branch, bool take) {
  ++branch.display_line;
  const size_t lines = branch.accepted.size();
  bool busy = false;
  for (size_t line = lines > 3 ? lines - 3 : 0; line < lines; ++line) {
    busy = busy || last_beat(line) >= log_.pulses[pulse_].cycle;
  }
  branch.waited += take && busy ? 1 : 0;
  branch.ignored += take ? 0 : 1;
  if (!take) return;
  const LineId id{uint32_t(branch.frame), branch.display_line - first_active_};
  branch.accepted_index[id] = branch.accepted.size();
  branch.accepted.push_back(id);
}

void MeasureModel::latch(Branch& branch, size_t record_index) {
  if (!branch.alive) return;
  const LatchRecord& record = latches_[record_index];
  if (branch.frame != int64_t(record.frame)) {
    set_result(branch, record_index, Outcome::UNDECIDED, "latch at the next frame start");
    return;
  }
  if (record.near_frame_start) {
    branch.entries.push_back({record_index, Branch::Place::MAYBE});
    set_result(branch, record_index, Outcome::UNDECIDED, "latch at the next frame start");
    return;
  }

  // First beat of the slice already taken or close
  auto found = branch.accepted_index.find({record.frame, record.line});
  if (found != branch.accepted_index.end() && found->second < log_.first_beats.size()) {
    const uint64_t beat = log_.first_beats[found->second];
    if (beat + LATCH_NEAR < record.cycle) {
      branch.entries.push_back({record_index, Branch::Place::LATE});
      set_result(branch, record_index, Outcome::UNMEASURED, "latch after its first beat");
      return;
    }
    if (beat <= record.cycle + LATCH_NEAR) {
      branch.entries.push_back({record_index, Branch::Place::MAYBE});
      set_result(branch, record_index, Outcome::UNDECIDED, "latch next to its first beat");
      return;
    }
  }

  // Four places
  uint32_t waiting = 0, maybe = 0;
  for (const Branch::Entry& entry : branch.entries) {
    (entry.place == Branch::Place::WAITING ? waiting : maybe)++;
  }
  if (waiting >= LATCH_PLACES) {
    set_result(branch, record_index, Outcome::UNMEASURED, "four latches waiting");
  } else if (waiting + maybe >= LATCH_PLACES) {
    branch.entries.push_back({record_index, Branch::Place::MAYBE});
    set_result(branch, record_index, Outcome::UNDECIDED, "free place undecided");
  } else {
    branch.entries.push_back({record_index, Branch::Place::WAITING});
  }
}

void MeasureModel::first_beat(Branch& branch, size_t beat) {
  if (!branch.alive) return;
  if (beat >= branch.accepted.size()) {
    kill(branch, "first beat " + std::to_string(beat) + " of a line the reading did not accept");
    return;
  }
  const LineId id = branch.accepted[beat];
  const uint64_t cycle = log_.first_beats[beat];
  uint32_t& before = branch.lines_of_frame[id.frame];
  if (beat >= log_.line_counts.size() || log_.line_counts[beat] != before) {
    kill(branch, "first beat " + std::to_string(beat) + " (frame " + std::to_string(id.frame) +
                     " line " + std::to_string(id.line) + ") is line " +
                     (beat < log_.line_counts.size() ? std::to_string(log_.line_counts[beat])
                                                     : std::string("?")) +
                     " after tuser, the reading gives " + std::to_string(before));
    return;
  }
  ++before;
  branch.beats_done = beat + 1;
  if (int64_t(id.frame) < branch.frame) {
    ++branch.old_lines;
    for (const Branch::Entry& entry : branch.entries) {
      if (latches_[entry.record].frame > id.frame) branch.crossed.insert(entry.record);
    }
  }

  std::vector<Branch::Entry> kept;
  for (const Branch::Entry& entry : branch.entries) {
    const LatchRecord& record = latches_[entry.record];
    if (entry.place == Branch::Place::LATE) {
      const bool later =
          id.frame > record.frame || (id.frame == record.frame && id.line > record.line);
      if (!later) kept.push_back(entry);
      continue;
    }
    if (id.frame == record.frame && id.line == record.line) {
      const uint32_t value = uint32_t(cycle - record.cycle + 1);
      const bool decided = entry.place == Branch::Place::WAITING;
      if (decided) set_result(branch, entry.record, Outcome::MEASURED, "", value, cycle);
      measure(branch, cycle, value, decided);
    } else if (id.frame == record.frame && id.line > record.line) {
      set_result(branch, entry.record, Outcome::UNMEASURED, "first line never sent");
    } else {
      kept.push_back(entry);
    }
  }
  branch.entries = kept;
}

void MeasureModel::measure(Branch& branch, uint64_t cycle, uint32_t value, bool decided) {
  Branch::Change change = branch.history.back();
  change.cycle = cycle;
  Values max;
  for (uint32_t old : change.max) max.insert(std::max(old, value));
  if (decided) {
    change.last = {value};
    change.max = max;
  } else {
    change.last.insert(value);
    change.max.insert(max.begin(), max.end());
  }
  branch.history.push_back(change);
  branch.measurements.push_back({cycle, value});
}

void MeasureModel::clear(Branch& branch, uint64_t cycle) {
  if (!branch.alive) return;
  Branch::Change change{cycle, {0}, {0}};

  // A measurement in the eight cycles before the clear may land after it
  for (const auto& measured : branch.measurements) {
    if (measured.first + READ_LATENCY > cycle && measured.first <= cycle) {
      change.last.insert(measured.second);
      change.max.insert(measured.second);
    }
  }
  branch.history.push_back(change);
}

void MeasureModel::read(Branch& branch, size_t access_index) {
  if (!branch.alive) return;
  const Access& access = log_.accesses[access_index];
  const bool last = access.addr == BAT_LATCH_LAST_OFFSET;
  Values values;
  size_t seen = 0;
  for (size_t i = 0; i < branch.history.size(); ++i) {
    if (branch.history[i].cycle + READ_LATENCY <= access.cycle) seen = i;
  }
  for (size_t i = seen; i < branch.history.size(); ++i) {
    const Branch::Change& change = branch.history[i];
    if (i != seen && (change.cycle + READ_LATENCY <= access.cycle || change.cycle > access.cycle)) {
      continue;
    }
    const Values& chosen = last ? change.last : change.max;
    values.insert(chosen.begin(), chosen.end());
  }
  branch.reads[read_index_.at(access_index)] = values;
}

// ===========================================================================
// Stimulus
// ===========================================================================
struct Hold {
  uint64_t start;
  uint64_t end;
};

enum class ActionKind { READ, WRITE };

struct Action {
  ActionKind kind;
  uint32_t addr;
  uint32_t value;
  bool frame_register;
};

class LatchStallRun {
 public:
  LatchStallRun(Bench& bench, Scenario sc, uint64_t seed, uint32_t frames)
      : bench_(bench), sc_(sc), rng_(seed * 7001 + 17), frames_(frames) {}

  void run();

 private:
  uint64_t uniform(uint64_t low, uint64_t high) {
    if (high <= low) return low;
    return std::uniform_int_distribution<uint64_t>(low, high)(rng_);
  }
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

  void setup();
  void plan_frame(size_t pulse);
  LatchConfig draw_config();
  void add_hold(uint64_t start, uint64_t end, uint64_t limit);
  void loop_step();
  void do_action(const Action& action);
  void check(const MeasureModel& model);

  Bench& bench_;
  Scenario sc_;
  std::mt19937_64 rng_;
  uint32_t frames_;
  PortLog log_;
  PortWatch* watch_ = nullptr;

  uint32_t first_active_ = 0;
  uint32_t height_ = 0;
  uint32_t period_ = 0;
  uint32_t frame_lines_ = 0;
  uint32_t line_beats_ = 0;
  uint64_t drain_ = 0;
  bool buffer_in_use_ = false;

  LatchConfig initial_;
  LatchConfig written_;
  LatchConfig in_effect_;
  std::vector<Hold> holds_;
  std::multimap<uint64_t, Action> actions_;
  uint64_t force_at_ = 0;
  uint64_t line0_start_ = 0;
  uint64_t line0_free_ = 0;
  uint32_t stretched_period_ = 0;
  bool stretched_ = false;
  uint64_t next_vsync_ = 0;
  uint64_t last_vsync_ = 0;
  uint64_t end_cycle_ = NEVER;
  uint32_t frame_ = 0;
  uint32_t early_planned_ = 0;
  Access end_latches_;
  Access end_restarts_;
  size_t pulses_seen_ = 0;
  size_t beats_seen_ = 0;
};

// ---------------------------------------------------------------------------
// Panel and programming
// ---------------------------------------------------------------------------
void LatchStallRun::setup() {
  line_beats_ = PANEL_WIDTH / BAT_PIX_PER_CLK;
  first_active_ = uint32_t(uniform(2, 5));
  height_ = PANEL_HEIGHT;
  period_ = uint32_t(4 * line_beats_ + 60 + uniform(0, 60));
  frame_lines_ = first_active_ + height_ + uint32_t(uniform(1, 3));

  // Two full lines of beats clear before every line 0 start, so that line 0
  // is never ignored and every frame carries its tuser
  drain_ = 4 * line_beats_ + 80;

  PanelTiming& timing = sc_.timing;
  timing.active_width = PANEL_WIDTH;
  timing.active_height = height_;
  timing.first_active_line = first_active_;
  timing.frame_lines = frame_lines_;
  timing.line_cycles = period_;
  timing.pix_per_clk = BAT_PIX_PER_CLK;
  timing.rate_num = 90;
  timing.rate_den = 100;
  timing.stall_percent = 2;
  timing.stall_max = 8;
  sc_.frame_lead = 0;
  initial_ = draw_config();
  sc_.slice_lines = initial_.slice_lines;
  sc_.latch_lead0 = initial_.lead0;
  sc_.latch_lead = initial_.lead;
  written_ = initial_;
  in_effect_ = initial_;

  // No eye renders, so no slice is held and every latch falls on its cycle
  buffer_in_use_ = chance(0.5);
  bench_.build(sc_);
  bench_.release_reset();
  bench_.steps(4);
  bench_.program(buffer_in_use_, buffer_in_use_ ? 0 : 3);
  bench_.start_display();
  bench_.set_watchdog(uint64_t(frames_ + 3) * frame_lines_ * 3 * period_ + 20000);
  std::printf("panel: %u beats a line, period %u, first active %u, %u lines a frame, %s\n",
              line_beats_, period_, first_active_, frame_lines_,
              buffer_in_use_ ? "buffer in use without a mesh" : "no buffer");
}

LatchConfig LatchStallRun::draw_config() {
  static const uint32_t slice_choices[] = {8, 8, 8, 12, 16, 16, 20, 24, 32, 48, 64, 128};
  LatchConfig config;
  config.slice_lines = slice_choices[uniform(0, std::size(slice_choices) - 1)];
  const uint64_t line0 = uint64_t(first_active_) * period_;
  config.lead0 = uint32_t(chance(0.4) ? line0 + uniform(0, 2 * period_) : uniform(0, line0));
  if (chance(0.35)) {
    const uint64_t chained = uniform(2, 6);
    config.lead = uint32_t((first_active_ + chained * config.slice_lines) * period_ +
                           uniform(0, period_));
  } else {
    config.lead = uint32_t(uniform(0, uint64_t(first_active_ + config.slice_lines) * period_));
  }
  return config;
}

// ---------------------------------------------------------------------------
// Frame plan
// ---------------------------------------------------------------------------
void LatchStallRun::add_hold(uint64_t start, uint64_t end, uint64_t limit) {
  end = std::min(end, limit);
  if (start < line0_free_ && end > line0_start_) start = line0_free_;
  if (end > start) holds_.push_back({start, end});
}

void LatchStallRun::plan_frame(size_t pulse) {
  const uint64_t vsync = log_.pulses[pulse].cycle;
  last_vsync_ = vsync;
  in_effect_ = written_;
  const uint64_t period = period_;
  const uint64_t line0 = vsync + first_active_ * period;
  next_vsync_ = vsync + uint64_t(frame_lines_) * period;
  std::string plan;

  if (frame_ >= frames_) {
    end_cycle_ = vsync + uint64_t(first_active_ + height_) * period + 2 * line_beats_ + 60;
    std::printf("frame %u: vsync %llu, quiet\n", frame_, (unsigned long long)vsync);
    return;
  }

  // Early vsync away from every latch of the frame, or a long last line before
  // the vsync, which moves the next frame's latches against its lines
  bool early = false;
  const size_t holds_before = holds_.size();
  line0_start_ = 0;
  line0_free_ = 0;
  if (frame_ + 1 < frames_ && chance(0.2)) {
    const std::vector<Pulse>& pulses = log_.pulses;
    const uint64_t held_period =
        pulse >= 2 ? pulses[pulse - 1].cycle - pulses[pulse - 2].cycle : 0;
    const std::vector<uint64_t> latches =
        latch_cycles(vsync, held_period, first_active_, height_, in_effect_);
    uint64_t cut = 0;
    for (int attempt = 0; attempt < 20 && cut == 0; ++attempt) {
      uint64_t line = uniform(1, first_active_ + height_ - 2);
      if (line >= first_active_ && line < first_active_ + 2) line = first_active_ + 2;
      cut = vsync + line * period + uniform(16, period - 16);
      for (uint64_t latch : latches) {
        if (cut + 8 >= latch && cut <= latch + 8) cut = 0;
      }
    }
    if (cut != 0) {
      // Line 0 is sent whole before a cut after it. A line 0 held across an
      // early vsync is sent with tuser after the new frame start, and the
      // display model and the top checker take that for a second frame.
      if (cut > line0) {
        line0_start_ = line0;
        line0_free_ = line0 + 2 * period;
      }
      force_at_ = cut;
      next_vsync_ = cut;
      early = true;
      ++early_planned_;
      plan += " early vsync at +" + std::to_string(cut - vsync);
    }
  }
  if (!early && chance(0.25)) {
    stretched_period_ = uint32_t(uniform(std::max<uint64_t>(period / 2, 2 * line_beats_ + 20),
                                         2 * period));
    next_vsync_ += stretched_period_ - period;
    plan += " line before last " + std::to_string(stretched_period_) + " cycles";
  }
  const uint64_t end = next_vsync_;
  const uint64_t limit = end + first_active_ * period - drain_;

  // Held line sent across the vsync
  if (chance(0.7)) {
    const uint64_t anchor = early ? end : vsync + uint64_t(first_active_ + height_ - 1) * period;
    const uint64_t start = std::max(line0, anchor + line_beats_ - uniform(0, 2 * period));
    const uint64_t stop =
        end - period / 2 + uniform(0, first_active_ * period - drain_ + period / 2);
    add_hold(start, stop, limit);
  }

  // Held lines within the frame, long enough to make starts wait or be ignored
  if (chance(0.5)) {
    const uint64_t start = uniform(line0, end - period);
    add_hold(start, start + uniform(period / 2, 3 * period), limit);
  }
  for (uint64_t count = uniform(0, 4); count > 0; --count) {
    const uint64_t start = uniform(line0, end);
    add_hold(start, start + uniform(1, 2 * line_beats_), limit);
  }

  // Counter clear, often one line period before the vsync
  if (chance(0.6)) {
    const uint64_t at = chance(0.4) ? end - period - period / 4 + uniform(0, period / 2)
                                    : uniform(vsync + 1, end - 1);
    actions_.insert({at, {ActionKind::WRITE, BAT_COUNTER_CLEAR_OFFSET,
                          BAT_COUNTER_CLEAR_CLEAR_MASK, false}});
    plan += " clear at +" + std::to_string(at - vsync);
  }

  // Frame registers of the next frame
  if (frame_ + 1 < frames_ && chance(0.8)) {
    const LatchConfig next = draw_config();
    const uint64_t at = uniform(vsync + REGISTER_GUARD + 16, end - REGISTER_GUARD - 16);
    actions_.insert({at, {ActionKind::WRITE, BAT_SLICE_LINES_OFFSET, next.slice_lines, true}});
    actions_.insert({at, {ActionKind::WRITE, BAT_LATCH_LEAD0_OFFSET, next.lead0, true}});
    actions_.insert({at, {ActionKind::WRITE, BAT_LATCH_LEAD_OFFSET, next.lead, true}});
  }

  // Reads at random points
  for (int count = 0; count < 3; ++count) {
    actions_.insert({uniform(vsync, end), {ActionKind::READ,
                                           count % 2 ? BAT_LATCH_MAX_OFFSET : BAT_LATCH_LAST_OFFSET,
                                           0, false}});
  }

  std::printf("frame %u: vsync %llu, S %u, lead0 %u, lead %u%s, holds", frame_,
              (unsigned long long)vsync, in_effect_.slice_lines, in_effect_.lead0,
              in_effect_.lead, plan.c_str());
  for (size_t i = holds_before; i < holds_.size(); ++i) {
    std::printf(" +%llu..+%llu", (unsigned long long)(holds_[i].start - vsync),
                (unsigned long long)(holds_[i].end - vsync));
  }
  std::printf("\n");
}

// ---------------------------------------------------------------------------
// Clock loop
// ---------------------------------------------------------------------------
void LatchStallRun::do_action(const Action& action) {
  if (action.kind == ActionKind::READ) {
    watch_->read(action.addr);
    return;
  }

  // Frame registers keep clear of both frame starts
  if (action.frame_register) {
    const uint64_t now = bench_.cycle();
    if (now < last_vsync_ + REGISTER_GUARD || now + REGISTER_GUARD > next_vsync_) return;
    written_.slice_lines =
        action.addr == BAT_SLICE_LINES_OFFSET ? action.value : written_.slice_lines;
    written_.lead0 = action.addr == BAT_LATCH_LEAD0_OFFSET ? action.value : written_.lead0;
    written_.lead = action.addr == BAT_LATCH_LEAD_OFFSET ? action.value : written_.lead;
  }
  watch_->write(action.addr, action.value);
}

void LatchStallRun::loop_step() {
  Display& display = bench_.display();

  // New vsyncs plan their frame, new first beats get their reads
  while (pulses_seen_ < log_.pulses.size()) {
    const size_t pulse = pulses_seen_++;
    if (!log_.pulses[pulse].vsync) continue;
    display.expect_restart();
    plan_frame(pulse);
    ++frame_;
  }
  while (beats_seen_ < log_.first_beats.size()) {
    const uint64_t beat = log_.first_beats[beats_seen_++];
    const uint64_t at = beat + READ_LATENCY + uniform(0, line_beats_);
    actions_.insert({at, {ActionKind::READ, BAT_LATCH_LAST_OFFSET, 0, false}});
    actions_.insert({at, {ActionKind::READ, BAT_LATCH_MAX_OFFSET, 0, false}});
  }

  // Long line before the last, back to the panel period after it
  const uint32_t line = display.display_line();
  if (stretched_period_ != 0 && !stretched_ && line == frame_lines_ - 2 &&
      display.line_cycle() >= 1 && display.line_cycle() < 10) {
    PanelTiming timing = display.timing();
    timing.line_cycles = stretched_period_;
    display.configure(timing);
    stretched_ = true;
  } else if (stretched_ && line == frame_lines_ - 1 && display.line_cycle() >= 1) {
    PanelTiming timing = display.timing();
    timing.line_cycles = period_;
    display.configure(timing);
    stretched_ = false;
    stretched_period_ = 0;
  }

  // Holds, then a forced vsync, a due access or one clock
  const uint64_t now = bench_.cycle();
  bool hold = false;
  for (const Hold& entry : holds_) hold = hold || (now >= entry.start && now < entry.end);
  display.set_hold(hold);

  if (force_at_ != 0 && now >= force_at_) {
    force_at_ = 0;
    watch_->step(true);
    return;
  }
  const bool force_close = force_at_ != 0 && now + 3 >= force_at_;
  if (!force_close && !actions_.empty() && actions_.begin()->first <= now) {
    const Action action = actions_.begin()->second;
    actions_.erase(actions_.begin());
    do_action(action);
    return;
  }
  watch_->step();
}

void LatchStallRun::run() {
  setup();
  PortWatch watch(bench_, log_, line_beats_);
  watch_ = &watch;
  if (bench_.display().beats(0) != 0) bench_.fail("beats sent before the display started");
  while (bench_.cycle() < end_cycle_) loop_step();
  bench_.display().set_hold(false);

  // Counters at the end
  const uint32_t last = watch.read(BAT_LATCH_LAST_OFFSET);
  const uint32_t max = watch.read(BAT_LATCH_MAX_OFFSET);
  const uint32_t latches = watch.read(BAT_LATCHES_OFFSET);
  end_latches_ = log_.accesses.back();
  const uint32_t restarts = watch.read(BAT_FRAME_RESTARTS_OFFSET);
  end_restarts_ = log_.accesses.back();
  const uint32_t timing_errors = watch.read(BAT_TIMING_ERRORS_OFFSET);
  watch_ = nullptr;
  std::printf("end: LATCH_LAST %u, LATCH_MAX %u, LATCHES %u, FRAME_RESTARTS %u, "
              "TIMING_ERRORS %u\n",
              last, max, latches, restarts, timing_errors);

  for (const LineBeat& beat : bench_.display().first_beats(0)) {
    log_.line_counts.push_back(beat.line);
  }
  MeasureModel model(log_, initial_, first_active_, height_);
  model.run();
  check(model);
}

// ===========================================================================
// Comparison
// ===========================================================================
const char* outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::MEASURED:
      return "measured";
    case Outcome::UNMEASURED:
      return "not measured";
    case Outcome::UNDECIDED:
      return "undecided";
    default:
      return "pending";
  }
}

void LatchStallRun::check(const MeasureModel& model) {
  for (const auto& text : bench_.display().violations()) bench_.check(false, text);
  for (const auto& text : bench_.mem().violations()) bench_.check(false, text);
  bench_.check(bench_.mem().bursts() == 0, "a read was issued while no eye renders");
  if (!model.setup_error().empty()) bench_.fail(model.setup_error());
  bench_.check(log_.line_counts.size() == log_.first_beats.size(),
               "the display recorded " + std::to_string(log_.line_counts.size()) +
                   " first beats, the port watch " + std::to_string(log_.first_beats.size()));

  // The line starts must have one reading that matches the stream
  std::printf("line model: %u forks, %zu readings left\n", model.forks(),
              model.branches().size());
  if (model.branches().empty() || model.branches().size() > BRANCH_LIMIT) {
    for (const std::string& death : model.deaths()) std::printf("  ruled out: %s\n", death.c_str());
    bench_.fail(model.branches().empty() ? "no reading of the line starts matches the stream"
                                         : "too many readings of the line starts");
  }

  const Branch& reading = model.branches().front();
  std::printf("line starts: %u waited, %u ignored, %u lines sent after the next frame start\n",
              reading.waited, reading.ignored, reading.old_lines);

  // Slices
  const std::vector<LatchRecord>& latches = model.latches();
  const std::vector<FrameRecord>& frames = model.frames();
  std::map<Outcome, uint32_t> outcomes;
  for (size_t i = 0; i < latches.size(); ++i) {
    const LatchRecord& record = latches[i];
    SliceResult result = model.slice_result(i);
    if (result.outcome == Outcome::PENDING) {
      result.outcome = Outcome::UNMEASURED;
      result.reason = "first line not sent by the end";
    }
    ++outcomes[result.outcome];
    const uint64_t vsync = frames[record.frame].vsync;
    std::printf("frame %u slice %u: latch +%llu, %s", record.frame, record.slice,
                (unsigned long long)(record.cycle - vsync), outcome_name(result.outcome));
    const char* crossed = reading.crossed.count(i) ? ", waited across an old line" : "";
    if (result.outcome == Outcome::MEASURED) {
      std::printf(" %u at beat +%llu%s\n", result.value, (unsigned long long)(result.beat - vsync),
                  crossed);
    } else {
      std::printf(" (%s)%s\n", result.reason.c_str(), crossed);
    }
  }

  // Reads, each named by the slice measured last before it
  std::vector<std::pair<uint64_t, size_t>> measured;
  for (size_t i = 0; i < latches.size(); ++i) {
    const SliceResult result = model.slice_result(i);
    if (result.outcome == Outcome::MEASURED) measured.push_back({result.beat, i});
  }
  std::sort(measured.begin(), measured.end());
  uint32_t compared = 0, skipped = 0, mismatches = 0;
  uint32_t slices_passed = 0, slices_failed = 0, slices_skipped = 0;
  size_t next_slice = 0;
  for (size_t i = 0; i < model.reads().size(); ++i) {
    const Access& access = log_.accesses[model.reads()[i]];
    const Values values = model.read_values(i);
    const bool last = access.addr == BAT_LATCH_LAST_OFFSET;
    const bool decided = values.size() == 1;
    const bool match = decided && access.value == *values.begin();
    (decided ? compared : skipped)++;

    // First LATCH_LAST read after a measured slice's first beat
    while (last && next_slice < measured.size() &&
           measured[next_slice].first + READ_LATENCY <= access.cycle) {
      const bool first_after = next_slice + 1 == measured.size() ||
                               measured[next_slice + 1].first + READ_LATENCY > access.cycle;
      if (first_after) (!decided ? slices_skipped : match ? slices_passed : slices_failed)++;
      ++next_slice;
    }
    if (!decided || match) continue;

    ++mismatches;
    size_t frame = 0;
    while (frame + 1 < frames.size() && frames[frame + 1].vsync <= access.cycle) ++frame;
    std::string text = std::string(last ? "LATCH_LAST" : "LATCH_MAX") + " read in cycle " +
                       std::to_string(access.cycle) + " (frame " + std::to_string(frame) + " +" +
                       std::to_string(access.cycle - frames[frame].vsync) + ") is " +
                       std::to_string(access.value) + ", expected " +
                       std::to_string(*values.begin());
    size_t before = measured.size();
    for (size_t m = 0; m < measured.size(); ++m) {
      if (measured[m].first + READ_LATENCY <= access.cycle) before = m;
    }
    if (before < measured.size()) {
      const LatchRecord& record = latches[measured[before].second];
      text += ", after frame " + std::to_string(record.frame) + " slice " +
              std::to_string(record.slice);
      if (reading.crossed.count(measured[before].second)) {
        text += ", which waited across an old line";
      }
    }
    if (mismatches <= 12) {
      bench_.check(false, text);
    } else if (mismatches <= 40) {
      std::printf("mismatch: %s\n", text.c_str());
    }
  }
  bench_.check(mismatches <= 12, std::to_string(mismatches) + " reads differ from the model");

  const uint32_t undecided = outcomes[Outcome::UNDECIDED];
  std::printf("slices: %zu latches, %u measured, %u not measured, %u skipped as undecided, "
              "%zu waited across an old line\n",
              latches.size(), outcomes[Outcome::MEASURED], outcomes[Outcome::UNMEASURED],
              undecided, reading.crossed.size());
  std::printf("reads: %u compared, %u skipped as undecided, %u mismatches\n", compared, skipped,
              mismatches);
  std::printf("measured slices by the read after their first beat: %u agree, %u differ, "
              "%u skipped as undecided\n",
              slices_passed, slices_failed, slices_skipped);
  bench_.check(outcomes[Outcome::MEASURED] > 0, "no slice was measured");
  bench_.check(compared > 0, "no read was compared");

  // Latches and early vsyncs since the last clear
  uint64_t cleared = 0;
  for (const Access& access : log_.accesses) {
    if (access.write && access.addr == BAT_COUNTER_CLEAR_OFFSET) cleared = access.cycle;
  }
  uint32_t early = 0, early_since = 0, latches_since = 0;
  bool early_near = false, latch_near = false;
  for (const FrameRecord& frame : frames) {
    early += frame.early ? 1 : 0;
    if (!frame.early) continue;
    early_since += frame.vsync > cleared ? 1 : 0;
    early_near =
        early_near || (frame.vsync + READ_LATENCY >= cleared && frame.vsync <= cleared + 2);
  }
  for (const LatchRecord& record : latches) {
    latches_since += record.cycle > cleared ? 1 : 0;
    latch_near = latch_near || record.near_frame_start ||
                 (record.cycle + READ_LATENCY >= cleared && record.cycle <= cleared + 2) ||
                 record.cycle + 2 * READ_LATENCY > end_latches_.cycle;
  }
  bench_.check(early == early_planned_, "the model found " + std::to_string(early) +
                                            " early vsyncs, " + std::to_string(early_planned_) +
                                            " were forced");
  if (early_near) {
    std::printf("FRAME_RESTARTS not compared, an early vsync meets the last clear\n");
  } else {
    bench_.check(end_restarts_.value == early_since,
                 "FRAME_RESTARTS is " + std::to_string(end_restarts_.value) + ", expected " +
                     std::to_string(early_since));
  }
  if (latch_near) {
    std::printf("LATCHES not compared, a latch meets the last clear or a frame start\n");
  } else {
    bench_.check(end_latches_.value == latches_since,
                 "LATCHES is " + std::to_string(end_latches_.value) + ", expected " +
                     std::to_string(latches_since));
  }
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_latch_stall_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                          int argc, char** argv) {
  if (test != "latch_stall") return false;
  uint32_t frames = 10;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+frames=", 8) == 0) frames = uint32_t(std::atoi(argv[i] + 8));
  }
  LatchStallRun run(bench, scenario, seed, frames);
  run.run();
  return true;
}

}  // namespace bat
