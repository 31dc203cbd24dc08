// Behavioural scan chains and their capture function
#include "env.h"

#include <algorithm>
#include <stdexcept>

namespace wkl::env {

namespace {

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

uint64_t hash(uint64_t key, uint64_t a, uint64_t b, uint64_t c) {
  return mix(mix(mix(key ^ 0x5741u) ^ a) ^ (b << 20) ^ c);
}

// Low `length` bits set
const ChainBits& length_mask(int length) {
  static const std::array<ChainBits, kMaxLength + 1> masks = [] {
    std::array<ChainBits, kMaxLength + 1> table{};
    for (int length_index = 1; length_index <= kMaxLength; ++length_index) {
      table[length_index] = table[length_index - 1];
      table[length_index].set(length_index - 1);
    }
    return table;
  }();
  return masks[length];
}

// Bit i of the result is x[(i + amount) mod length] for i below length
ChainBits rotate(const ChainBits& x, int amount, int length) {
  amount %= length;
  if (amount == 0) return x & length_mask(length);
  return ((x >> amount) | (x << (length - amount))) & length_mask(length);
}

struct Source {
  int chain;
  int rotation;
};

constexpr uint64_t kSaltWiring = 1;
constexpr uint64_t kSaltIsolation = 2;
constexpr uint64_t kSaltIsolationSource = 3;

Source wiring(const ChainSetup& setup, int partition, int chain, int term) {
  const int chains = chain_count(partition);
  const uint64_t value = hash(setup.capture_key, kSaltWiring, is_cluster(partition) ? 0 : 1,
                              static_cast<uint64_t>(chain) * 3 + term);
  return {static_cast<int>(value % chains), static_cast<int>((value >> 32) % kMaxLength)};
}

bool is_x_cell(const std::vector<Cell>& cells, int chain, int cell) {
  for (const Cell& x : cells)
    if (x.chain == chain && x.cell == cell) return true;
  return false;
}

}  // namespace

void PartitionState::reset() {
  for (auto& chain : value) chain.reset();
  for (auto& chain : known) chain.set();
}

bool XSource::bit() {
  if (pool_bits_ == 0) {
    pool_ = word();
    pool_bits_ = 64;
  }
  const bool result = pool_ & 1;
  pool_ >>= 1;
  --pool_bits_;
  return result;
}

uint64_t XSource::word() {
  state_ += 0x9E3779B97F4A7C15ull;
  return mix(state_);
}

int chain_length(const ChainSetup& setup, int partition, int chain) {
  return is_cluster(partition) ? setup.cluster_length[chain] : setup.shared_length[chain];
}

int longest_chain(const ChainSetup& setup) {
  int longest = 0;
  for (int length : setup.cluster_length) longest = std::max(longest, length);
  for (int length : setup.shared_length) longest = std::max(longest, length);
  return longest;
}

ChainSetup uniform_setup(int length, uint64_t capture_key) {
  if (length < 1 || length > kMaxLength) throw std::invalid_argument("chain length out of range");
  ChainSetup setup;
  setup.cluster_length.fill(length);
  setup.shared_length.fill(length);
  setup.capture_key = capture_key;
  return setup;
}

ChainSetup random_setup(uint64_t seed, int max_length, int x_cells) {
  if (max_length < 1 || max_length > kMaxLength) throw std::invalid_argument("chain length out of range");
  ChainSetup setup;
  setup.capture_key = hash(seed, 7, 0, 0);
  for (int chain = 0; chain < kClusterChains; ++chain)
    setup.cluster_length[chain] = 1 + static_cast<int>(hash(seed, 8, 0, chain) % max_length);
  for (int chain = 0; chain < kSharedChains; ++chain)
    setup.shared_length[chain] = 1 + static_cast<int>(hash(seed, 8, 1, chain) % max_length);
  setup.cluster_length[hash(seed, 9, 0, 0) % kClusterChains] = max_length;
  setup.shared_length[hash(seed, 9, 1, 0) % kSharedChains] = max_length;

  // X cells, distinct within each class
  for (int class_index = 0; class_index < 2; ++class_index) {
    auto& cells = class_index == 0 ? setup.cluster_x : setup.shared_x;
    const int partition = class_index == 0 ? 0 : kSharedPartition;
    for (uint64_t attempt = 0; static_cast<int>(cells.size()) < x_cells && attempt < 100000; ++attempt) {
      const uint64_t value = hash(seed, 10 + class_index, attempt, 0);
      const int chain = static_cast<int>(value % chain_count(partition));
      const int cell = static_cast<int>((value >> 32) % chain_length(setup, partition, chain));
      if (!is_x_cell(cells, chain, cell)) cells.push_back({chain, cell});
    }
  }
  return setup;
}

std::vector<Cell> isolation_cells(const ChainSetup& setup, int partition) {
  const auto& x_cells = is_cluster(partition) ? setup.cluster_x : setup.shared_x;
  std::vector<Cell> cells;
  for (uint64_t attempt = 0; static_cast<int>(cells.size()) < kIsolationCells && attempt < 100000; ++attempt) {
    const uint64_t value = hash(setup.capture_key, kSaltIsolation, is_cluster(partition) ? 0 : 1, attempt);
    const int chain = static_cast<int>(value % chain_count(partition));
    const int cell = static_cast<int>((value >> 32) % chain_length(setup, partition, chain));
    if (is_x_cell(x_cells, chain, cell) || is_x_cell(cells, chain, cell)) continue;
    cells.push_back({chain, cell});
  }
  return cells;
}

void capture(const ChainSetup& setup, int partition, bool isolation, PartitionState& state,
             XSource* x, const PartitionState* all) {
  if (setup.capture_override && setup.capture_override(partition, state)) return;
  if (!isolation && all == nullptr) throw std::invalid_argument("capture with isolation off needs every partition");
  const PartitionState old = state;
  const int chains = chain_count(partition);

  // Wired function
  for (int chain = 0; chain < chains; ++chain) {
    const int length = chain_length(setup, partition, chain);
    std::array<ChainBits, 3> term_value;
    std::array<ChainBits, 3> term_known;
    for (int term = 0; term < 3; ++term) {
      const Source source = wiring(setup, partition, chain, term);
      const int source_length = chain_length(setup, partition, source.chain);
      term_value[term] = rotate(old.value[source.chain], source.rotation, source_length);
      term_known[term] = rotate(old.known[source.chain], source.rotation, source_length) | ~length_mask(source_length);
    }
    const ChainBits product = term_value[0] & term_value[1];
    const ChainBits product_known = (term_known[0] & term_known[1]) | (term_known[0] & ~term_value[0]) |
                                    (term_known[1] & ~term_value[1]);
    const ChainBits known = old.known[chain] & product_known & term_known[2];
    state.value[chain] = (old.value[chain] ^ product ^ term_value[2]) & known & length_mask(length);
    state.known[chain] = known | ~length_mask(length);
  }

  // Isolation cells take the outside value
  if (!isolation) {
    const std::vector<Cell> cells = isolation_cells(setup, partition);
    for (int index = 0; index < static_cast<int>(cells.size()); ++index) {
      const uint64_t value = hash(setup.capture_key, kSaltIsolationSource, is_cluster(partition) ? 0 : 1, index);
      int source_partition;
      int source_chain;
      int source_cell;
      if (is_cluster(partition)) {
        source_partition = kSharedPartition;
        source_chain = static_cast<int>(value % kSharedChains);
        const int length = setup.shared_length[source_chain];
        source_cell = static_cast<int>(((value >> 32) + partition) % length);
      } else {
        source_partition = index % kClusters;
        source_chain = static_cast<int>(value % kClusterChains);
        source_cell = static_cast<int>((value >> 32) % setup.cluster_length[source_chain]);
      }
      const PartitionState& source = all[source_partition];
      const Cell& cell = cells[index];
      bool known = source.known[source_chain][source_cell];
      bool bit = known && source.value[source_chain][source_cell];
      for (const WireFault& wire : setup.wire_faults) {
        if (wire.partition == partition && wire.index == index) {
          known = true;
          bit = wire.value != 0;
        }
      }
      state.value[cell.chain][cell.cell] = bit;
      state.known[cell.chain][cell.cell] = known;
    }
  }

  // X cells
  for (const Cell& cell : is_cluster(partition) ? setup.cluster_x : setup.shared_x) {
    if (x != nullptr) {
      state.value[cell.chain][cell.cell] = x->bit();
      state.known[cell.chain][cell.cell] = true;
    } else {
      state.value[cell.chain][cell.cell] = false;
      state.known[cell.chain][cell.cell] = false;
    }
  }

  // Stuck-at faults
  for (const Fault& fault : setup.faults) {
    if (!fault.active || fault.cluster != partition) continue;
    if (fault.chain < 0 || fault.chain >= chains) continue;
    if (fault.cell < 0 || fault.cell >= chain_length(setup, partition, fault.chain)) continue;
    state.value[fault.chain][fault.cell] = fault.value != 0;
    state.known[fault.chain][fault.cell] = true;
  }
}

void shift(const ChainSetup& setup, int partition, PartitionState& state,
           const std::array<bool, kSharedChains>& scan_in) {
  const int chains = chain_count(partition);
  for (int chain = 0; chain < chains; ++chain) {
    const int length = chain_length(setup, partition, chain);
    state.value[chain] >>= 1;
    state.value[chain][length - 1] = scan_in[chain];
    state.known[chain] >>= 1;
    state.known[chain] |= ~length_mask(length - 1);
  }
}

}  // namespace wkl::env
