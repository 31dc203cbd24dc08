// Quiesce handshake edges of one session as seen at the ports, shared by both builds

#pragma once

#include <string>

#include "release_util.h"
#include "start_edge_util.h"

namespace wkl::tests {

// Every edge is a harness cycle number (PortSnapshot::cycle). An input that changes
// after edge e is sampled on edge e + 1, so quiesce_ack in the snapshot of edge e is
// the value that the block samples on e.
struct QuiesceWatch {
  uint64_t busy_rise = 0;
  uint64_t busy_fall = 0;
  uint64_t request_rise = 0;
  uint64_t request_fall = 0;
  int request_rises = 0;
  // First edge that samples the acknowledge high while the request is high
  uint64_t ack_high = 0;
  // First edge after the request fell that samples the acknowledge low
  uint64_t ack_low = 0;
  uint64_t iso_rise = 0;
  uint32_t test_controls = 0;
  bool wrappers_held = false;
  bool busy = false;
  bool requesting = false;

  void clear() { *this = QuiesceWatch{}; }

  void observe(const PortSnapshot& ports) {
    if (!ports.rst_core_n) return;
    const uint64_t edge = ports.cycle;

    // BUSY
    if (ports.busy && !busy && busy_rise == 0) busy_rise = edge;
    if (!ports.busy && busy && busy_fall == 0) busy_fall = edge;
    busy = ports.busy;

    // Request and acknowledge
    if (requesting && ports.quiesce_ack && ack_high == 0) ack_high = edge;
    if (ports.quiesce_req && !requesting) {
      ++request_rises;
      if (request_rise == 0) request_rise = edge;
    }
    if (!ports.quiesce_req && requesting && request_fall == 0) request_fall = edge;
    if (request_fall != 0 && edge > request_fall && !ports.quiesce_ack && ack_low == 0) ack_low = edge;
    requesting = ports.quiesce_req;

    // Test controls and wrappers
    if (ports.part_iso != 0 && iso_rise == 0) iso_rise = edge;
    test_controls |= ports.part_se | ports.part_iso | ports.part_macro_wblock | ports.part_macro_hold |
                     ports.pe_clk_force | (~ports.part_rst_n & kAllPartitions);
    if (ports.wrap_soc_out != ports.acc_wrap_out || ports.wrap_acc_in != ports.soc_wrap_in) wrappers_held = true;
  }
};

inline std::string edge_text(uint64_t edge) { return edge == 0 ? "never" : "edge " + std::to_string(edge); }

// A request that rises on Q = BUSY + 1 and stays high until the acknowledge, with HOLD
// one edge after that and isolation one edge later still
inline void check_normal_quiesce(Findings& findings, const QuiesceWatch& watch, int delay, const std::string& what) {
  const uint64_t q = watch.busy_rise + 1;
  findings.check(watch.busy_rise != 0, what + ": BUSY never rose");
  findings.check(watch.request_rise == q, what + ": request rose on " + edge_text(watch.request_rise) +
                                              ", expected Q = BUSY + 1 = " + std::to_string(q));
  findings.check(watch.request_rises == 1, what + ": " + std::to_string(watch.request_rises) + " request rises");
  findings.check(watch.ack_high == watch.request_rise + uint64_t(delay),
                 what + ": acknowledge first sampled on " + edge_text(watch.ack_high) + ", the stimulus asked for " +
                     std::to_string(delay) + " edges after the request");
  findings.check(watch.request_fall > watch.ack_high,
                 what + ": request fell on " + edge_text(watch.request_fall) + " before the acknowledge on " +
                     edge_text(watch.ack_high));
  findings.check(watch.iso_rise == watch.ack_high + 2, what + ": isolation rose on " + edge_text(watch.iso_rise) +
                                                           ", expected H + 1 = " + std::to_string(watch.ack_high + 2));
}

}  // namespace wkl::tests
