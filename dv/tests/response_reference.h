// Cycle compare and interval vote counted position by position, for the cycle references

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "wkl_model.h"

namespace wkl::tests {

// Adds one shift cycle's compare to the session: entries with the four-slot rule, first
// fails and the failing, no-majority and unknown cycle counts
inline void reference_compare(model::Session& session, const std::array<uint16_t, 17>& word,
                              const std::array<uint16_t, 17>& unknown, uint32_t enabled, int cycle, int pattern) {
  int enabled_count = 0;
  for (int c = 0; c < 16; ++c) enabled_count += (enabled >> c) & 1;
  bool any_unknown = false;
  for (int c = 0; c < 16; ++c) {
    if (((enabled >> c) & 1) && unknown[c]) any_unknown = true;
  }
  if (any_unknown) session.unknown_compare_cycles++;

  std::vector<model::FailEntry> entries;
  if (enabled_count < 3) {
    entries.push_back({true, 0, 0xFFFF, cycle, pattern});
  } else {
    uint16_t tied = 0, majority = 0;
    for (int bit = 0; bit < 16; ++bit) {
      int ones = 0;
      for (int c = 0; c < 16; ++c) {
        if ((enabled >> c) & 1) ones += (word[c] >> bit) & 1;
      }
      if (ones * 2 == enabled_count) tied |= 1u << bit;
      if (ones * 2 > enabled_count) majority |= 1u << bit;
    }
    if (tied) {
      entries.push_back({true, 0, tied, cycle, pattern});
    } else {
      bool failing = false;
      for (int c = 0; c < 16; ++c) {
        if (!((enabled >> c) & 1) || word[c] == majority) continue;
        failing = true;
        entries.push_back({false, c, uint16_t(word[c] ^ majority), cycle, pattern});
        session.compare_failed |= 1u << c;
        if (!session.first_fail[c].valid) session.first_fail[c] = {true, pattern, cycle};
      }
      if (failing) session.failing_cycles++;
    }
  }
  if (!entries.empty() && entries[0].no_majority) {
    session.no_majority_cycles++;
    session.no_majority_seen = true;
  }
  for (size_t slot = 0; slot < entries.size(); ++slot) {
    if (slot >= 4) {
      session.slot_drops++;
    } else {
      session.push_count++;
      session.pushes.push_back(entries[slot]);
    }
  }
}

// Adds one interval's snapshot, vote and history entry to the session
inline void reference_vote(model::Session& session, const std::array<uint32_t, 17>& misr,
                           const std::array<bool, 17>& misr_known, uint32_t enabled) {
  int enabled_count = 0;
  for (int c = 0; c < 16; ++c) enabled_count += (enabled >> c) & 1;
  model::Interval interval;
  interval.snapshot = misr;
  for (int p = 0; p < 17; ++p) {
    if ((p == 16 || ((enabled >> p) & 1)) && !misr_known[p]) interval.known = false;
  }
  // Count each distinct signature among the enabled clusters
  interval.no_majority = true;
  if (enabled_count >= 3) {
    std::map<uint32_t, int> counts;
    for (int c = 0; c < 16; ++c) {
      if ((enabled >> c) & 1) counts[misr[c]]++;
    }
    for (auto& [signature, count] : counts) {
      if (2 * count > enabled_count) {
        interval.no_majority = false;
        interval.majority = signature;
      }
    }
  }
  int index = int(session.intervals.size());
  if (interval.no_majority) {
    session.no_majority_seen = true;
  } else {
    for (int c = 0; c < 16; ++c) {
      if (((enabled >> c) & 1) && misr[c] != interval.majority) {
        interval.failed |= 1u << c;
        session.vote_failed |= 1u << c;
        if (session.vote_fail[c] < 0) session.vote_fail[c] = index;
      }
    }
  }
  if (index < 128) {
    session.history_count++;
    if (interval.no_majority) session.history_no_majority[index / 32] |= 1u << (index % 32);
  } else {
    session.unrecorded = true;
  }
  session.intervals.push_back(interval);
}

}  // namespace wkl::tests
