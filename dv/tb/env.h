// Behavioural scan chains and their capture function, shared by the harness and the model
#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <functional>
#include <vector>

namespace wkl::env {

// Partitions and chains
constexpr int kClusters = 16;
constexpr int kPartitions = 17;
constexpr int kSharedPartition = 16;
constexpr int kClusterChains = 60;
constexpr int kSharedChains = 64;
constexpr int kChains = kClusters * kClusterChains + kSharedChains;
constexpr int kSharedChainBase = kClusters * kClusterChains;
constexpr int kMaxLength = 256;
constexpr int kIsolationCells = 8;

using ChainBits = std::bitset<kMaxLength>;

// One cell of one chain, chain numbered within its class (0..59 or 0..63)
struct Cell {
  int chain = 0;
  int cell = 0;
};

// Stuck-at on the captured value of one cell. The partition index 0..15 names a
// cluster, 16 the shared partition.
struct Fault {
  bool active = false;
  int cluster = 0;
  int chain = 0;
  int cell = 0;
  int value = 0;
};

// Stuck-at on the wire into isolation cell `index` of one partition. It reaches the
// cell only while the partition's isolation is off.
struct WireFault {
  int partition = 0;
  int index = 0;
  int value = 0;
};

struct PartitionState;

// Scan structure of the accelerator. Every cluster has the same lengths and X cells.
struct ChainSetup {
  std::array<int, kClusterChains> cluster_length{};
  std::array<int, kSharedChains> shared_length{};
  std::vector<Cell> cluster_x;
  std::vector<Cell> shared_x;
  uint64_t capture_key = 1;
  std::vector<Fault> faults;
  std::vector<WireFault> wire_faults;
  // Replaces the capture function of a partition whenever it returns true, for
  // responses recorded elsewhere and replayed
  std::function<bool(int partition, PartitionState& state)> capture_override;
};

// Cell values of one partition. Cell 0 is at the scan-out end. Bits at or above a
// chain's length are always 0. known marks cells with a defined value (three-valued use).
struct PartitionState {
  std::array<ChainBits, kSharedChains> value{};
  std::array<ChainBits, kSharedChains> known{};

  // Functional reset: every cell 0 and known
  void reset();
  bool cell(int chain, int cell) const { return value[chain][cell]; }
  bool cell_known(int chain, int cell) const { return known[chain][cell]; }
};

// Random values for X cells, one fresh bit per call
class XSource {
 public:
  explicit XSource(uint64_t seed) : state_(seed) {}
  bool bit();
  uint64_t word();

 private:
  uint64_t state_;
  uint64_t pool_ = 0;
  int pool_bits_ = 0;
};

// Structure queries
inline bool is_cluster(int partition) { return partition < kClusters; }
inline int chain_count(int partition) {
  return is_cluster(partition) ? kClusterChains : kSharedChains;
}
inline int port_chain(int partition, int chain) {
  return is_cluster(partition) ? partition * kClusterChains + chain : kSharedChainBase + chain;
}
int chain_length(const ChainSetup& setup, int partition, int chain);
int longest_chain(const ChainSetup& setup);

// Setups
// Every chain of the given length, no X cells, no faults.
ChainSetup uniform_setup(int length, uint64_t capture_key = 1);
// Random lengths from 1 to max_length with at least one chain of max_length in each
// class, and x_cells random X cells per class.
ChainSetup random_setup(uint64_t seed, int max_length, int x_cells);

// Isolation cells of a partition (the same for every cluster), derived from capture_key.
// They are distinct, and never X cells.
std::vector<Cell> isolation_cells(const ChainSetup& setup, int partition);

// One capture pulse on one partition.
//
// Each cell's new value is old XOR (a AND b) XOR c, where a, b and c are cells of the
// same partition picked by a wiring that depends only on capture_key and the class
// (the same for every cluster). Cell i of chain k reads
//   a = cell (i + ra_k) mod La of chain a_k, b likewise, c likewise,
// for i below the source chain's length, and 0 for i at or above it.
//
// Isolation cells: with isolation on they capture like every other cell. With isolation
// off a cluster's isolation cell j takes shared cell (chain s_j, (cell s_j + cluster) mod
// length) from all[16], which differs between clusters, and a shared isolation cell j
// takes a cell of cluster j mod 16 from all[j mod 16]. all points to an array of 17
// states holding the values before the pulse. Isolation off with all == nullptr throws.
//
// X cells take a fresh value from x, drawn per cluster and per capture. When x is null
// they become unknown, and every cell computed from an unknown value becomes unknown
// (AND with a known 0 is known). Faults of this partition force their cell last.
void capture(const ChainSetup& setup, int partition, bool isolation, PartitionState& state,
             XSource* x, const PartitionState* all = nullptr);

// Shift one cell towards scan-out, cell Lc-1 taking scan_in[k] (bit k of the class)
void shift(const ChainSetup& setup, int partition, PartitionState& state,
           const std::array<bool, kSharedChains>& scan_in);

}  // namespace wkl::env
