// =============================================================================
// bat_check_band.cpp: lines sent per frame against the timing rules
// =============================================================================

#include <map>

#include "bat_band_model.h"
#include "bat_model_check.h"

namespace check {

namespace {

// =============================================================================
// Display
// =============================================================================
// The panel sends vsync pulses and line starts, and takes the last beat of
// each line at a cycle the case gives, the same on both streams.
struct Display {
  uint32_t period = 100;        // cycles per display line
  uint32_t lines = 50;          // display lines per frame, vsync line included
  uint32_t first_active = 10;
  uint32_t active_height = 32;
  uint32_t beats = 32;          // beats per active line
  std::map<uint64_t, bool> pulses;     // cycle, true for a vsync
  std::map<uint64_t, int> line_ends;   // cycle, count of lines ending

  // Bands whose completion waits for a cycle, as memory that holds their reads
  struct Hold {
    int eye;
    uint32_t frame, band;
    uint64_t release;
  };
  std::vector<Hold> holds;

  // Pulses of one frame from a vsync, cut at an early vsync when given
  void frame(uint64_t vsync, uint64_t stop = ~0ull) {
    pulses[vsync] = true;
    for (uint32_t line = 1; line < lines; line++)
      if (vsync + uint64_t(line) * period < stop) pulses[vsync + uint64_t(line) * period] = false;
  }

  uint64_t active_pulse(uint64_t vsync, uint32_t line) const {
    return vsync + uint64_t(first_active + line) * period;
  }

  uint64_t frame_cycles() const { return uint64_t(lines) * period; }

  // Last beat of a line sent from its start without a stall
  uint64_t line_end(uint64_t vsync, uint32_t line) const {
    return active_pulse(vsync, line) + 3 + beats;
  }

  // Every active line of a frame sent on time
  void send_frame(uint64_t vsync, uint32_t frame, std::vector<bat::SentLine>& expected) {
    for (uint32_t line = 0; line < active_height; line++) {
      line_ends[line_end(vsync, line)]++;
      expected.push_back({frame, line, false});
    }
  }

  // Whole frames one after another from the first vsync
  void send_frames(uint64_t start, uint32_t count, std::vector<bat::SentLine>& expected) {
    for (uint32_t index = 0; index < count; index++) {
      uint64_t vsync = start + index * frame_cycles();
      frame(vsync);
      send_frame(vsync, index, expected);
    }
  }
};

struct Outcome {
  std::vector<bat::SentLine> lines[2];
  bat::BandEyeCounts counts[2];
  uint32_t timing_errors = 0;
  uint32_t frame_restarts = 0;
};

Outcome run(const Display& display, uint32_t buffers, uint32_t fill_cycles, uint64_t end,
            uint32_t frame_lead) {
  bat::BandModelConfig config;
  config.active_height = display.active_height;
  config.first_active_line = display.first_active;
  config.line_beats = display.beats;
  config.band_buffers = buffers;
  config.slice_lines = 8;
  config.frame_lead = frame_lead;
  config.latch_lead = 6 * display.period;
  config.latch_lead0 = 6 * display.period;
  config.homography_cycles = 104;
  config.fill_cycles = fill_cycles;
  bat::BandModel model(config);
  for (const Display::Hold& hold : display.holds)
    model.hold_band(hold.eye, hold.frame, hold.band, hold.release);
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    auto pulse = display.pulses.find(cycle);
    bool vsync = pulse != display.pulses.end() && pulse->second;
    bool line_start = pulse != display.pulses.end() && !pulse->second;
    auto ending = display.line_ends.find(cycle);
    bool line_end[2] = {ending != display.line_ends.end(), ending != display.line_ends.end()};
    model.step(cycle, vsync, line_start, line_end);
  }
  Outcome outcome;
  for (int eye = 0; eye < 2; eye++) {
    outcome.lines[eye] = model.lines(eye);
    outcome.counts[eye] = model.counts(eye);
  }
  outcome.timing_errors = model.timing_errors();
  outcome.frame_restarts = model.frame_restarts();
  return outcome;
}

std::string line_list(const std::vector<bat::SentLine>& lines) {
  std::string text;
  for (const bat::SentLine& line : lines)
    text += format(" %u:%u%s", line.frame, line.line, line.black ? "b" : "");
  return text.size() > 600 ? text.substr(0, 600) + " ..." : text;
}

void compare(Group& group, const std::string& label, const Outcome& outcome,
             const std::vector<bat::SentLine> expected_of[2], const uint32_t abandoned[2],
             uint32_t timing_errors, uint32_t frame_restarts) {
  for (int eye = 0; eye < 2; eye++) {
    const std::vector<bat::SentLine>& expected = expected_of[eye];
    uint32_t black = 0;
    for (const bat::SentLine& line : expected) black += line.black;
    const std::vector<bat::SentLine>& got = outcome.lines[eye];
    bool same = got.size() == expected.size();
    for (size_t i = 0; same && i < got.size(); i++)
      same = got[i].frame == expected[i].frame && got[i].line == expected[i].line &&
             got[i].black == expected[i].black;
    group.expect(same, format("%s eye %d lines (frame:line):%s, expected:%s", label.c_str(), eye,
                              line_list(got).c_str(), line_list(expected).c_str()));
    const bat::BandEyeCounts& counts = outcome.counts[eye];
    group.expect(counts.lines_sent == expected.size(),
                 format("%s eye %d LINES_SENT %u, expected %zu", label.c_str(), eye,
                        counts.lines_sent, expected.size()));
    group.expect(counts.underflow_lines == black,
                 format("%s eye %d UNDERFLOW_LINES %u, expected %u", label.c_str(), eye,
                        counts.underflow_lines, black));
    group.expect(counts.abandoned_bands == abandoned[eye],
                 format("%s eye %d ABANDONED_BANDS %u, expected %u", label.c_str(), eye,
                        counts.abandoned_bands, abandoned[eye]));
  }
  group.expect(outcome.timing_errors == timing_errors,
               format("%s TIMING_ERRORS %u, expected %u", label.c_str(), outcome.timing_errors,
                      timing_errors));
  group.expect(outcome.frame_restarts == frame_restarts,
               format("%s FRAME_RESTARTS %u, expected %u", label.c_str(), outcome.frame_restarts,
                      frame_restarts));
}

// Both eyes with the same lines and no abandonment
void compare(Group& group, const std::string& label, const Outcome& outcome,
             const std::vector<bat::SentLine>& expected, uint32_t timing_errors,
             uint32_t frame_restarts) {
  const std::vector<bat::SentLine> both[2] = {expected, expected};
  const uint32_t none[2] = {0, 0};
  compare(group, label, outcome, both, none, timing_errors, frame_restarts);
}

}  // namespace

// =============================================================================
// Cases
// =============================================================================
void check_bands(Random& random, std::vector<Group>& groups) {
  Group regular("lines of regular frames"), overrun("lines around a line overrun"),
      early("lines around an early vsync"),
      late_vsync("lines around a late vsync"), short_lead("lines at the frame lead");
  const uint32_t fills[] = {50, 300};

  for (int trial = 0; trial < 8; trial++) {
    uint32_t buffers = trial % 2 ? 3 : 2;
    uint32_t fill = fills[trial / 2 % 2];
    uint64_t start = 1000 + uint64_t(pick(random, 0, 99));
    uint32_t lead = Display().first_active * Display().period - 10;

    // Three frames, every line after its start, one beat per cycle
    {
      Display display;
      std::vector<bat::SentLine> expected;
      display.send_frames(start, 3, expected);
      Outcome outcome = run(display, buffers, fill, start + 3 * display.frame_cycles() + 10, lead);
      compare(regular, format("regular, %u buffers, fill %u", buffers, fill), outcome, expected,
              0, 0);
    }

    // Overrun example of the Interface Specification, section 8.6. Line 4b+1
    // is still sent when line 4b+2 starts, and line 4b+3 starts while 4b+2
    // waits, so line 4b+3 is ignored.
    {
      Display display;
      uint32_t band = uint32_t(pick(random, 1, display.active_height / 4 - 2));
      std::vector<bat::SentLine> expected;
      uint64_t frame_cycles = display.frame_cycles();
      for (uint32_t frame = 0; frame < 2; frame++) {
        uint64_t vsync = start + frame * frame_cycles;
        display.frame(vsync);
        for (uint32_t line = 0; line < display.active_height; line++) {
          uint64_t end = display.line_end(vsync, line);
          if (frame == 1 && line == 4 * band + 1)
            end = display.active_pulse(vsync, 4 * band + 3) + 3 + 10;
          else if (frame == 1 && line == 4 * band + 2)
            end = display.active_pulse(vsync, 4 * band + 3) + 3 + 10 + display.beats;
          else if (frame == 1 && line == 4 * band + 3)
            continue;
          display.line_ends[end]++;
          expected.push_back({frame, line, false});
        }
      }
      Outcome outcome = run(display, buffers, fill, start + 2 * frame_cycles + 10, lead);
      compare(overrun, format("overrun in band %u, %u buffers, fill %u", band, buffers, fill),
              outcome, expected, 2, 0);
    }

    // Early vsync after the start of active line a (Interface Specification,
    // section 8.7). Line a is finished and the next frame is whole. When line a
    // is still sent and line a+1 waits, line a+1 is also dropped, and the
    // pending start and the vsync count one timing error each.
    for (bool waiting : {false, true}) {
      Display display;
      uint32_t cut = uint32_t(pick(random, 1, display.active_height - (waiting ? 3 : 2)));
      std::vector<bat::SentLine> expected;
      uint64_t early_vsync =
          display.active_pulse(start, waiting ? cut + 1 : cut) + display.period / 2;
      display.frame(start, early_vsync);
      for (uint32_t line = 0; line <= cut; line++) {
        uint64_t end = waiting && line == cut ? early_vsync + 10 : display.line_end(start, line);
        display.line_ends[end]++;
        expected.push_back({0, line, false});
      }
      display.frame(early_vsync);
      display.send_frame(early_vsync, 1, expected);
      Outcome outcome =
          run(display, buffers, fill, early_vsync + display.frame_cycles() + 10, lead);
      std::string label =
          waiting ? format("early vsync with line %u waiting, %u buffers, fill %u", cut + 1,
                           buffers, fill)
                  : format("early vsync after line %u, %u buffers, fill %u", cut, buffers, fill);
      compare(early, label, outcome, expected, waiting ? 2 : 1, 1);
    }

    // Early vsync d cycles after the last beat of line a is taken while line
    // a+1 waits. Line a+1 would begin to be sent in the cycle after that beat,
    // and the frame start acts in the cycle after the pulse, so line a+1 is
    // dropped for d <= 0 and sent right after line a for d >= 1.
    for (int offset = -4; offset <= 3; offset++) {
      Display display;
      uint32_t cut = uint32_t(pick(random, 1, display.active_height - 3));
      std::vector<bat::SentLine> expected;
      uint64_t last_beat = display.active_pulse(start, cut + 1) + display.period / 2;
      uint64_t early_vsync = uint64_t(int64_t(last_beat) + offset);
      display.frame(start, early_vsync);
      for (uint32_t line = 0; line <= cut; line++) {
        display.line_ends[line == cut ? last_beat : display.line_end(start, line)]++;
        expected.push_back({0, line, false});
      }
      if (offset >= 1) {
        display.line_ends[last_beat + display.beats]++;
        expected.push_back({0, cut + 1, false});
      }
      display.frame(early_vsync);
      display.send_frame(early_vsync, 1, expected);
      Outcome outcome =
          run(display, buffers, fill, early_vsync + display.frame_cycles() + 10, lead);
      compare(early,
              format("early vsync %d cycles after the last beat of line %u, line %u waiting, %u "
                     "buffers, fill %u",
                     offset, cut, cut + 1, buffers, fill),
              outcome, expected, 2, 1);
    }

    // A frame of ten more blank lines, so its successor's vsync comes late
    {
      Display display;
      std::vector<bat::SentLine> expected;
      uint64_t vsync = start;
      for (uint32_t frame = 0; frame < 3; frame++) {
        display.frame(vsync);
        display.send_frame(vsync, frame, expected);
        uint32_t lines = display.lines + (frame == 0 ? 10 : 0);
        if (frame == 0)
          for (uint32_t line = display.lines; line < lines; line++)
            display.pulses[vsync + uint64_t(line) * display.period] = false;
        vsync += uint64_t(lines) * display.period;
      }
      Outcome outcome = run(display, buffers, fill, vsync + 10, lead);
      compare(late_vsync, format("late vsync, %u buffers, fill %u", buffers, fill), outcome,
              expected, 0, 0);
    }
  }

  // First active line exactly FRAME_LEAD after its vsync, then one cycle
  // short of it (Interface Specification, section 8.2)
  for (int trial = 0; trial < 4; trial++) {
    Display display;
    uint32_t buffers = trial % 2 ? 3 : 2;
    uint32_t fill = fills[trial / 2];
    uint32_t short_by = trial / 2;
    uint64_t start = 1000 + uint64_t(pick(random, 0, 99));
    std::vector<bat::SentLine> expected;
    display.send_frames(start, 2, expected);
    Outcome outcome = run(display, buffers, fill, start + 2 * display.frame_cycles() + 10,
                          display.first_active * display.period + short_by);
    compare(short_lead, format("lead short by %u, %u buffers, fill %u", short_by, buffers, fill),
            outcome, expected, 2 * short_by, 0);
  }

  // Band b of the left eye completes after its second line has begun to be
  // sent, or not before its last line begins, which abandons bands b and b+1
  // (Interface Specification, section 8.5)
  Group late("lines of a late band"), abandoned_bands("lines of abandoned bands");
  for (int trial = 0; trial < 8; trial++) {
    Display display;
    uint32_t buffers = trial % 2 ? 3 : 2;
    uint32_t fill = fills[trial / 2 % 2];
    bool abandon = trial >= 4;
    uint64_t start = 1000 + uint64_t(pick(random, 0, 99));
    uint32_t band = uint32_t(pick(random, 1, display.active_height / 4 - 3));
    std::vector<bat::SentLine> expected[2];
    uint64_t frame_cycles = display.frame_cycles();
    for (uint32_t frame = 0; frame < 2; frame++) {
      uint64_t vsync = start + frame * frame_cycles;
      display.frame(vsync);
      for (uint32_t line = 0; line < display.active_height; line++) {
        display.line_ends[display.line_end(vsync, line)]++;
        bool black = frame == 1 && (abandon ? line / 4 == band || line / 4 == band + 1
                                            : line == 4 * band || line == 4 * band + 1);
        expected[0].push_back({frame, line, black});
        expected[1].push_back({frame, line, false});
      }
      if (frame == 1) {
        uint32_t last_late_line = abandon ? 4 * band + 3 : 4 * band + 1;
        uint64_t release = display.active_pulse(vsync, last_late_line) + 3 + display.period / 2;
        display.holds.push_back({0, frame, band, release});
      }
    }
    Outcome outcome = run(display, buffers, fill, start + 2 * frame_cycles + 10,
                          display.first_active * display.period);
    const uint32_t abandoned[2] = {abandon ? 2u : 0u, 0};
    compare(abandon ? abandoned_bands : late,
            format("band %u late%s, %u buffers, fill %u", band,
                   abandon ? " past its last line" : "", buffers, fill),
            outcome, expected, abandoned, 0, 0);
  }
  for (auto* group :
       {&regular, &overrun, &early, &late_vsync, &short_lead, &late, &abandoned_bands})
    groups.push_back(*group);
}

}  // namespace check
