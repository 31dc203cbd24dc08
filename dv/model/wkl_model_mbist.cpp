// Memory BIST reference model
#include "wkl_model_mbist.h"

#include <algorithm>
#include <stdexcept>

namespace wkl::model::mbist {

namespace {

uint64_t width_mask(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

uint32_t saturate(uint32_t value, uint32_t low, uint32_t high) { return std::min(std::max(value, low), high); }

}  // namespace

// Registers

uint32_t Element::reg() const {
  uint32_t value = uint32_t(ops & 7) | (down ? 1u << 3 : 0) | (pause ? 1u << 4 : 0);
  for (int op = 0; op < kOps; ++op) {
    if (write[op]) value |= 1u << (8 + 2 * op);
    if (invert[op]) value |= 1u << (9 + 2 * op);
  }
  return value;
}

Element Element::from_reg(uint32_t value) {
  Element element;
  element.ops = int(saturate(value & 7, 1, kOps));
  element.down = (value >> 3) & 1;
  element.pause = (value >> 4) & 1;
  for (int op = 0; op < kOps; ++op) {
    element.write[op] = (value >> (8 + 2 * op)) & 1;
    element.invert[op] = (value >> (9 + 2 * op)) & 1;
  }
  return element;
}

std::array<uint32_t, kElements> march_c_minus() {
  return {0x00000101, 0x00000C02, 0x00000602, 0x00000C0A, 0x0000060A, 0x00000001, 0x00000001, 0x00000001};
}

uint32_t Config::cfg_reg() const {
  return (repair ? 1u : 0) | (fresh ? 2u : 0) | ((backgrounds & 0xF) << 4);
}

uint32_t Config::depth_reg() const {
  return ((depth_cluster - 1) & 0xFFF) | (((depth_shared - 1) & 0xFFF) << 16);
}

int Config::elements() const { return int(saturate(march_length & 0xF, 1, kElements)); }

int CollarParams::address_width() const {
  int bits = 0;
  while ((1 << bits) < depth) ++bits;
  return bits;
}

int Layout::chain_bits(int partition) const {
  int bits = 0;
  for (int position = 0; position < kPositions; ++position)
    if (at(partition, position).present) bits += at(partition, position).segment_bits();
  return bits;
}

uint32_t FifoEntry::reg() const {
  return uint32_t(address & 0xFFF) | uint32_t(operation & 7) << 12 | uint32_t(element & 7) << 15 |
         uint32_t(background & 3) << 18 | (pass2 ? 1u << 20 : 0) | uint32_t(position & 31) << 21 |
         uint32_t(partition & 31) << 26 | 1u << 31;
}

// Backgrounds and streams

uint64_t background_word(int background, int address, int width, int words_per_row, bool invert) {
  const int row = address / words_per_row;
  uint64_t word = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int column = bit * words_per_row + address % words_per_row;
    int value = 0;
    switch (background) {
      case kCheckerboard: value = (row + column) & 1; break;
      case kRowStripe: value = row & 1; break;
      case kColumnStripe: value = column & 1; break;
      default: value = 0; break;
    }
    if (value) word |= uint64_t{1} << bit;
  }
  return invert ? ~word & width_mask(width) : word;
}

std::vector<Operation> class_stream(const Config& config, uint32_t depth) {
  std::vector<Operation> stream;
  const uint32_t backgrounds = (config.backgrounds & 0xF) == 0 ? 1u : config.backgrounds & 0xF;
  for (int background = 0; background < kBackgrounds; ++background) {
    if (!((backgrounds >> background) & 1)) continue;
    for (int index = 0; index < config.elements(); ++index) {
      const Element element = Element::from_reg(config.march[index]);
      for (uint32_t step = 0; step < depth; ++step) {
        const int address = int(element.down ? depth - 1 - step : step);
        for (int op = 0; op < element.ops; ++op) {
          Operation operation;
          operation.write = element.write[op];
          operation.invert = element.invert[op];
          operation.address = address;
          operation.element = index;
          operation.operation = op;
          operation.background = background;
          stream.push_back(operation);
        }
      }
      if (element.pause) {
        Operation pause;
        pause.pause = true;
        stream.insert(stream.end(), config.pause_length & 0xFFFFF, pause);
      }
    }
  }
  return stream;
}

// Session timing after edge M, from the command schedule

uint64_t Session::last_operation_offset(int stages) const {
  const uint64_t first = stream;
  return pass2 ? first + 2 * stages + 8 + stream : first;
}

uint64_t Session::collect_offset(int stages) const { return last_operation_offset(stages) + 2 * stages + 8; }
uint64_t Session::commit_offset(int stages) const { return last_operation_offset(stages) + 2 * stages + 17; }
uint64_t Session::active_fall_offset(int stages) const { return commit_offset(stages) + 2 * stages + 5; }
uint64_t Session::release_offset(int stages) const { return commit_offset(stages) + 3 * stages + 14; }

uint32_t aborted_fence(const std::array<uint32_t, kPartitions>& fail_map) {
  uint32_t fence = 0;
  for (int cluster = 0; cluster < kClusters; ++cluster)
    if (fail_map[cluster] != 0) fence |= 1u << cluster;
  return fence;
}

bool aborted_memory_error(const std::array<uint32_t, kPartitions>& fail_map) {
  for (uint32_t word : fail_map)
    if (word != 0) return true;
  return false;
}

// Collars

struct Model::Live {
  Repair pending{};
  std::array<bool, kMaxSpares> starting{};
  std::array<bool, kMaxSpares> fresh_spare{};
  std::array<bool, kMaxSpares> confirmed{};
  bool pass2 = false;
  bool fail = false;
  bool unrepairable = false;
  uint64_t first_bits = 0;
};

Model::Model(const Layout& layout) : layout_(layout) {}

bool Model::active(const Config& config, int partition, int position) const {
  const uint32_t mask = partition == kShared ? config.positions_shared : config.positions_cluster;
  return layout_.at(partition, position).present && ((mask >> position) & 1);
}

void Model::load_macros(const std::map<int, macro::Macro>& macros) {
  macros_.clear();
  for (int partition = 0; partition < kPartitions; ++partition) {
    for (int position = 0; position < kPositions; ++position) {
      if (!layout_.at(partition, position).present) continue;
      const int id = macro::macro_id(partition, position);
      auto found = macros.find(id);
      if (found == macros.end()) throw std::runtime_error("no macro behind collar " + std::to_string(id));
      macros_.emplace(id, found->second);
      CollarState& state = collar(partition, position);
      for (int spare = 0; spare < kMaxSpares; ++spare) {
        state.spare_stuck_mask[spare] = macro::spare_stuck_mask(id, spare);
        state.spare_stuck_value[spare] = macro::spare_stuck_value(id, spare);
      }
    }
  }
}

macro::Macro& Model::macro(int partition, int position) {
  auto found = macros_.find(macro::macro_id(partition, position));
  if (found == macros_.end()) throw std::runtime_error("model has no macro at this position");
  return found->second;
}

void Model::functional_write(int partition, int position, int address, uint64_t data) {
  const CollarParams& params = layout_.at(partition, position);
  CollarState& state = collar(partition, position);
  data &= width_mask(params.width);
  for (int spare = 0; spare < params.spares; ++spare) {
    if (state.committed[spare].valid && state.committed[spare].addr == address) {
      state.spare_word[spare] = data;
      state.spare_known[spare] = true;
    }
  }
  macro(partition, position).write(address, data);
}

uint64_t Model::functional_read(int partition, int position, int address) {
  const CollarParams& params = layout_.at(partition, position);
  const CollarState& state = collar(partition, position);
  const uint64_t data = macro(partition, position).read(address);
  for (int spare = 0; spare < params.spares; ++spare)
    if (state.committed[spare].valid && state.committed[spare].addr == address) return state.spare_read(spare);
  return data;
}

Session Model::run(const Config& config) {
  Session session;
  const std::vector<Operation> cluster_stream = class_stream(config, saturate(config.depth_cluster, 1, kMaxDepth));
  const std::vector<Operation> shared_stream = class_stream(config, saturate(config.depth_shared, 1, kMaxDepth));
  session.stream_cluster = cluster_stream.size();
  session.stream_shared = shared_stream.size();
  session.stream = std::max(session.stream_cluster, session.stream_shared);

  // START or START_FRESH
  std::array<std::array<Live, kPositions>, kPartitions> live{};
  for (int partition = 0; partition < kPartitions; ++partition) {
    for (int position = 0; position < kPositions; ++position) {
      if (!active(config, partition, position)) continue;
      Live& state = live[partition][position];
      state.pending = collar(partition, position).committed;
      for (int spare = 0; spare < kMaxSpares; ++spare) {
        if (config.fresh) state.pending[spare].valid = false;
        state.starting[spare] = state.pending[spare].valid;
      }
    }
  }

  auto lowest_free = [](const Live& state, int spares) {
    for (int spare = 0; spare < spares; ++spare)
      if (!state.pending[spare].valid && !state.pending[spare].retired) return spare;
    return -1;
  };

  // One READ or WRITE at one collar, returning its fail bit
  auto operate = [&](int partition, int position, const Operation& op, bool pass2) {
    const CollarParams& params = layout_.at(partition, position);
    CollarState& state = collar(partition, position);
    Live& session_state = live[partition][position];
    macro::Macro& memory = macro(partition, position);
    const uint64_t expected =
        background_word(op.background, op.address, params.width, params.words_per_row, op.invert);

    // Spares in service under the applied repair, lowest first
    std::vector<int> serving;
    for (int spare = 0; spare < params.spares; ++spare) {
      const bool in_service = pass2 ? session_state.pending[spare].valid : session_state.starting[spare];
      if (in_service && session_state.pending[spare].addr == op.address) serving.push_back(spare);
    }

    if (op.write) {
      for (int spare : serving) {
        state.spare_word[spare] = expected;
        state.spare_known[spare] = true;
      }
      memory.write(op.address, expected);
      return false;
    }

    const uint64_t macro_word = memory.read(op.address);
    uint64_t returned = macro_word;
    if (!serving.empty()) {
      const int spare = serving.front();
      if (!state.spare_known[spare]) session.unknown_read = true;
      returned = state.spare_read(spare);
    }

    // Pass 2 confirms every new spare at the address, also one behind a lower-numbered
    // spare that serves the read
    if (pass2 && macro_word != expected)
      for (int spare : serving)
        if (session_state.fresh_spare[spare]) session_state.confirmed[spare] = true;
    const bool fail = returned != expected;
    if (!fail) return false;

    if (!session_state.fail) {
      session_state.fail = true;
      session_state.first_bits = returned ^ expected;
    }
    if (pass2) {
      session_state.unrepairable = true;
      return true;
    }

    // Allocation, on the pending repair as earlier reads left it
    Repair& pending = session_state.pending;
    const int served_by = serving.empty() ? -1 : serving.front();
    if (served_by >= 0 && pending[served_by].valid) {
      const int spare = lowest_free(session_state, params.spares);
      if (spare >= 0) {
        pending[spare].valid = true;
        pending[spare].addr = op.address;
        session_state.fresh_spare[spare] = true;
        pending[served_by].valid = false;
        pending[served_by].retired = true;
      }
      return true;
    }
    for (int spare = 0; spare < params.spares; ++spare)
      if (pending[spare].valid && pending[spare].addr == op.address) return true;
    const int spare = lowest_free(session_state, params.spares);
    if (spare >= 0) {
      pending[spare].valid = true;
      pending[spare].addr = op.address;
      session_state.fresh_spare[spare] = true;
    }
    return true;
  };

  // Passes, with the FIFO offered the fails of each edge lowest partition and position
  // first
  auto push = [&](const std::vector<FifoEntry>& fails) {
    if (fails.empty()) return;
    size_t drops = fails.size();
    if (session.fifo.size() < size_t(kFifoDepth)) {
      session.fifo.push_back(fails.front());
      --drops;
    }
    session.dropped = uint32_t(std::min<uint64_t>(uint64_t(session.dropped) + drops, kDropLimit));
  };

  for (int pass = 1; pass <= 2; ++pass) {
    const bool pass2 = pass == 2;
    if (pass2) {
      bool any = false;
      for (uint32_t word : session.fail_map) any = any || word != 0;
      if (!any) break;
      session.pass2 = true;
      for (auto& partition_state : live)
        for (Live& state : partition_state) state.pass2 = true;
    }
    for (uint64_t index = 0; index < session.stream; ++index) {
      std::vector<FifoEntry> fails;
      for (int partition = 0; partition < kPartitions; ++partition) {
        const std::vector<Operation>& stream = partition == kShared ? shared_stream : cluster_stream;
        if (index >= stream.size() || stream[index].pause) continue;
        const Operation& op = stream[index];
        for (int position = 0; position < kPositions; ++position) {
          if (!active(config, partition, position)) continue;
          if (op.address >= layout_.at(partition, position).depth) continue;
          if (!operate(partition, position, op, pass2)) continue;
          session.fail_map[partition] |= 1u << position;
          FifoEntry entry;
          entry.partition = partition;
          entry.position = position;
          entry.address = op.address;
          entry.operation = op.operation;
          entry.element = op.element;
          entry.background = op.background;
          entry.pass2 = pass2;
          fails.push_back(entry);
        }
      }
      push(fails);
    }
  }

  // Queries and the outcome
  uint32_t kept_total = 0;
  for (int partition = 0; partition < kPartitions; ++partition) {
    for (int position = 0; position < kPositions; ++position) {
      if (!active(config, partition, position)) continue;
      const CollarParams& params = layout_.at(partition, position);
      const Live& state = live[partition][position];
      Answers& answers = session.answers[partition][position];
      answers.unrepairable = state.unrepairable;
      bool any_kept = false;
      uint32_t kept = 0;
      for (int spare = 0; spare < params.spares; ++spare) {
        answers.kept[spare] = state.pass2 && state.fresh_spare[spare] && state.confirmed[spare];
        answers.released[spare] = state.pass2 && state.fresh_spare[spare] && !state.confirmed[spare];
        any_kept = any_kept || answers.kept[spare];
        kept += answers.kept[spare];
        session.transients += answers.released[spare];
      }
      const bool failed = answers.unrepairable || (!config.repair && any_kept);
      session.failed[partition][position] = failed;
      if (failed) {
        session.memory_error = true;
        if (partition != kShared) session.fence |= 1u << partition;
      } else {
        kept_total += kept;
      }
    }
  }
  session.repairs = config.repair ? kept_total : 0;
  if (session.memory_error)
    session.result = kResultFail;
  else if (config.repair && kept_total > 0)
    session.result = kResultRepaired;
  else
    session.result = kResultPass;

  // COMMIT or DISCARD, and the status left for the chain
  for (int partition = 0; partition < kPartitions; ++partition) {
    for (int position = 0; position < kPositions; ++position) {
      if (!active(config, partition, position)) continue;
      const CollarParams& params = layout_.at(partition, position);
      const Live& state = live[partition][position];
      CollarState& collar_state = collar(partition, position);
      collar_state.fail = state.fail;
      collar_state.unrepairable = state.unrepairable;
      collar_state.first_bits = state.first_bits;
      if (!config.repair || state.unrepairable) continue;
      collar_state.committed = state.pending;
      for (int spare = 0; spare < params.spares; ++spare)
        if (state.fresh_spare[spare] && !session.answers[partition][position].kept[spare])
          collar_state.committed[spare].valid = false;
    }
  }
  return session;
}

// Power-on reset and the repair chain

void Model::power_on_reset(int partition, int position) {
  CollarState& state = collar(partition, position);
  state.committed = Repair{};
  state.fail = false;
  state.unrepairable = false;
  state.first_bits = 0;
}

std::vector<bool> Model::segment(int partition, int position) const {
  const CollarParams& params = layout_.at(partition, position);
  const CollarState& state = collar(partition, position);
  const int address_width = params.address_width();
  std::vector<bool> bits(size_t(params.segment_bits()), false);
  bits[0] = state.fail;
  bits[1] = state.unrepairable;
  for (int bit = 0; bit < params.width; ++bit) bits[size_t(2 + bit)] = (state.first_bits >> bit) & 1;
  for (int spare = 0; spare < params.spares; ++spare) {
    const size_t base = size_t(2 + params.width + spare * (address_width + 2));
    bits[base] = state.committed[spare].valid;
    bits[base + 1] = state.committed[spare].retired;
    for (int bit = 0; bit < address_width; ++bit) bits[base + 2 + size_t(bit)] = (state.committed[spare].addr >> bit) & 1;
  }
  return bits;
}

std::vector<bool> Model::chain(int partition) const {
  std::vector<bool> bits;
  for (int position = 0; position < kPositions; ++position) {
    if (!layout_.at(partition, position).present) continue;
    std::vector<bool> part = segment(partition, position);
    bits.insert(bits.end(), part.begin(), part.end());
  }
  return bits;
}

void Model::update(int partition, const std::vector<bool>& bits) {
  if (int(bits.size()) != layout_.chain_bits(partition)) throw std::invalid_argument("chain length");
  size_t offset = 0;
  for (int position = 0; position < kPositions; ++position) {
    const CollarParams& params = layout_.at(partition, position);
    if (!params.present) continue;
    const int address_width = params.address_width();
    CollarState& state = collar(partition, position);
    for (int spare = 0; spare < params.spares; ++spare) {
      const size_t base = offset + size_t(2 + params.width + spare * (address_width + 2));
      state.committed[spare].valid = bits[base];
      state.committed[spare].retired = bits[base + 1];
      int addr = 0;
      for (int bit = 0; bit < address_width; ++bit)
        if (bits[base + 2 + size_t(bit)]) addr |= 1 << bit;
      state.committed[spare].addr = addr;
    }
    offset += size_t(params.segment_bits());
  }
}

}  // namespace wkl::model::mbist
