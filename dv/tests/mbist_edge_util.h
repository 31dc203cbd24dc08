// Memory BIST sessions edge by edge at the ports: the port log, the abort sources and
// the bench of the edge tests

#pragma once

#include <functional>
#include <random>
#include <string>
#include <vector>

#include "mbist_abort_util.h"
#include "start_edge_util.h"

namespace wkl::tests {

constexpr uint32_t kClusterMask = 0xFFFF;
constexpr uint32_t kPartitionMask = (1u << mbist::kPartitions) - 1;
constexpr uint32_t kCommitOp = 6;
constexpr uint32_t kDiscardOp = 7;

// The ports an MBIST session moves, edge by edge
struct EdgeLog {
  struct Edge {
    PortSnapshot ports;
    std::array<uint32_t, mbist::kPartitions> active{};
    uint32_t commands = 0;  // partitions with a valid command
    uint32_t cluster_command = 0;
    uint32_t shared_command = 0;
    uint32_t chain_controls = 0;  // partitions with a capture, update or shift
    uint32_t scan_in = 0;
  };
  std::vector<Edge> edges;

  void clear() { edges.clear(); }

  void observe(Harness& harness) {
    Edge edge;
    edge.ports = harness.ports();
    auto& top = harness.dut();
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      edge.active[partition] = top.tb_mem_active[partition];
      if (CommandMonitor::command_word(harness, partition) >> 19) edge.commands |= 1u << partition;
      const int index = partition * 4;
      if ((top.tb_mem_chain[index / 32] >> (index % 32)) & 0xE) edge.chain_controls |= 1u << partition;
    }
    edge.cluster_command = CommandMonitor::command_word(harness, 0);
    edge.shared_command = CommandMonitor::command_word(harness, mbist::kShared);
    edge.scan_in = CommandMonitor::scan_in(harness);
    edges.push_back(edge);
  }

  const Edge* at(uint64_t cycle) const {
    if (edges.empty() || cycle < edges.front().ports.cycle) return nullptr;
    const uint64_t index = cycle - edges.front().ports.cycle;
    return index < edges.size() ? &edges[index] : nullptr;
  }

  // First edge from from on where the condition holds, 0 if none
  uint64_t first(uint64_t from, const std::function<bool(const Edge&)>& condition) const {
    for (const Edge& edge : edges)
      if (edge.ports.cycle >= from && condition(edge)) return edge.ports.cycle;
    return 0;
  }

  // First edge on which a level that was up is down again, 0 if it never fell
  uint64_t fall(const std::function<bool(const Edge&)>& up) const {
    bool seen = false;
    for (const Edge& edge : edges) {
      if (up(edge))
        seen = true;
      else if (seen)
        return edge.ports.cycle;
    }
    return 0;
  }
};

inline bool wrappers_held(const EdgeLog::Edge& edge) {
  return edge.ports.wrap_soc_out != edge.ports.acc_wrap_out || edge.ports.wrap_acc_in != edge.ports.soc_wrap_in;
}

inline bool any_active(const EdgeLog::Edge& edge) {
  for (uint32_t word : edge.active)
    if (word != 0) return true;
  return false;
}

inline bool all_active(const EdgeLog::Edge& edge, const mbist::Config& config) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    if (edge.active[partition] != (partition == mbist::kShared ? config.positions_shared : config.positions_cluster))
      return false;
  return true;
}

// Edges on which the session's test controls fall, 0 for one that never rose
struct Falls {
  uint64_t request = 0;
  uint64_t wrappers = 0;
  uint64_t force = 0;
  uint64_t wblock = 0;
  uint64_t active = 0;

  explicit Falls(const EdgeLog& log) {
    request = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.quiesce_req; });
    wrappers = log.fall(wrappers_held);
    force = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.pe_clk_force != 0; });
    wblock = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.part_macro_wblock != 0; });
    active = log.fall(any_active);
  }

  std::string describe(uint64_t from) const {
    auto edge = [&](uint64_t value) {
      return value == 0 ? std::string("none") : std::to_string(int64_t(value - from));
    };
    return "request " + edge(request) + ", wrappers " + edge(wrappers) + ", PE clock force " + edge(force) +
           ", macro write block " + edge(wblock) + ", active levels " + edge(active);
  }
};

// Every edge of the log: the controls move as a whole, the partitions stay functional
// and the scan inputs keep their value
inline void check_steady(Findings& findings, const EdgeLog& log, const mbist::Config& config,
                         const std::string& what) {
  if (log.edges.empty()) return;
  const uint32_t scan_in = log.edges.front().scan_in;
  for (const EdgeLog::Edge& edge : log.edges) {
    const PortSnapshot& ports = edge.ports;
    const std::string where = what + ", edge " + std::to_string(ports.cycle);
    findings.check(ports.pe_clk_force == 0 || ports.pe_clk_force == kClusterMask,
                   where + ": PE clock force " + hex(ports.pe_clk_force));
    findings.check(ports.part_macro_wblock == 0 || ports.part_macro_wblock == kPartitionMask,
                   where + ": macro write block " + hex(ports.part_macro_wblock));
    findings.check(!any_active(edge) || all_active(edge, config), where + ": some active levels low, others high");
    findings.check(ports.part_se == 0 && ports.part_iso == 0 && ports.part_macro_hold == 0 &&
                       ports.part_rst_n == kPartitionMask && ports.part_pulse == kPartitionMask,
                   where + ": a partition left functional operation");
    findings.check(edge.scan_in == scan_in, where + ": lbist_chain_scan_in changed");
  }
}

// Two stuck bits inside the four words of the short sessions, one in a cluster's filter
// file and one in the first shared bank, so that pass 2 runs and both are repaired
inline void place_repairable_faults(std::mt19937_64& random, int cluster) {
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(int(random() % 4), int(random() % 64), 0));
}

struct EdgeBench : AbortBench {
  EdgeLog log;

  explicit EdgeBench(TestContext& test) : AbortBench(test) {
    harness.add_callback([this](Harness& h) { log.observe(h); });
  }

  void clear_logs() {
    drain.clear();
    log.clear();
  }
};

// What a session that ends before MARCH leaves untouched
struct Leftover {
  std::array<uint32_t, mbist::kPartitions> fail_map{};
  uint32_t mbist_status = 0;
  uint32_t fail_status = 0;
};

inline Leftover read_leftover(const Access& access) {
  Leftover leftover;
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    leftover.fail_map[partition] = access.read(kRegMbistFailMap + 4 * uint32_t(partition));
  leftover.mbist_status = access.read(kRegMbistStatus);
  leftover.fail_status = access.read(kRegMemFailStatus);
  return leftover;
}

inline bool fail_map_empty(const Leftover& leftover) {
  for (uint32_t word : leftover.fail_map)
    if (word != 0) return false;
  return true;
}

// An abort before MARCH: the fail map, PASS2 and the memory fail FIFO as the last
// session left them, nothing fenced, and the session counted as run and aborted
inline void check_untouched(TestContext& test, const Access& access, const Leftover& before_leftover,
                     const Counters& before, const std::string& what) {
  const Leftover after = read_leftover(access);
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    test.check_eq(after.fail_map[partition], before_leftover.fail_map[partition],
                  what + ": MBIST_FAIL_MAP" + std::to_string(partition));
  test.check_eq((after.mbist_status >> 3) & 1, (before_leftover.mbist_status >> 3) & 1, what + ": MBIST_STATUS.PASS2");
  test.check_eq(after.fail_status, before_leftover.fail_status, what + ": MEM_FAIL_STATUS");
  test.check_eq(access.read(WKL_REG_FENCE), 0u, what + ": FENCE");
  check_aborted_counters(test, access, before, what);
}

// Abort sources. The pin and the lock pass a two-flop synchronizer and a parity error
// one flop before the sequencer takes them, so the sequencer's edge is lag edges after
// the edge A from which the bound is counted.
enum class Source { kCtrl, kPin, kLock, kSeedParity, kGoldenParity };

struct SourceCase {
  Source source;
  const char* name;
  uint64_t lag;
};

constexpr SourceCase kSources[] = {{Source::kCtrl, "CTRL.ABORT", 0},
                                   {Source::kPin, "the abort pin", 2},
                                   {Source::kLock, "pll_lock falling", 2},
                                   {Source::kSeedParity, "a seed parity error", 1},
                                   {Source::kGoldenParity, "a golden parity error", 1}};

inline bool is_parity(Source source) { return source == Source::kSeedParity || source == Source::kGoldenParity; }

// SEED2 HI, and the golden cluster signature
constexpr uint32_t kSeedWord = WKL_PROTECTED_SEED_HI(2);

// Raises the abort so that edge A is the given edge: the wait cycle of a write ends on
// it, or it is the first edge that sees the pin high or pll_lock low
inline void raise_abort(TestContext& test, Harness& harness, Source source, uint64_t edge,
                        const std::string& what) {
  test.check(harness.cycle() + 2 <= edge, what + ": the abort edge has already passed");
  if (source == Source::kPin || source == Source::kLock) {
    harness.step(edge - 1 - harness.cycle());
    if (source == Source::kPin)
      harness.set_abort_pin(true);
    else
      harness.drop_lock();
    return;
  }
  const uint32_t addr = source == Source::kCtrl ? WKL_REG_CTRL : WKL_REG_ERR_INJECT;
  const uint32_t data = source == Source::kCtrl ? WKL_CTRL_ABORT_MASK
                        : source == Source::kSeedParity
                            ? WKL_ERR_INJECT_FLIP_MASK | kSeedWord
                            : WKL_ERR_INJECT_FLIP_MASK | WKL_PROTECTED_GOLDEN_CLUSTER;
  ApbHandle write = harness.queue_write(addr, data, 0xF, edge - 1);
  harness.wait(write);
  test.check(!write->error, what + ": the write failed with pslverr");
  test.check_eq(write->serve_edge, edge, what + ": serve edge of the write");
}

// Takes the level away once the session has ended: the pin low, the lock back, and the
// flipped word written again, which recomputes its parity
inline void lower_abort(TestContext& test, Harness& harness, Source source) {
  harness.set_abort_pin(false);
  harness.relock();
  if (source == Source::kSeedParity) write_ok(test, harness, WKL_REG_SEED_HI(2), 0);
  if (source == Source::kGoldenParity) write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, 0);
  harness.step(8);
}

}  // namespace wkl::tests
