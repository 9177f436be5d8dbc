// =============================================================================
// bat_model_check.cpp: reference model against the specification's arithmetic
// =============================================================================

#include "bat_model_check.h"

#include <cstdarg>
#include <cstdlib>
#include <cstring>

namespace check {

std::string format(const char* pattern, ...) {
  char text[1024];
  va_list arguments;
  va_start(arguments, pattern);
  std::vsnprintf(text, sizeof text, pattern, arguments);
  va_end(arguments);
  return text;
}

}  // namespace check

int main(int argc, char** argv) {
  uint64_t seed = 1;
  bool exact_slices = false, accuracy_limit = false;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strcmp(argv[i], "+exact_slices") == 0) exact_slices = true;
    if (std::strcmp(argv[i], "+accuracy") == 0) accuracy_limit = true;
  }
  bool frames_only = exact_slices || accuracy_limit;
  std::printf("model check, seed %llu%s%s%s\n", (unsigned long long)seed,
              frames_only ? ", frames only" : "",
              exact_slices ? ", exact positions of every slice" : "",
              accuracy_limit ? ", 0.25-texel limit" : "");

  // Each part draws from its own generator, so that one part's inputs do not
  // move when another part changes
  auto generator = [seed](uint64_t part) {
    std::seed_seq sequence{uint32_t(seed), uint32_t(seed >> 32), uint32_t(part)};
    return check::Random(sequence);
  };
  std::vector<check::Group> groups;
  check::Random formats = generator(1), filter = generator(2), geometry = generator(3),
                frames = generator(4), bands = generator(5), shadows = generator(6);
  if (!frames_only) {
    check::check_formats(formats, groups);
    check::check_filter(filter, groups);
    check::check_geometry(geometry, groups);
  }
  check::check_frames(frames, groups, exact_slices, accuracy_limit);
  if (!frames_only) {
    check::check_bands(bands, groups);
    check::check_shadows(shadows, groups);
  }

  // Summary, then the first mismatches of each group
  bool failed = false;
  for (const check::Group& group : groups) {
    std::printf("%-36s %10llu compared %8llu mismatched\n", group.name.c_str(),
                (unsigned long long)group.compared, (unsigned long long)group.mismatched);
    failed = failed || group.compared == 0 || group.mismatched != 0;
  }
  for (const check::Group& group : groups) {
    if (group.compared == 0) std::printf("error: %s compared no values\n", group.name.c_str());
    for (const std::string& item : group.cases)
      std::printf("error: %s: %s\n", group.name.c_str(), item.c_str());
  }
  std::printf("%s\n", failed ? "FAIL" : "PASS");
  return failed ? 1 : 0;
}
