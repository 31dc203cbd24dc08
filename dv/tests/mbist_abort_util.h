// Memory BIST sessions cut short: drain monitor, repair fields of the chains and the
// abort outcome, shared by the in-system and hybrid abort tests

#pragma once

#include <string>
#include <vector>

#include "mbist_util.h"

namespace wkl::tests {

// Bound from an abort to the functional-safe state, section "Abort" of the specification
constexpr uint64_t kMbistSafeBound = 192;

// Edges of one MBIST session at the block's ports, from cluster 0 and the shared
// partition's command ports, the active levels and the PE clock force
struct DrainMonitor {
  uint64_t start = 0;           // START or START_FRESH, edge M
  uint64_t last_operation = 0;  // last READ, WRITE or QUERY
  uint64_t pass2 = 0;
  uint64_t first_query = 0;
  uint64_t end_command = 0;     // COMMIT or DISCARD
  uint32_t end_op = 0;
  uint64_t active_fall = 0;
  uint64_t release = 0;         // PE clock force falls, which begins RELEASE
  uint64_t request_fall = 0;    // quiesce request falls, also on that edge
  bool active_seen = false;
  bool force_seen = false;
  bool request_seen = false;
  bool scan_enable_seen = false;
  bool command_while_inactive = false;

  void clear() { *this = DrainMonitor{}; }

  void observe(const Harness& harness) {
    const PortSnapshot& ports = harness.ports();
    if (!ports.rst_core_n) return;
    if (ports.busy && (ports.part_se != 0 || ports.part_se_before != 0)) scan_enable_seen = true;
    const bool active = CommandMonitor::any_active(harness);
    for (int partition : {0, mbist::kShared}) {
      const uint32_t word = CommandMonitor::command_word(harness, partition);
      if (!(word >> 19)) continue;
      if (!active && !active_seen) command_while_inactive = true;
      const uint32_t op = (word >> 16) & 7;
      if ((op == 2 || op == 3) && start == 0) start = ports.cycle;
      if (op == 0 || op == 1 || op == 5) last_operation = ports.cycle;
      if (op == 4 && pass2 == 0) pass2 = ports.cycle;
      if (op == 5 && first_query == 0) first_query = ports.cycle;
      if ((op == 6 || op == 7) && end_command == 0) {
        end_command = ports.cycle;
        end_op = op;
      }
    }
    if (active) active_seen = true;
    if (active_seen && !active && active_fall == 0) active_fall = ports.cycle;
    if (ports.pe_clk_force != 0) force_seen = true;
    if (force_seen && ports.pe_clk_force == 0 && release == 0) release = ports.cycle;
    if (ports.quiesce_req) request_seen = true;
    if (request_seen && !ports.quiesce_req && request_fall == 0) request_fall = ports.cycle;
  }
};

// Committed spare fields of every collar of a partition, in the model's terms, taken
// from a captured chain laid out as Model::chain() lays it out
inline std::vector<mbist::Repair> chain_repairs(const mbist::Layout& layout, int partition,
                                                const std::vector<bool>& bits) {
  std::vector<mbist::Repair> repairs;
  size_t offset = 0;
  for (int position : collar_positions(layout, partition)) {
    const mbist::CollarParams& params = layout.at(partition, position);
    mbist::Repair repair{};
    for (int spare = 0; spare < params.spares; ++spare) {
      const size_t base = offset + size_t(2 + params.width + spare * (params.address_width() + 2));
      repair[spare].valid = bits[base];
      repair[spare].retired = bits[base + 1];
      for (int bit = 0; bit < params.address_width(); ++bit)
        if (bits[base + 2 + size_t(bit)]) repair[spare].addr |= 1 << bit;
    }
    repairs.push_back(repair);
    offset += size_t(params.segment_bits());
  }
  return repairs;
}

inline std::string describe(const mbist::Repair& repair) {
  std::string text;
  for (const mbist::Spare& spare : repair)
    text += std::string(" ") + (spare.valid ? "V" : "-") + (spare.retired ? "R" : "-") + std::to_string(spare.addr);
  return text;
}

// The committed repairs of a partition's collars through the chain against the model
inline void check_committed(TestContext& test, const Access& access, const mbist::Model& model, int partition,
                            const std::string& what) {
  const mbist::Layout& layout = model.layout();
  const std::vector<bool> bits = read_chain(test, access, partition, layout.chain_bits(partition));
  const std::vector<mbist::Repair> seen = chain_repairs(layout, partition, bits);
  const std::vector<int> positions = collar_positions(layout, partition);
  for (size_t index = 0; index < positions.size(); ++index) {
    const mbist::Repair& expected = model.collar(partition, positions[index]).committed;
    if (!(seen[index] == expected))
      test.fail(what + ": committed repair of partition " + std::to_string(partition) + " position " +
                std::to_string(positions[index]) + ": expected" + describe(expected) + ", seen" +
                describe(seen[index]));
  }
}

// Session status cleared in every collar, as a reset does it
inline void clear_collar_status(mbist::Model& model) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    for (int position = 0; position < mbist::kPositions; ++position) {
      mbist::CollarState& state = model.collar(partition, position);
      state.fail = false;
      state.unrepairable = false;
      state.first_bits = 0;
    }
  }
}

inline void power_on_reset_all(mbist::Model& model) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    for (int position : collar_positions(model.layout(), partition)) model.power_on_reset(partition, position);
}

// The counters after one MBIST session that ended aborted
inline void check_aborted_counters(TestContext& test, const Access& access, const Counters& before,
                                   const std::string& what) {
  const Counters after = read_counters(access);
  test.check_eq(after.run - before.run, 1u, what + ": COUNT_RUN increment");
  test.check_eq(after.mbist - before.mbist, 1u, what + ": COUNT_MBIST increment");
  test.check_eq(after.abort - before.abort, 1u, what + ": COUNT_ABORT increment");
  test.check_eq(after.fail - before.fail, 0u, what + ": COUNT_FAIL increment");
  test.check_eq(after.repair - before.repair, 0u, what + ": COUNT_REPAIR increment");
  test.check_eq(after.transient - before.transient, 0u, what + ": COUNT_TRANSIENT increment");
}

// What an MBIST session aborted in MARCH or COLLECT leaves in the registers: result
// aborted, the abort class beside any others, the memory class and the fence from the
// fail map, and no repair counted
inline void check_aborted_mbist(TestContext& test, const Access& access, const Counters& before,
                                uint32_t extra_errors, const std::string& what) {
  const uint32_t status = access.read(WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), what + ": STATUS.BUSY after the session");
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
  test.check_eq(access.read(kRegMbistStatus) & 7, uint32_t(mbist::kResultAborted), what + ": MBIST_STATUS.RESULT");
  std::array<uint32_t, mbist::kPartitions> fail_map{};
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    fail_map[partition] = access.read(kRegMbistFailMap + 4 * uint32_t(partition));
  const uint32_t errors =
      kErrorAbort | extra_errors | (mbist::aborted_memory_error(fail_map) ? kErrorMemory : 0);
  test.check_eq(access.read(WKL_REG_ERROR) & kErrorAll, errors, what + ": ERROR");
  test.check_eq(access.read(WKL_REG_FENCE), mbist::aborted_fence(fail_map), what + ": FENCE");
  check_aborted_counters(test, access, before, what);
}

// Four words per class keep a session near 100 cycles a pass
inline mbist::Config four_word_config() {
  mbist::Config config;
  config.depth_cluster = 4;
  config.depth_shared = 4;
  return config;
}

// The drain of an abort taken on edge A in MARCH or COLLECT, with K register stages. A
// RELEASE that begins on another edge is returned as text, so that a sweep runs on and
// reports it at the end.
inline std::string check_drain(TestContext& test, const DrainMonitor& monitor, uint64_t abort_edge, int stages,
                               const std::string& what) {
  const uint64_t k = uint64_t(stages);
  auto edges = [&](uint64_t edge) { return std::to_string(int64_t(edge - abort_edge)); };
  const std::string seen = ": START " + edges(monitor.start) + ", last operation " + edges(monitor.last_operation) +
                           ", DISCARD " + edges(monitor.end_command) + ", active levels fall " +
                           edges(monitor.active_fall) + ", PE clock force falls " + edges(monitor.release) +
                           ", quiesce request falls " + edges(monitor.request_fall) + " edges from the abort";
  test.check(monitor.last_operation <= abort_edge + 1, what + ": an operation left after A + 1" + seen);
  test.check(monitor.end_op == 7 && monitor.end_command == abort_edge + 2, what + ": DISCARD not on A + 2" + seen);
  test.check(monitor.active_fall == abort_edge + 2 * k + 7, what + ": active levels not falling on A + 2K + 7" + seen);
  if (monitor.release != abort_edge + 3 * k + 16 || monitor.request_fall != abort_edge + 3 * k + 16)
    return what + ": RELEASE not on A + 3K + 16" + seen;
  return "";
}

// Bench of the in-system abort tests, with back-to-back APB accesses and a fixed
// acknowledge so that every abort lands on a known edge
struct AbortBench {
  Harness harness;
  mbist::Model model;
  Access access;
  DrainMonitor drain;
  int stages = 0;

  explicit AbortBench(TestContext& test)
      : harness(test, env::uniform_setup(8)), model(harness_layout()), access(apb_access(test, harness)) {
    harness.set_apb_max_gap(0);
    AccelConfig fixed;
    fixed.ack_delay_min = 6;
    fixed.ack_delay_max = 6;
    fixed.ack_hold_min = 2;
    fixed.ack_hold_max = 2;
    harness.accel().configure(fixed);
    harness.reset();
    model.load_macros(macro::all());
    stages = harness_stages(harness);
    harness.add_callback([this](Harness& h) { drain.observe(h); });
  }

  AbortBench(const AbortBench&) = delete;
  AbortBench& operator=(const AbortBench&) = delete;

  // The model's session for config from the bench's macros, which must repair in pass 2
  mbist::Session predict_repaired(TestContext& test, const mbist::Config& config) {
    clear_status();
    program_mbist(access, config);
    mbist::Model reference = model;
    reference.load_macros(macro::all());
    const mbist::Session expected = reference.run(config);
    test.check(expected.pass2 && expected.result == mbist::kResultRepaired, "the faults do not give a repair in pass 2");
    return expected;
  }

  void clear_status() {
    access.write(WKL_REG_ERROR, kErrorAll);
    access.write(WKL_REG_FENCE, 0xFFFF);
    access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  }

  // Power-on reset of every collar, in the harness and the model
  void collar_power_on_reset() {
    harness.set_collar_por((1u << mbist::kPartitions) - 1);
    harness.step(2);
    harness.set_collar_por(0);
    harness.step(1);
    power_on_reset_all(model);
  }

  // Everything a session that met an abort leaves behind, once it has ended. The abort
  // counts for the bound from edge and the sequencer took it on edge taken. A completed
  // session is checked against predicted, the model that ran it, which the bench then
  // takes before the collars are reset. Committed repairs are read through the chains of
  // partitions. A RELEASE off its edge is returned as text, so that a sweep can go on.
  enum class Outcome { kBeforeMarch, kDrained, kCompleted };

  std::string check_abort(TestContext& test, Outcome outcome, uint64_t edge, uint64_t taken,
                          const mbist::Model& predicted, const mbist::Session& session, const Counters& before,
                          uint32_t extra_errors, const std::vector<int>& partitions, const std::string& what) {
    std::string late;
    switch (outcome) {
      case Outcome::kCompleted: {
        model = predicted;
        MbistCheck options;
        options.extra_errors = extra_errors;
        check_mbist(test, access, session, before, options);
        for (int partition : partitions) check_committed(test, access, model, partition, what);
        collar_power_on_reset();
        break;
      }
      case Outcome::kBeforeMarch: {
        test.check(drain.start == 0 && drain.end_command == 0 && !drain.active_seen,
                   what + ": a collar saw a command or an active level");
        test.check_eq(status_result(access.read(WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                      what + ": STATUS.RESULT");
        test.check_eq(access.read(WKL_REG_ERROR) & kErrorAll, kErrorAbort | extra_errors, what + ": ERROR");
        for (int partition : partitions) check_committed(test, access, model, partition, what);
        break;
      }
      case Outcome::kDrained: {
        test.check(drain.start != 0 && drain.start < taken, what + ": START not before the abort");
        late = check_drain(test, drain, taken, stages, what);
        check_aborted_mbist(test, access, before, extra_errors, what);
        for (int partition : partitions) check_committed(test, access, model, partition, what);
        break;
      }
    }

    // A safe run that began before the abort means the block never left the state
    test.check(harness.accel().functional_safe(), what + ": not functional-safe after the session");
    const uint64_t safe = harness.accel().safe_since();
    test.check(safe <= edge + kMbistSafeBound,
               what + ": functional-safe " + std::to_string(int64_t(safe - edge)) + " edges after the abort");
    test.check(!drain.scan_enable_seen, what + ": a scan enable rose");
    check_accelerator(test, harness);
    return late;
  }
};

}  // namespace wkl::tests
