// Memory BIST helpers shared by the top-level tests: registers, functional access, the
// repair chain, the command schedule and the check against the model

#pragma once

#include <algorithm>
#include <array>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "macro_store.h"
#include "memories_layout.h"
#include "session_util.h"
#include "wkl_model_mbist.h"

#ifdef WKL_HYBRID
#include "Vwkl_lbist_hybrid.h"
#else
#include "Vwkl_lbist_insys.h"
#endif

namespace wkl::tests {

namespace mbist = model::mbist;

// Registers of the memory BIST addition, at their offsets in the interface specification
constexpr uint32_t kCtrlMbistStart = 1u << 2;
constexpr uint32_t kStatusMbist = 1u << 15;
constexpr uint32_t kStatusChainBusy = 1u << 16;
constexpr uint32_t kErrorMemory = 1u << 4;
constexpr uint32_t kErrorWatchdog = 1u << 2;
constexpr uint32_t kErrorAbort = 1u << 3;
constexpr uint32_t kErrorAll = 0x1F;
constexpr uint32_t kIrqEnableMemory = 1u << 5;
constexpr uint32_t kRegCountRun = 0x054;
constexpr uint32_t kRegCountFail = 0x058;
constexpr uint32_t kRegCountAbort = 0x05C;
constexpr uint32_t kRegMbistFailMap = 0x400;
constexpr uint32_t kRegMemFailStatus = 0x444;
constexpr uint32_t kRegMemFailEntry = 0x448;
constexpr uint32_t kRegMbistStatus = 0x44C;
constexpr uint32_t kRegMbistCfg = 0x450;
constexpr uint32_t kRegMbistSched = 0x454;
constexpr uint32_t kRegMbistDepth = 0x458;
constexpr uint32_t kRegMbistPosClu = 0x45C;
constexpr uint32_t kRegMbistPosShr = 0x460;
constexpr uint32_t kRegMarchLength = 0x464;
constexpr uint32_t kRegPauseLength = 0x468;
constexpr uint32_t kRegMarchElem = 0x470;
constexpr uint32_t kRegCountMbist = 0x490;
constexpr uint32_t kRegCountRepair = 0x494;
constexpr uint32_t kRegCountTransient = 0x498;
constexpr uint32_t kRegChainSelect = 0x4A0;
constexpr uint32_t kRegChainCtrl = 0x4A4;
constexpr uint32_t kRegChainData = 0x4A8;
constexpr uint32_t kChainCapture = 1u << 0;
constexpr uint32_t kChainUpdate = 1u << 1;

// STATUS.RESULT of an MBIST session: pass and repaired read as pass
inline uint32_t status_result_of(int mbist_result) {
  switch (mbist_result) {
    case mbist::kResultFail: return WKL_RESULT_FAIL;
    case mbist::kResultAborted: return WKL_RESULT_ABORTED;
    default: return WKL_RESULT_PASS;
  }
}

// A session of the harness's depths: 32 words in the clusters, 64 in the shared banks
inline mbist::Config small_mbist_config() {
  mbist::Config config;
  config.depth_cluster = 32;
  config.depth_shared = 64;
  return config;
}

// Register access through either master
struct Access {
  std::function<uint32_t(uint32_t)> read;
  std::function<void(uint32_t, uint32_t)> write;
};

inline Access apb_access(TestContext& test, Harness& harness) {
  return {[&test, &harness](uint32_t addr) { return read_ok(test, harness, addr); },
          [&test, &harness](uint32_t addr, uint32_t data) { write_ok(test, harness, addr, data); }};
}

inline void program_mbist(const Access& access, const mbist::Config& config) {
  access.write(kRegMbistCfg, config.cfg_reg());
  access.write(kRegMbistDepth, config.depth_reg());
  access.write(kRegMbistPosClu, config.positions_cluster);
  access.write(kRegMbistPosShr, config.positions_shared);
  access.write(kRegMarchLength, config.march_length);
  access.write(kRegPauseLength, config.pause_length);
  for (int element = 0; element < mbist::kElements; ++element)
    access.write(kRegMarchElem + 4 * uint32_t(element), config.march[element]);
}

inline uint64_t start_mbist(TestContext& test, Harness& harness) {
  ApbHandle transfer = harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
  harness.wait(transfer);
  if (transfer->error) test.fail("CTRL.MBIST_START was refused");
  return transfer->end_edge;
}

// Faults in the harness's macros, by partition and position
inline void add_macro_fault(int partition, int position, const macro::Fault& fault) {
  macro::get(macro::macro_id(partition, position)).add_fault(fault);
}

inline macro::Fault stuck_at(int address, int bit, int value) {
  macro::Fault fault;
  fault.kind = macro::FaultKind::kStuckAt;
  fault.address = address;
  fault.bit = bit;
  fault.value = value;
  return fault;
}

// Functional access to one collar from the accelerator side, one cycle each
inline void func_write(Harness& harness, int partition, int position, int address, uint64_t data) {
  auto& top = harness.dut();
  top.tb_func_valid = 1;
  top.tb_func_write = 1;
  top.tb_func_partition = uint8_t(partition);
  top.tb_func_position = uint8_t(position);
  top.tb_func_addr = uint16_t(address);
  top.tb_func_write_data = data;
  harness.step();
  top.tb_func_valid = 0;
  top.tb_func_write = 0;
}

inline uint64_t func_read(Harness& harness, int partition, int position, int address) {
  auto& top = harness.dut();
  top.tb_func_valid = 1;
  top.tb_func_write = 0;
  top.tb_func_partition = uint8_t(partition);
  top.tb_func_position = uint8_t(position);
  top.tb_func_addr = uint16_t(address);
  harness.step();
  top.tb_func_valid = 0;
  return top.tb_func_read_data;
}

// Repair chain through the registers. Bits are numbered as the model numbers them, bit 0
// nearest the chain input.
inline void wait_chain_idle(TestContext& test, const Access& access) {
  for (int poll = 0; poll < 64; ++poll)
    if (!(access.read(WKL_REG_STATUS) & kStatusChainBusy)) return;
  test.fail("STATUS.CHAIN_BUSY still high after 64 polls");
}

// Captures a partition's chain and shifts it all out, zeros in
inline std::vector<bool> read_chain(TestContext& test, const Access& access, int partition, int length) {
  wait_chain_idle(test, access);
  access.write(kRegChainSelect, uint32_t(partition));
  access.write(kRegChainCtrl, kChainCapture);
  std::vector<bool> bits(size_t(length), false);
  const int words = (length + 31) / 32;
  for (int word = 0; word < words; ++word) {
    wait_chain_idle(test, access);
    access.write(kRegChainData, 0);
    wait_chain_idle(test, access);
    const uint32_t out = access.read(kRegChainData);
    for (int bit = 0; bit < 32; ++bit) {
      const int shifted = 32 * word + bit;
      if (shifted < length) bits[size_t(length - 1 - shifted)] = (out >> bit) & 1;
    }
  }
  return bits;
}

// Shifts a whole chain in, padded at the front, and updates
inline void write_chain(TestContext& test, const Access& access, int partition, const std::vector<bool>& bits) {
  const int length = int(bits.size());
  const int words = (length + 31) / 32;
  const int pad = 32 * words - length;
  wait_chain_idle(test, access);
  access.write(kRegChainSelect, uint32_t(partition));
  for (int word = 0; word < words; ++word) {
    uint32_t data = 0;
    for (int bit = 0; bit < 32; ++bit) {
      const int shifted = 32 * word + bit;
      if (shifted >= pad && bits[size_t(32 * words - 1 - shifted)]) data |= 1u << bit;
    }
    wait_chain_idle(test, access);
    access.write(kRegChainData, data);
  }
  wait_chain_idle(test, access);
  access.write(kRegChainCtrl, kChainUpdate);
  wait_chain_idle(test, access);
}

inline std::string describe_segment(const mbist::Layout& layout, int partition, const std::vector<bool>& bits) {
  std::string text;
  int offset = 0;
  for (int position : collar_positions(layout, partition)) {
    const int length = layout.at(partition, position).segment_bits();
    text += " position " + std::to_string(position) + ":";
    for (int bit = 0; bit < length; ++bit) text += bits[size_t(offset + bit)] ? '1' : '0';
    offset += length;
  }
  return text;
}

// Every partition's captured chain against the model: committed repairs and status
inline void check_chains(TestContext& test, const Access& access, const mbist::Model& model) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    const std::vector<bool> expected = model.chain(partition);
    const std::vector<bool> seen = read_chain(test, access, partition, int(expected.size()));
    if (seen != expected)
      test.fail("repair chain of partition " + std::to_string(partition) + ": expected" +
                describe_segment(model.layout(), partition, expected) + ", seen" +
                describe_segment(model.layout(), partition, seen));
  }
}

// Every macro word against the model's copy
inline void check_macros(TestContext& test, mbist::Model& model) {
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    for (int position : collar_positions(model.layout(), partition)) {
      const macro::Macro& seen = macro::get(macro::macro_id(partition, position));
      macro::Macro& expected = model.macro(partition, position);
      for (int address = 0; address < seen.depth(); ++address)
        if (seen.peek(address) != expected.peek(address))
          test.fail("macro word " + std::to_string(address) + " of partition " + std::to_string(partition) +
                    " position " + std::to_string(position) + ": expected " + hex(expected.peek(address)) +
                    ", seen " + hex(seen.peek(address)));
    }
  }
}

inline std::string describe(const mbist::FifoEntry& entry) {
  std::ostringstream text;
  text << "partition " << entry.partition << " position " << entry.position << " address " << entry.address
       << " element " << entry.element << " operation " << entry.operation << " background " << entry.background
       << (entry.pass2 ? " pass 2" : " pass 1");
  return text.str();
}

// Counter values before a session, to check the increments
struct Counters {
  uint32_t run = 0;
  uint32_t fail = 0;
  uint32_t abort = 0;
  uint32_t mbist = 0;
  uint32_t repair = 0;
  uint32_t transient = 0;
};

inline Counters read_counters(const Access& access) {
  Counters counters;
  counters.run = access.read(kRegCountRun);
  counters.fail = access.read(kRegCountFail);
  counters.abort = access.read(kRegCountAbort);
  counters.mbist = access.read(kRegCountMbist);
  counters.repair = access.read(kRegCountRepair);
  counters.transient = access.read(kRegCountTransient);
  return counters;
}

struct MbistCheck {
  // ERROR bits expected besides MEMORY, and the result when it differs from the model's
  uint32_t extra_errors = 0;
  int result = -1;
  bool fifo = true;
};

// Everything a finished MBIST session leaves in the registers, against the model
inline void check_mbist(TestContext& test, const Access& access, const mbist::Session& expected,
                        const Counters& before, const MbistCheck& options = {}) {
  const int result = options.result >= 0 ? options.result : expected.result;
  const uint32_t status = access.read(WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), "STATUS.BUSY after the MBIST session");
  test.check((status & kStatusMbist) != 0, "STATUS.MBIST after the MBIST session");
  test.check_eq(status_result(status), status_result_of(result), "STATUS.RESULT");
  const uint32_t mbist_status = access.read(kRegMbistStatus);
  test.check_eq(mbist_status & 7, uint32_t(result), "MBIST_STATUS.RESULT");
  test.check_eq((mbist_status >> 3) & 1, uint32_t(expected.pass2), "MBIST_STATUS.PASS2");

  const uint32_t errors = (expected.memory_error ? kErrorMemory : 0) | options.extra_errors;
  test.check_eq(access.read(WKL_REG_ERROR) & kErrorAll, errors, "ERROR");
  test.check_eq(access.read(WKL_REG_FENCE), expected.fence, "FENCE");

  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    test.check_eq(access.read(kRegMbistFailMap + 4 * uint32_t(partition)), expected.fail_map[partition],
                  "MBIST_FAIL_MAP" + std::to_string(partition));

  const Counters after = read_counters(access);
  test.check_eq(after.run - before.run, 1u, "COUNT_RUN increment");
  test.check_eq(after.mbist - before.mbist, 1u, "COUNT_MBIST increment");
  test.check_eq(after.fail - before.fail, uint32_t(result == mbist::kResultFail), "COUNT_FAIL increment");
  test.check_eq(after.abort - before.abort, uint32_t(result == mbist::kResultAborted), "COUNT_ABORT increment");
  test.check_eq(after.repair - before.repair, expected.repairs, "COUNT_REPAIR increment");
  test.check_eq(after.transient - before.transient, expected.transients, "COUNT_TRANSIENT increment");

  if (!options.fifo) return;
  const uint32_t fail_status = access.read(kRegMemFailStatus);
  test.check_eq(fail_status & 0x7F, uint32_t(expected.fifo.size()), "MEM_FAIL_STATUS entries");
  test.check_eq(fail_status >> 16, expected.dropped, "MEM_FAIL_STATUS dropped");
  for (size_t index = 0; index < expected.fifo.size(); ++index) {
    const uint32_t seen = access.read(kRegMemFailEntry);
    if (seen != expected.fifo[index].reg()) {
      mbist::FifoEntry decoded;
      decoded.address = int(seen & 0xFFF);
      decoded.operation = int((seen >> 12) & 7);
      decoded.element = int((seen >> 15) & 7);
      decoded.background = int((seen >> 18) & 3);
      decoded.pass2 = (seen >> 20) & 1;
      decoded.position = int((seen >> 21) & 31);
      decoded.partition = int((seen >> 26) & 31);
      test.fail("memory fail entry " + std::to_string(index) + ": expected " + describe(expected.fifo[index]) +
                ", seen " + (seen >> 31 ? describe(decoded) : std::string("an empty FIFO")));
    }
  }
  test.check_eq(access.read(kRegMemFailEntry), 0u, "MEM_FAIL_ENTRY with the FIFO empty");
}

// Collar paths at the block, seen at every edge: command and active level of cluster 0
// and of the shared partition, the first edge of START and the end of the session
struct CommandMonitor {
  struct Command {
    uint64_t cycle = 0;
    int partition = 0;
    uint32_t word = 0;
  };
  std::vector<Command> commands;
  uint64_t start_edge = 0;
  uint64_t active_fall_edge = 0;
  bool active_seen = false;
  bool scan_enable_seen = false;
  bool scan_in_changed = false;
  bool pe_force_dropped = false;
  bool clusters_differ = false;
  std::array<uint32_t, mbist::kPartitions> active_union{};
  uint32_t scan_in_hash = 0;
  bool in_session = false;

  static uint32_t command_word(const Harness& harness, int partition) {
    auto& top = const_cast<Harness&>(harness).dut();
    uint32_t word = 0;
    for (int bit = 0; bit < 20; ++bit) {
      const int index = partition * 20 + bit;
      if ((top.tb_mem_cmd[index / 32] >> (index % 32)) & 1) word |= 1u << bit;
    }
    return word;
  }

  static bool any_active(const Harness& harness) {
    auto& top = const_cast<Harness&>(harness).dut();
    for (int word = 0; word < 17; ++word)
      if (top.tb_mem_active[word] != 0) return true;
    return false;
  }

  static uint32_t scan_in(const Harness& harness) {
    auto& top = const_cast<Harness&>(harness).dut();
    uint32_t hash = 0;
    for (int word = 0; word < env::kChains / 32; ++word) hash = hash * 31 + top.lbist_chain_scan_in[word];
    return hash;
  }

  void attach(Harness& harness) {
    scan_in_hash = scan_in(harness);
    harness.add_callback([this](Harness& h) { observe(h); });
  }

  void observe(const Harness& harness) {
    const PortSnapshot& ports = harness.ports();
    if (ports.busy && !in_session) scan_in_hash = scan_in(harness);
    in_session = ports.busy;
    if (ports.busy) {
      if (ports.part_se != 0) scan_enable_seen = true;
      if (scan_in(harness) != scan_in_hash) scan_in_changed = true;
      if (start_edge != 0 && active_fall_edge == 0 && ports.pe_clk_force != 0xFFFF) pe_force_dropped = true;
    }
    const uint32_t cluster_word = command_word(harness, 0);
    for (int cluster = 1; cluster < mbist::kClusters; ++cluster)
      if (command_word(harness, cluster) != cluster_word) clusters_differ = true;
    auto& top = const_cast<Harness&>(harness).dut();
    for (int partition = 0; partition < mbist::kPartitions; ++partition) active_union[partition] |= top.tb_mem_active[partition];
    for (int partition : {0, mbist::kShared}) {
      const uint32_t word = command_word(harness, partition);
      if (!(word >> 19)) continue;
      commands.push_back({ports.cycle, partition, word});
      const uint32_t op = (word >> 16) & 7;
      if ((op == 2 || op == 3) && partition == 0 && start_edge == 0) start_edge = ports.cycle;
    }
    const bool active = any_active(harness);
    if (active) active_seen = true;
    if (active_seen && !active && active_fall_edge == 0) active_fall_edge = ports.cycle;
  }
};

// The command stream against the command schedule: START on edge M, every operation of
// both passes, the queries, COMMIT or DISCARD, and the active levels falling
inline void check_schedule(TestContext& test, const CommandMonitor& monitor, const mbist::Config& config,
                           const mbist::Session& expected, int stages) {
  test.check(monitor.start_edge != 0, "no START on the command port");
  const uint64_t start = monitor.start_edge;
  const std::vector<mbist::Operation> cluster = mbist::class_stream(config, config.depth_cluster);
  const std::vector<mbist::Operation> shared = mbist::class_stream(config, config.depth_shared);
  const uint64_t pass2_first = expected.stream + 2 * uint64_t(stages) + 9;

  std::vector<CommandMonitor::Command> wanted;
  const uint32_t start_op = config.fresh ? 3 : 2;
  for (int partition : {0, mbist::kShared}) wanted.push_back({start, partition, 1u << 19 | start_op << 16});
  for (int pass = 1; pass <= (expected.pass2 ? 2 : 1); ++pass) {
    const uint64_t base = pass == 1 ? start + 1 : start + pass2_first;
    if (pass == 2)
      for (int partition : {0, mbist::kShared})
        wanted.push_back({base - 1, partition, 1u << 19 | 4u << 16});
    for (uint64_t index = 0; index < expected.stream; ++index) {
      for (int partition : {0, mbist::kShared}) {
        const std::vector<mbist::Operation>& stream = partition == 0 ? cluster : shared;
        if (index >= stream.size() || stream[index].pause) continue;
        const mbist::Operation& op = stream[index];
        const uint32_t word = 1u << 19 | uint32_t(op.write) << 16 | uint32_t(op.address) << 4 |
                              uint32_t(op.background) << 2 | uint32_t(op.invert) << 1 | uint32_t(pass == 2);
        wanted.push_back({base + index, partition, word});
      }
    }
  }
  const uint64_t collect = start + expected.collect_offset(stages);
  for (uint32_t query = 0; query < uint32_t(mbist::kQueries); ++query)
    for (int partition : {0, mbist::kShared})
      wanted.push_back({collect + query, partition, 1u << 19 | 5u << 16 | query << 4});
  const uint32_t end_op = config.repair ? 6 : 7;
  for (int partition : {0, mbist::kShared})
    wanted.push_back({start + expected.commit_offset(stages), partition, 1u << 19 | end_op << 16});

  std::sort(wanted.begin(), wanted.end(), [](const auto& a, const auto& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.partition < b.partition;
  });
  const size_t count = std::min(wanted.size(), monitor.commands.size());
  for (size_t index = 0; index < count; ++index) {
    const auto& want = wanted[index];
    const auto& seen = monitor.commands[index];
    if (want.cycle != seen.cycle || want.partition != seen.partition || want.word != seen.word)
      test.fail("command " + std::to_string(index) + ": expected " + hex(want.word) + " to partition " +
                std::to_string(want.partition) + " on edge M + " + std::to_string(want.cycle - start) + ", seen " +
                hex(seen.word) + " to partition " + std::to_string(seen.partition) + " on edge M + " +
                std::to_string(seen.cycle - start));
  }
  test.check_eq(monitor.commands.size(), wanted.size(), "commands on the collar ports");
  test.check_eq(monitor.active_fall_edge - start, expected.active_fall_offset(stages),
                "edges from M to the active levels falling");
  test.check(!monitor.clusters_differ, "cluster commands differ from cluster 0's");
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    const uint32_t mask = partition == mbist::kShared ? config.positions_shared : config.positions_cluster;
    test.check_eq(monitor.active_union[partition], mask,
                  "positions whose active level rose in partition " + std::to_string(partition));
  }
  test.check(!monitor.scan_enable_seen, "a partition scan enable rose during the MBIST session");
  test.check(!monitor.scan_in_changed, "lbist_chain_scan_in changed during the MBIST session");
  test.check(!monitor.pe_force_dropped, "PE clock force not on in every cluster during MARCH");
}

// Runs one MBIST session with the model alongside: programs, starts, waits, and returns
// the model's prediction. The model takes the macros as they are at the start.
inline mbist::Session run_mbist(TestContext& test, Harness& harness, mbist::Model& model,
                                const mbist::Config& config, CommandMonitor* monitor = nullptr) {
  const Access access = apb_access(test, harness);
  access.write(WKL_REG_ERROR, kErrorAll);
  access.write(WKL_REG_FENCE, 0xFFFF);
  access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  program_mbist(access, config);
  model.load_macros(macro::all());
  const mbist::Session expected = model.run(config);
  test.check(!expected.unknown_read, "the model read a spare word that it does not know");
  if (monitor != nullptr) *monitor = CommandMonitor{};
  start_mbist(test, harness);
  wait_idle(test, harness, 200000);
  return expected;
}

inline int harness_stages(Harness& harness) { return int(harness.dut().tb_mbist_stages); }

}  // namespace wkl::tests
