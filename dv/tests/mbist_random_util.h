// Random memory BIST configurations, faults and sessions, shared by the in-system and
// hybrid random tests

#pragma once

#include <map>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "mbist_abort_util.h"

namespace wkl::tests {

// Random march table, backgrounds, depths and position masks. Element 0 begins with a
// write, so every word and every spare in service is written before it is read, and every
// read expects the data last written, so that fault-free memories pass. A pass is kept
// within max_stream cycles, at least 48, by shrinking the depths.
inline mbist::Config random_mbist_config(std::mt19937_64& random, uint64_t max_stream = 1500) {
  mbist::Config config;
  config.repair = random() % 4 != 0;
  config.fresh = random() % 5 == 0;
  config.backgrounds = uint32_t(random() % 16);
  config.depth_cluster = 1 + uint32_t(random() % 40);
  config.depth_shared = 1 + uint32_t(random() % 72);
  config.positions_cluster = random() % 3 == 0 ? uint32_t(random()) : 0xFFFFFFFF;
  config.positions_shared = random() % 3 == 0 ? uint32_t(random()) : 0xFFFFFFFF;

  // Lengths and op counts are sometimes written out of range, to be stored saturated
  config.march_length = random() % 6 == 0 ? uint32_t(random() % 16) : 1 + uint32_t(random() % 8);
  config.pause_length = random() % 3 == 0 ? 0 : uint32_t(random() % 12);
  bool data = false;
  for (int index = 0; index < mbist::kElements; ++index) {
    mbist::Element element;
    element.down = random() & 1;
    element.pause = random() % 4 == 0;
    const uint32_t ops = random() % 8 == 0 ? uint32_t(random() % 2) * 7 : 1 + uint32_t(random() % 6);
    const int used = std::min(std::max(int(ops), 1), mbist::kOps);
    for (int op = 0; op < mbist::kOps; ++op) {
      element.write[op] = (index == 0 && op == 0) || (random() & 1);
      element.invert[op] = element.write[op] || op >= used ? bool(random() & 1) : data;
      if (element.write[op] && op < used) data = element.invert[op];
    }
    config.march[index] = (element.reg() & ~7u) | ops;
  }

  // Depths first, then the pause and the backgrounds, which are what remains at depth 1
  while (true) {
    const uint64_t cluster = mbist::class_stream(config, config.depth_cluster).size();
    const uint64_t shared = mbist::class_stream(config, config.depth_shared).size();
    if (std::max(cluster, shared) <= max_stream) break;
    if (config.depth_cluster > 1 || config.depth_shared > 1) {
      config.depth_cluster = std::max(1u, config.depth_cluster * 2 / 3);
      config.depth_shared = std::max(1u, config.depth_shared * 2 / 3);
    } else if (config.pause_length > 0) {
      config.pause_length /= 2;
    } else {
      config.backgrounds = 1;
    }
  }
  return config;
}

inline std::string describe(const mbist::Config& config) {
  std::string text = "REPAIR " + std::to_string(config.repair) + " FRESH " + std::to_string(config.fresh) +
                     " BACKGROUNDS " + hex(config.backgrounds) + " depths " + std::to_string(config.depth_cluster) +
                     "/" + std::to_string(config.depth_shared) + " positions " + hex(config.positions_cluster) + "/" +
                     hex(config.positions_shared) + " MARCH_LENGTH " + std::to_string(config.march_length) +
                     " PAUSE_LENGTH " + std::to_string(config.pause_length) + " table";
  for (uint32_t value : config.march) text += " " + hex(value);
  return text;
}

// One fault inside a macro of the given size, of hook type kind (in the order of
// macro::FaultKind) or of a random type for -1
inline macro::Fault random_fault(std::mt19937_64& random, const mbist::CollarParams& params, int kind = -1) {
  using macro::FaultKind;
  const uint64_t mask = params.width >= 64 ? ~uint64_t{0} : (uint64_t{1} << params.width) - 1;
  auto address = [&] { return int(random() % uint64_t(params.depth)); };
  auto bit = [&] { return int(random() % uint64_t(params.width)); };
  macro::Fault fault;
  fault.address = address();
  fault.bit = bit();
  fault.value = int(random() & 1);
  switch (kind >= 0 ? kind : int(random() % 6)) {
    case 0: fault.kind = FaultKind::kStuckAt; break;
    case 1: fault.kind = FaultKind::kTransition; break;
    case 2:
      fault.kind = FaultKind::kCoupling;
      fault.aggressor_address = address();
      fault.aggressor_bit = bit();
      if (fault.aggressor_address == fault.address && fault.aggressor_bit == fault.bit)
        fault.aggressor_address = (fault.address + 1) % params.depth;
      fault.aggressor_edge = macro::Edge(random() % 3);
      fault.flip = random() & 1;
      break;
    case 3:
      fault.kind = FaultKind::kDecoderAlias;
      fault.alias_address = (fault.address + 1 + int(random() % uint64_t(params.depth - 1))) % params.depth;
      break;
    case 4: fault.kind = FaultKind::kDecoderNone; break;
    default:
      fault.kind = FaultKind::kTransient;
      if (random() % 3 == 0) fault.address = -1;
      fault.mask = random() & mask;
      if (fault.mask == 0) fault.mask = uint64_t{1} << bit();
      fault.skip = int(random() % 24);
      break;
  }
  return fault;
}

// A collar drawn at random, as (partition, position)
inline std::pair<int, int> random_collar(std::mt19937_64& random, const mbist::Layout& layout) {
  const int partition = int(random() % mbist::kPartitions);
  const std::vector<int> positions = collar_positions(layout, partition);
  return {partition, positions[random() % positions.size()]};
}

// Spare word contents become unknown to the model after a session it did not follow
inline void forget_spare_words(mbist::Model& model) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    for (int position = 0; position < mbist::kPositions; ++position)
      model.collar(partition, position).spare_known.fill(false);
}

// Functional writes and then reads of random words of random collars, through the
// committed repairs, against the model
inline void functional_traffic(TestContext& test, Harness& harness, mbist::Model& model, std::mt19937_64& random,
                               int accesses) {
  const mbist::Layout& layout = model.layout();
  for (int access = 0; access < accesses; ++access) {
    const auto [partition, position] = random_collar(random, layout);
    const mbist::CollarParams& params = layout.at(partition, position);
    int address = int(random() % uint64_t(params.depth));
    for (const mbist::Spare& spare : model.collar(partition, position).committed)
      if (spare.valid && random() % 2 == 0) address = spare.addr;
    const uint64_t data = random() & (params.width >= 64 ? ~uint64_t{0} : (uint64_t{1} << params.width) - 1);
    func_write(harness, partition, position, address, data);
    model.functional_write(partition, position, address, data);
    test.check_eq(func_read(harness, partition, position, address),
                  model.functional_read(partition, position, address),
                  "functional read of partition " + std::to_string(partition) + " position " +
                      std::to_string(position) + " address " + std::to_string(address));
  }
}

// Edges after M on which a class's operation leaves: operation i of pass 1 on M + 1 + i,
// of pass 2 on M + N + 2K + 9 + i
struct StreamClock {
  std::map<std::tuple<int, int, int, int>, uint64_t> cluster;
  std::map<std::tuple<int, int, int, int>, uint64_t> shared;
  uint64_t stream = 0;
  int stages = 0;

  StreamClock(const mbist::Config& config, uint64_t stream_length, int stage_count)
      : stream(stream_length), stages(stage_count) {
    auto index = [](const std::vector<mbist::Operation>& ops, auto& map) {
      for (size_t i = 0; i < ops.size(); ++i)
        if (!ops[i].pause) map[{ops[i].background, ops[i].element, ops[i].address, ops[i].operation}] = i;
    };
    index(mbist::class_stream(config, config.depth_cluster), cluster);
    index(mbist::class_stream(config, config.depth_shared), shared);
  }

  uint64_t pass2_offset() const { return stream + 2 * uint64_t(stages) + 8; }

  uint64_t leaves(const mbist::FifoEntry& entry) const {
    const auto& map = entry.partition == mbist::kShared ? shared : cluster;
    const uint64_t index = map.at({entry.background, entry.element, entry.address, entry.operation});
    return entry.pass2 ? pass2_offset() + 1 + index : 1 + index;
  }
};

// What an abort whose operations stop after edge M + cut leaves, predicted from the
// session that would have completed. It holds only when the completed session dropped no
// fail, so that every fail is one of its FIFO entries.
struct AbortedPrediction {
  std::array<uint32_t, mbist::kPartitions> fail_map{};
  std::vector<mbist::FifoEntry> fifo;
  bool pass2 = false;
};

inline AbortedPrediction predict_aborted(const mbist::Session& full, const StreamClock& clock, uint64_t cut) {
  AbortedPrediction prediction;
  for (const mbist::FifoEntry& entry : full.fifo) {
    if (clock.leaves(entry) > cut) continue;
    prediction.fifo.push_back(entry);
    prediction.fail_map[entry.partition] |= 1u << entry.position;
  }
  prediction.pass2 = full.pass2 && clock.pass2_offset() <= cut;
  return prediction;
}

// Collar status after an aborted session: FAIL from any fail that got in, the first
// failing bits of the completed session's first fail, UNREPAIRABLE from a pass-2 fail.
// Collars outside the position masks keep theirs.
inline void abort_collar_status(mbist::Model& model, const mbist::Model& completed, const mbist::Config& config,
                                const AbortedPrediction& prediction) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    const uint32_t mask = partition == mbist::kShared ? config.positions_shared : config.positions_cluster;
    for (int position : collar_positions(model.layout(), partition)) {
      if (!((mask >> position) & 1)) continue;
      mbist::CollarState& state = model.collar(partition, position);
      state.fail = (prediction.fail_map[partition] >> position) & 1;
      state.first_bits = state.fail ? completed.collar(partition, position).first_bits : 0;
      state.unrepairable = false;
      for (const mbist::FifoEntry& entry : prediction.fifo)
        if (entry.partition == partition && entry.position == position && entry.pass2) state.unrepairable = true;
    }
  }
}

// The session that the model predicts, with the collars of partition lost sitting out
// from a power-on reset asserted right after edge reset_edge: the fails of the collars
// of lost whose READ left on T survive only when T + K + 5 <= reset_edge (their fail bits
// had left the collar for the register stages), every collar of lost is failed, counts
// no kept or released spare, commits nothing and shows UNREPAIRABLE alone in its chain
// segment. The model takes the committed repairs and status that follow.
inline mbist::Session sit_out(const mbist::Session& full, mbist::Model& model, const mbist::Config& config,
                              const StreamClock& clock, int lost, uint64_t march, uint64_t reset_edge,
                              int stages) {
  mbist::Session session = full;
  session.fifo.clear();
  session.fail_map[lost] = 0;
  for (const mbist::FifoEntry& entry : full.fifo) {
    if (entry.partition == lost && march + clock.leaves(entry) + uint64_t(stages) + 5 > reset_edge) continue;
    session.fifo.push_back(entry);
    if (entry.partition == lost) session.fail_map[lost] |= 1u << entry.position;
  }
  const uint32_t positions = lost == mbist::kShared ? config.positions_shared : config.positions_cluster;
  for (int position : collar_positions(model.layout(), lost)) {
    if (!((positions >> position) & 1)) continue;
    session.answers[lost][position] = mbist::Answers{};
    session.answers[lost][position].unrepairable = true;
    mbist::CollarState& state = model.collar(lost, position);
    state.committed = mbist::Repair{};
    state.fail = false;
    state.unrepairable = true;
    state.first_bits = 0;
  }

  // Outcome from the answers, as section "Session outcome" gives it
  session.fence = 0;
  session.memory_error = false;
  session.repairs = 0;
  session.transients = 0;
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    for (int position = 0; position < mbist::kPositions; ++position) {
      const mbist::Answers& answers = session.answers[partition][position];
      bool kept = false;
      uint32_t kept_count = 0;
      for (int spare = 0; spare < mbist::kMaxSpares; ++spare) {
        kept = kept || answers.kept[spare];
        kept_count += answers.kept[spare];
        session.transients += answers.released[spare];
      }
      const bool failed = answers.unrepairable || (!config.repair && kept);
      if (failed) {
        session.memory_error = true;
        if (partition != mbist::kShared) session.fence |= 1u << partition;
      } else {
        session.repairs += kept_count;
      }
    }
  }
  if (!config.repair) session.repairs = 0;
  session.result = session.memory_error ? mbist::kResultFail
                   : config.repair && session.repairs > 0 ? mbist::kResultRepaired
                                                           : mbist::kResultPass;
  return session;
}

// Registers after an aborted MBIST session whose MARCH had begun, against the prediction
inline void check_aborted_prediction(TestContext& test, const Access& access, const AbortedPrediction& prediction,
                                     const Counters& before, uint32_t extra_errors, const std::string& what) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    test.check_eq(access.read(kRegMbistFailMap + 4 * uint32_t(partition)), prediction.fail_map[partition],
                  what + ": MBIST_FAIL_MAP" + std::to_string(partition));
  check_aborted_mbist(test, access, before, extra_errors, what);
  test.check_eq((access.read(kRegMbistStatus) >> 3) & 1, uint32_t(prediction.pass2), what + ": MBIST_STATUS.PASS2");

  const uint32_t fail_status = access.read(kRegMemFailStatus);
  test.check_eq(fail_status & 0x7F, uint32_t(prediction.fifo.size()), what + ": MEM_FAIL_STATUS entries");
  test.check_eq(fail_status >> 16, 0u, what + ": MEM_FAIL_STATUS dropped");
  for (size_t index = 0; index < prediction.fifo.size(); ++index) {
    const uint32_t seen = access.read(kRegMemFailEntry);
    test.check_eq(seen, prediction.fifo[index].reg(),
                  what + ": memory fail entry " + std::to_string(index) + " (" + describe(prediction.fifo[index]) + ")");
  }
  test.check_eq(access.read(kRegMemFailEntry), 0u, what + ": MEM_FAIL_ENTRY with the FIFO empty");
}

// A one-read corruption of one address
inline macro::Fault transient_at(int address, uint64_t mask) {
  macro::Fault fault;
  fault.kind = macro::FaultKind::kTransient;
  fault.address = address;
  fault.mask = mask;
  return fault;
}

// MEM_FAIL_ENTRY images, in fail order over both passes, of a stuck-at-1 column at bit
// of every word of a collar without spares, at the given width and words per row: every
// read whose expected bit is 0 fails
inline std::vector<uint32_t> stuck_column_fails(const mbist::Config& config, uint32_t depth, int partition,
                                                int position, int width, int words_per_row, int bit) {
  std::vector<uint32_t> fails;
  for (int pass = 0; pass < 2; ++pass) {
    for (const mbist::Operation& op : mbist::class_stream(config, depth)) {
      if (op.pause || op.write) continue;
      if ((mbist::background_word(op.background, op.address, width, words_per_row, op.invert) >> bit) & 1) continue;
      mbist::FifoEntry entry;
      entry.partition = partition;
      entry.position = position;
      entry.address = op.address;
      entry.operation = op.operation;
      entry.element = op.element;
      entry.background = op.background;
      entry.pass2 = pass == 1;
      fails.push_back(entry.reg());
    }
  }
  return fails;
}

// Session types in the order the sessions end, told apart by the MBIST-active levels
struct SessionTypes {
  std::vector<bool> mbist;
  bool in_session = false;
  bool active_seen = false;
  int callback = -1;

  void attach(Harness& harness) {
    callback = harness.add_callback([this](Harness& h) {
      if (h.ports().busy && CommandMonitor::any_active(h)) active_seen = true;
      if (in_session && !h.ports().busy) mbist.push_back(active_seen);
      if (!in_session && h.ports().busy) active_seen = false;
      in_session = h.ports().busy;
    });
  }
  void detach(Harness& harness) { harness.remove_callback(callback); }
};

// One completed session programmed and started through the given master and read back
// through readback (the same master when null), checked in full against the model:
// command schedule, registers, counters, alarms, IRQ_STATUS.DONE and every macro word.
// With clear_status false, ERROR and FENCE keep the bits of earlier sessions.
inline mbist::Session run_checked(TestContext& test, Harness& harness, mbist::Model& model, CommandMonitor& monitor,
                                  const Access& access, const mbist::Config& config, bool clear_status,
                                  const Access* readback = nullptr);

// Registers of a completed session against the model, when ERROR and FENCE were not
// cleared before it: both are sticky, so they hold the earlier bits as well
inline void check_mbist_sticky(TestContext& test, const Access& access, const mbist::Session& expected,
                               const Counters& before, uint32_t errors_before, uint32_t fence_before) {
  mbist::Session sticky = expected;
  sticky.fence |= fence_before;
  MbistCheck options;
  options.extra_errors = errors_before & ~kErrorMemory;
  if (errors_before & kErrorMemory) sticky.memory_error = true;
  check_mbist(test, access, sticky, before, options);
}

inline mbist::Session run_checked(TestContext& test, Harness& harness, mbist::Model& model, CommandMonitor& monitor,
                                  const Access& access, const mbist::Config& config, bool clear_status,
                                  const Access* readback) {
  const Access& check = readback != nullptr ? *readback : access;
  if (clear_status) {
    access.write(WKL_REG_ERROR, kErrorAll);
    access.write(WKL_REG_FENCE, 0xFFFF);
  }
  access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  const uint32_t errors_before = access.read(WKL_REG_ERROR) & kErrorAll;
  const uint32_t fence_before = access.read(WKL_REG_FENCE);
  program_mbist(access, config);
  const Counters before = read_counters(access);
  model.load_macros(macro::all());
  const mbist::Session expected = model.run(config);
  test.check(!expected.unknown_read, "the model read a spare word that it does not know");
  monitor = CommandMonitor{};
  access.write(WKL_REG_CTRL, kCtrlMbistStart);
  wait_idle(test, harness, 400000);
  harness.step(2);

  check_schedule(test, monitor, config, expected, harness_stages(harness));
  check_mbist_sticky(test, check, expected, before, errors_before, fence_before);
  const uint32_t errors = check.read(WKL_REG_ERROR) & kErrorAll;
  test.check_eq(harness.ports().alarm, errors, "lbist_soc_alarm against ERROR");
  test.check_eq(harness.ports().fence, check.read(WKL_REG_FENCE), "lbist_soc_fence against FENCE");
  test.check(check.read(WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK, "IRQ_STATUS.DONE after the session");
  check_macros(test, model);
  check_accelerator(test, harness);
  return expected;
}

}  // namespace wkl::tests
