// =============================================================================
// bat_model_check.h: comparison groups of the model check
// =============================================================================

#pragma once

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

namespace check {

// =============================================================================
// One group of compared values
// =============================================================================
struct Group {
  std::string name;
  uint64_t compared = 0;
  uint64_t mismatched = 0;
  std::vector<std::string> cases;

  explicit Group(const std::string& group_name) : name(group_name) {}

  // Counts one comparison and keeps the first few mismatches for the log
  bool expect(bool equal, const std::string& what) {
    compared++;
    if (equal) return true;
    mismatched++;
    if (cases.size() < 8) cases.push_back(what);
    return false;
  }
};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

using Random = std::mt19937_64;

inline int64_t pick(Random& random, int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(random);
}

// Groups of each source file, appended to the list
void check_formats(Random& random, std::vector<Group>& groups);
void check_filter(Random& random, std::vector<Group>& groups);
void check_geometry(Random& random, std::vector<Group>& groups);
void check_frames(Random& random, std::vector<Group>& groups, bool exact_slices,
                  bool accuracy_limit);
void check_bands(Random& random, std::vector<Group>& groups);
void check_shadows(Random& random, std::vector<Group>& groups);

}  // namespace check
