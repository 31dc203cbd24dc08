// The harness's collars and behavioural macros on their own, against the memory BIST
// model
//
// A C++ stand-in for the controller drives the collar paths of wkl_tb_memories with the
// command schedule, the status queries and the repair-chain timing of the interface
// specification, at the stage count the binary was built with. It collects the fail bits
// into a fail map and a FIFO by the specification's push rule and compares them, the
// query answers, the captured chains, the macro words and functional reads with the
// model.
#include <array>
#include <memory>
#include <random>
#include <set>
#include <sstream>

#include "Vwkl_tb_memories.h"
#include "macro_store.h"
#include "memories_layout.h"
#include "test_registry.h"
#include "verilated.h"
#include "wkl_model_mbist.h"

using namespace wkl;
using wkl::tests::harness_layout;
namespace mbist = wkl::model::mbist;

namespace {

constexpr uint32_t kOpRead = 0;
constexpr uint32_t kOpWrite = 1;
constexpr uint32_t kOpStart = 2;
constexpr uint32_t kOpStartFresh = 3;
constexpr uint32_t kOpPass2 = 4;
constexpr uint32_t kOpQuery = 5;
constexpr uint32_t kOpCommit = 6;
constexpr uint32_t kOpDiscard = 7;
constexpr uint32_t kChainCapture = 8;
constexpr uint32_t kChainUpdate = 4;
constexpr uint32_t kChainShift = 2;

uint32_t command(uint32_t op, uint32_t addr = 0, uint32_t background = 0, bool invert = false, bool pass2 = false) {
  return 1u << 19 | op << 16 | (addr & 0xFFF) << 4 | (background & 3) << 2 | uint32_t(invert) << 1 |
         uint32_t(pass2);
}

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

// The collar paths as the block would drive and sample them. A value set while edge()
// is n is on the port from edge n, and outputs read while edge() is n are those from
// edge n.
class Bench {
 public:
  explicit Bench(TestContext& test)
      : test_(test), context_(std::make_unique<VerilatedContext>()), model_(harness_layout()) {
    context_->randReset(2);
    context_->randSeed(static_cast<int>(1 + test.seed() % 0x7FFFFFFEull));
    context_->fatalOnError(false);
    macro::reset_store(test.seed());
    top_ = std::make_unique<Vwkl_tb_memories>(context_.get(), "top");
    top_->rst_core_n = 0;
    top_->collar_por_n = 0;
    top_->pe_gate_closed = 0;
    top_->pe_clk_force = 0xFFFF;
    top_->part_macro_wblock = 0;
    top_->func_valid = 0;
    clear_ports();
    top_->clk_core = 0;
    top_->part_clk = 0;
    top_->eval();
    tick();
    tick();
    top_->rst_core_n = 1;
    top_->collar_por_n = 0x1FFFF;
    tick();
    model_.load_macros(macro::all());
  }

  ~Bench() {
    if (top_) top_->final();
  }

  mbist::Model& model() { return model_; }
  int stages() const { return stages_; }
  uint64_t edge() const { return edge_; }

  void tick() {
    top_->clk_core = 0;
    top_->part_clk = 0;
    top_->eval();
    top_->clk_core = 1;
    top_->part_clk = 0x1FFFF;
    top_->eval();
    ++edge_;
    if (context_->gotError()) test_.fail("assertion failed at edge " + std::to_string(edge_) + ", see the log");
  }

  void set_command(int partition, uint32_t word) {
    for (int bit = 0; bit < 20; ++bit) {
      const int index = partition * 20 + bit;
      uint32_t& target = top_->lbist_mem_cmd[index / 32];
      target = ((word >> bit) & 1) ? target | 1u << (index % 32) : target & ~(1u << (index % 32));
    }
  }

  void set_chain(int partition, uint32_t control) {
    for (int bit = 0; bit < 4; ++bit) {
      const int index = partition * 4 + bit;
      uint32_t& target = top_->lbist_mem_chain[index / 32];
      target = ((control >> bit) & 1) ? target | 1u << (index % 32) : target & ~(1u << (index % 32));
    }
  }

  void clear_ports() {
    for (int word = 0; word < 17; ++word) top_->lbist_mem_active[word] = 0;
    for (int word = 0; word < 11; ++word) top_->lbist_mem_cmd[word] = 0;
    for (int word = 0; word < 3; ++word) top_->lbist_mem_chain[word] = 0;
  }

  void power_on_reset(int partition) {
    top_->collar_por_n = 0x1FFFF & ~(1u << partition);
    top_->eval();
    tick();
    top_->collar_por_n = 0x1FFFF;
    tick();
    for (int position : wkl::tests::collar_positions(model_.layout(), partition)) model_.power_on_reset(partition, position);
  }

  void add_fault(int partition, int position, const macro::Fault& fault) {
    macro::get(macro::macro_id(partition, position)).add_fault(fault);
  }

  // Functional access, with the model alongside
  void func_write(int partition, int position, int address, uint64_t data) {
    top_->func_valid = 1;
    top_->func_write = 1;
    top_->func_partition = uint8_t(partition);
    top_->func_position = uint8_t(position);
    top_->func_addr = uint16_t(address);
    top_->func_write_data = data;
    tick();
    top_->func_valid = 0;
    top_->func_write = 0;
    model_.functional_write(partition, position, address, data);
  }

  uint64_t func_read_checked(int partition, int position, int address) {
    top_->func_valid = 1;
    top_->func_write = 0;
    top_->func_partition = uint8_t(partition);
    top_->func_position = uint8_t(position);
    top_->func_addr = uint16_t(address);
    tick();
    top_->func_valid = 0;
    const uint64_t seen = top_->func_read_data;
    const uint64_t expected = model_.functional_read(partition, position, address);
    test_.check_eq(seen, expected,
                   "functional read of partition " + std::to_string(partition) + " position " +
                       std::to_string(position) + " address " + std::to_string(address));
    return seen;
  }

  // One completed session from edge M, checked against the model
  mbist::Session run(const mbist::Config& config) {
    model_.load_macros(macro::all());
    const mbist::Session expected = model_.run(config);
    test_.check(!expected.unknown_read, "the model read a spare word that it does not know");
    const int stages = stages_;
    const std::vector<mbist::Operation> cluster = mbist::class_stream(config, config.depth_cluster);
    const std::vector<mbist::Operation> shared = mbist::class_stream(config, config.depth_shared);

    // Commands by offset from M, [0] the clusters and [1] the shared partition
    std::vector<std::array<uint32_t, 2>> schedule;
    auto at = [&schedule](uint64_t offset) -> std::array<uint32_t, 2>& {
      if (schedule.size() <= offset) schedule.resize(offset + 1, {0, 0});
      return schedule[offset];
    };
    const uint32_t start = command(config.fresh ? kOpStartFresh : kOpStart);
    at(0) = {start, start};
    for (int pass = 1; pass <= (expected.pass2 ? 2 : 1); ++pass) {
      const uint64_t base = pass == 1 ? 1 : expected.stream + 2 * uint64_t(stages) + 9;
      if (pass == 2) at(base - 1) = {command(kOpPass2), command(kOpPass2)};
      for (uint64_t index = 0; index < expected.stream; ++index) {
        for (int side = 0; side < 2; ++side) {
          const std::vector<mbist::Operation>& stream = side == 0 ? cluster : shared;
          if (index >= stream.size() || stream[index].pause) continue;
          const mbist::Operation& op = stream[index];
          at(base + index)[side] = command(op.write ? kOpWrite : kOpRead, uint32_t(op.address), uint32_t(op.background),
                                           op.invert, pass == 2);
        }
      }
    }
    const uint64_t collect = expected.collect_offset(stages);
    for (uint32_t query = 0; query < uint32_t(mbist::kQueries); ++query)
      at(collect + query) = {command(kOpQuery, query), command(kOpQuery, query)};
    const uint32_t end = command(config.repair ? kOpCommit : kOpDiscard);
    at(expected.commit_offset(stages)) = {end, end};
    const uint64_t fall = expected.active_fall_offset(stages);

    // Drive from edge M, and take each edge's fail bits as the block would sample them
    std::vector<std::array<uint32_t, mbist::kPartitions>> fails;
    const uint64_t settle = 2 * uint64_t(stages) + 8;
    for (uint64_t offset = 0; offset <= fall + settle; ++offset) {
      for (int partition = 0; partition < mbist::kPartitions; ++partition) {
        const bool shared_side = partition == mbist::kShared;
        set_command(partition, offset < schedule.size() ? schedule[offset][shared_side] : 0);
        top_->lbist_mem_active[partition] =
            offset < fall ? (shared_side ? config.positions_shared : config.positions_cluster) : 0;
      }
      tick();
      std::array<uint32_t, mbist::kPartitions> bits{};
      for (int partition = 0; partition < mbist::kPartitions; ++partition) bits[partition] = top_->mem_lbist_fail[partition];
      fails.push_back(bits);
    }
    clear_ports();

    // A command on the port from edge M + o has its fail bit from edge M + o + 2K + 4
    std::array<uint32_t, mbist::kPartitions> fail_map{};
    std::vector<uint32_t> fifo;
    uint32_t dropped = 0;
    std::array<std::array<uint32_t, mbist::kQueries>, mbist::kPartitions> answers{};
    for (uint64_t offset = 0; offset + 2 * stages + 4 < fails.size() + 1; ++offset) {
      const std::array<uint32_t, mbist::kPartitions>& bits = fails[offset + 2 * stages + 3];
      std::vector<uint32_t> entries;
      for (int partition = 0; partition < mbist::kPartitions; ++partition) {
        const uint32_t word = offset < schedule.size() ? schedule[offset][partition == mbist::kShared] : 0;
        const uint32_t op = (word >> 16) & 7;
        if (!(word >> 19) || (op != kOpRead && op != kOpQuery)) {
          if (bits[partition] != 0)
            test_.fail("fail bits " + hex(bits[partition]) + " of partition " + std::to_string(partition) +
                       " for a command without an answer, M + " + std::to_string(offset));
          continue;
        }
        if (op == kOpQuery) {
          answers[partition][(word >> 4) & 0xF] = bits[partition];
          continue;
        }
        fail_map[partition] |= bits[partition];
        for (int position = 0; position < mbist::kPositions; ++position) {
          if (!((bits[partition] >> position) & 1)) continue;
          const mbist::Operation& op_tag = (partition == mbist::kShared ? shared : cluster)[
              (word & 1) ? offset - (expected.stream + 2 * stages + 9) : offset - 1];
          mbist::FifoEntry entry;
          entry.partition = partition;
          entry.position = position;
          entry.address = op_tag.address;
          entry.operation = op_tag.operation;
          entry.element = op_tag.element;
          entry.background = op_tag.background;
          entry.pass2 = word & 1;
          entries.push_back(entry.reg());
        }
      }
      if (entries.empty()) continue;
      size_t drops = entries.size();
      if (fifo.size() < size_t(mbist::kFifoDepth)) {
        fifo.push_back(entries.front());
        --drops;
      }
      dropped = uint32_t(std::min<uint64_t>(dropped + drops, mbist::kDropLimit));
    }

    for (int partition = 0; partition < mbist::kPartitions; ++partition)
      test_.check_eq(fail_map[partition], expected.fail_map[partition], "fail map of partition " + std::to_string(partition));
    test_.check_eq(fifo.size(), expected.fifo.size(), "FIFO entries");
    test_.check_eq(dropped, expected.dropped, "FIFO drops");
    for (size_t index = 0; index < fifo.size(); ++index)
      test_.check_eq(fifo[index], expected.fifo[index].reg(), "FIFO entry " + std::to_string(index));
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      for (int position : wkl::tests::collar_positions(model_.layout(), partition)) {
        const std::string where = " of partition " + std::to_string(partition) + " position " + std::to_string(position);
        const mbist::Answers& want = expected.answers[partition][position];
        const int spares = model_.layout().at(partition, position).spares;
        auto answer = [&](int query) { return ((answers[partition][query] >> position) & 1) != 0; };
        test_.check_eq(answer(0), want.unrepairable, "UNREPAIRABLE" + where);
        for (int spare = 0; spare < mbist::kMaxSpares; ++spare) {
          test_.check_eq(answer(1 + spare), spare < spares && want.kept[spare], "KEPT " + std::to_string(spare) + where);
          test_.check_eq(answer(5 + spare), spare < spares && want.released[spare],
                         "RELEASED " + std::to_string(spare) + where);
        }
      }
    }
    check_macros();
    check_chains();
    return expected;
  }

  void check_macros() {
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      for (int position : wkl::tests::collar_positions(model_.layout(), partition)) {
        const macro::Macro& seen = macro::get(macro::macro_id(partition, position));
        macro::Macro& expected = model_.macro(partition, position);
        for (int address = 0; address < seen.depth(); ++address)
          test_.check_eq(seen.peek(address), expected.peek(address),
                         "macro word " + std::to_string(address) + " of partition " + std::to_string(partition) +
                             " position " + std::to_string(position));
      }
    }
  }

  // Capture, then shift the whole chain out with zeros in. Returns the chain, bit 0
  // nearest the input.
  std::vector<bool> read_chain(int partition) {
    const int length = model_.layout().chain_bits(partition);
    set_chain(partition, kChainCapture);
    tick();
    set_chain(partition, 0);
    for (int count = 0; count < stages_ + 3; ++count) tick();
    std::vector<int> out{int((top_->mem_lbist_chain >> partition) & 1)};
    for (int shift = 0; shift < length + 2 * stages_ + 2; ++shift) {
      set_chain(partition, shift < length ? kChainShift : 0);
      tick();
      out.push_back((top_->mem_lbist_chain >> partition) & 1);
    }
    set_chain(partition, 0);
    // Shift j is on the port from edge s + j and its out bit from edge s + 2K + j
    std::vector<bool> bits(size_t(length), false);
    for (int shift = 0; shift < length; ++shift) bits[size_t(length - 1 - shift)] = out[size_t(2 * stages_ + shift)];
    return bits;
  }

  void check_chains() {
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      const std::vector<bool> expected = model_.chain(partition);
      if (read_chain(partition) != expected) test_.fail("captured chain of partition " + std::to_string(partition));
    }
  }

  // Shifts a chain image in and updates, in the model too
  void write_chain(int partition, const std::vector<bool>& bits) {
    const int length = int(bits.size());
    for (int shift = 0; shift < length; ++shift) {
      set_chain(partition, kChainShift | uint32_t(bits[size_t(length - 1 - shift)]));
      tick();
    }
    set_chain(partition, 0);
    for (int count = 0; count < stages_ + 3; ++count) tick();
    set_chain(partition, kChainUpdate);
    tick();
    set_chain(partition, 0);
    for (int count = 0; count < stages_ + 3; ++count) tick();
    model_.update(partition, bits);
  }

 private:
  TestContext& test_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vwkl_tb_memories> top_;
  mbist::Model model_;
  uint64_t edge_ = 0;
  int stages_ = WKL_MBIST_STAGES;
};

macro::Fault stuck_at(int address, int bit, int value) {
  macro::Fault fault;
  fault.address = address;
  fault.bit = bit;
  fault.value = value;
  return fault;
}

}  // namespace

// Every fault type in collars of every shape, in one session of March C- and one over all
// four backgrounds, then a fresh analysis without repair
WKL_TEST(memories_faults) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 41 + 3);
  bench.add_fault(3, 0, stuck_at(2, 5, 1));
  bench.add_fault(3, 0, stuck_at(17, 5, 1));
  bench.add_fault(3, 0, stuck_at(30, 5, 1));
  bench.add_fault(5, 0, stuck_at(9, 11, 0));
  bench.add_fault(8, 1, stuck_at(11, 1, 1));
  bench.add_fault(mbist::kShared, 3, stuck_at(7, 9, 0));
  macro::Fault transient;
  transient.kind = macro::FaultKind::kTransient;
  transient.address = 4;
  transient.mask = 2;
  bench.add_fault(7, 2, transient);
  macro::Fault coupling;
  coupling.kind = macro::FaultKind::kCoupling;
  coupling.aggressor_address = 3;
  coupling.aggressor_bit = 1;
  coupling.aggressor_edge = macro::Edge::kRise;
  coupling.address = 9;
  coupling.bit = 4;
  bench.add_fault(9, 2, coupling);
  macro::Fault transition;
  transition.kind = macro::FaultKind::kTransition;
  transition.address = int(random() % 12);
  transition.bit = int(random() % 16);
  transition.value = 0;
  bench.add_fault(10, 1, transition);
  macro::Fault none;
  none.kind = macro::FaultKind::kDecoderNone;
  none.address = 33;
  bench.add_fault(mbist::kShared, 0, none);
  macro::Fault alias;
  alias.kind = macro::FaultKind::kDecoderAlias;
  alias.address = 20;
  alias.alias_address = 6;
  bench.add_fault(13, 2, alias);

  mbist::Config config;
  config.depth_cluster = 32;
  config.depth_shared = 64;
  const mbist::Session first = bench.run(config);
  test.check_eq(first.result, int(mbist::kResultFail), "model result of the first session");
  test.check(first.transients == 1, "model transient count");
  for (int address : {9, 33}) {
    const int partition = address == 9 ? 5 : mbist::kShared;
    const int position = address == 9 ? 0 : 0;
    bench.func_write(partition, position, address, 0xFFFF);
    bench.func_read_checked(partition, position, address);
  }
  config.backgrounds = 0xF;
  bench.run(config);
  config.backgrounds = 1;
  config.fresh = true;
  config.repair = false;
  bench.run(config);
}

// Random march tables, depths, position masks, faults and committed repairs, a few
// sessions each on the repairs of the last
WKL_TEST(memories_random) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 43 + 17);
  const mbist::Layout layout = harness_layout();
  for (int session = 0; session < 6; ++session) {
    mbist::Config config;
    config.depth_cluster = 1 + uint32_t(random() % 32);
    config.depth_shared = 1 + uint32_t(random() % 64);
    config.backgrounds = uint32_t(random() % 16);
    config.pause_length = uint32_t(random() % 4);
    config.march_length = uint32_t(random() % 10);
    config.repair = random() % 4 != 0;
    config.fresh = random() % 4 == 0;
    config.positions_cluster = uint32_t(random());
    config.positions_shared = uint32_t(random());
    for (int element = 0; element < mbist::kElements; ++element) {
      uint32_t value = uint32_t(random()) & 0xFFFFF;
      if (element == 0) value |= 0x100;
      config.march[element] = value;
    }
    for (int count = 0; count < 5; ++count) {
      const int partition = int(random() % mbist::kPartitions);
      const std::vector<int> positions = wkl::tests::collar_positions(layout, partition);
      const int position = positions[random() % positions.size()];
      const mbist::CollarParams& params = layout.at(partition, position);
      macro::Fault fault;
      fault.kind = macro::FaultKind(random() % 6);
      fault.address = int(random() % uint64_t(params.depth));
      fault.bit = int(random() % uint64_t(params.width));
      fault.value = int(random() & 1);
      fault.aggressor_address = int(random() % uint64_t(params.depth));
      fault.aggressor_bit = int(random() % uint64_t(params.width));
      fault.aggressor_edge = macro::Edge(random() % 3);
      fault.flip = random() & 1;
      fault.alias_address = int(random() % uint64_t(params.depth));
      fault.mask = 1ull << (random() % uint64_t(params.width));
      fault.skip = int(random() % 3);
      if (fault.kind == macro::FaultKind::kCoupling && fault.aggressor_address == fault.address) continue;
      bench.add_fault(partition, position, fault);
    }

    // Random committed repairs through the chain, two spares at one address included
    for (int count = 0; count < 3 && (random() & 1); ++count) {
      const int partition = int(random() % mbist::kPartitions);
      for (int position : wkl::tests::collar_positions(layout, partition)) {
        const mbist::CollarParams& params = layout.at(partition, position);
        for (int spare = 0; spare < params.spares; ++spare) {
          mbist::Spare& entry = bench.model().collar(partition, position).committed[spare];
          entry.valid = random() % 3 == 0;
          entry.retired = !entry.valid && random() % 4 == 0;
          entry.addr = int(random() % uint64_t(params.depth));
          if (spare > 0 && random() % 3 == 0)
            entry.addr = bench.model().collar(partition, position).committed[0].addr;
        }
      }
      bench.write_chain(partition, bench.model().chain(partition));
    }
    bench.run(config);
  }
}

// A spare of the starting repair that fails in pass 1, with and without a free spare
// (its word is primed through functional writes and a chain update), and a collar
// power-on reset that clears the committed repair and its retired bits
WKL_TEST(memories_failing_spare) {
  Bench bench(test);
  const int cluster = 6;
  const int position = 0;
  const int moved = 13;
  const int partner = 20;
  const int primed = 4;
  const mbist::Layout& layout = bench.model().layout();
  const mbist::CollarParams& params = layout.at(cluster, position);

  // Chain image with the given spares in the collar under test
  auto chain_with = [&](const std::vector<mbist::Spare>& spares) {
    for (size_t spare = 0; spare < spares.size(); ++spare)
      bench.model().collar(cluster, position).committed[spare] = spares[spare];
    return bench.model().chain(cluster);
  };
  auto prime = [&](bool partner_in_service) {
    std::vector<mbist::Spare> spares(2);
    spares[0] = {true, false, primed};
    spares[1] = {true, false, partner};
    bench.write_chain(cluster, chain_with(spares));
    bench.func_write(cluster, position, primed, 0xFFFF);
    bench.func_write(cluster, position, partner, 0);
    spares[0].addr = moved;
    spares[1].valid = partner_in_service;
    bench.write_chain(cluster, chain_with(spares));
    for (int address = 0; address < params.depth; ++address)
      if (address != moved) bench.func_write(cluster, position, address, 0);
  };

  mbist::Config config;
  config.depth_cluster = 32;
  config.depth_shared = 64;
  config.march_length = 7;
  config.march = {0x00000001, 0x00000101, 0x00000C02, 0x00000602, 0x00000C0A, 0x0000060A, 0x00000001, 0x00000001};

  // Every other word starts at 0, as the session's first read expects
  for (const auto& [id, memory] : macro::all())
    for (int address = 0; address < memory.depth(); ++address) macro::get(id).poke(address, 0);
  bench.model().load_macros(macro::all());
  prime(false);
  bench.add_fault(cluster, position, stuck_at(moved, 7, 1));
  mbist::Session session = bench.run(config);
  test.check_eq(session.result, int(mbist::kResultRepaired), "model result with a free spare");
  test.check(bench.model().collar(cluster, position).committed[0].retired, "model retired no spare");
  bench.func_write(cluster, position, moved, 0);
  bench.func_read_checked(cluster, position, moved);

  bench.power_on_reset(cluster);
  macro::get(macro::macro_id(cluster, position)).clear_faults();
  bench.check_chains();
  prime(true);
  session = bench.run(config);
  test.check_eq(session.result, int(mbist::kResultPass), "model result without a free spare");
  test.check(!bench.model().collar(cluster, position).committed[0].retired, "model retired a spare");
}
