// Transaction-level reference model of memory BIST sessions and repair

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "macro_store.h"

namespace wkl::model::mbist {

constexpr int kPartitions = 17;
constexpr int kClusters = 16;
constexpr int kShared = 16;
constexpr int kPositions = 32;
constexpr int kMaxSpares = 4;
constexpr int kElements = 8;
constexpr int kOps = 6;
constexpr int kBackgrounds = 4;
constexpr int kFifoDepth = 64;
constexpr int kQueries = 1 + 2 * kMaxSpares;
constexpr int kMaxDepth = 4096;
constexpr uint32_t kDropLimit = 0xFFFF;

enum Result { kResultNone = 0, kResultPass = 1, kResultRepaired = 2, kResultFail = 3, kResultAborted = 4 };
enum Background { kSolid = 0, kCheckerboard = 1, kRowStripe = 2, kColumnStripe = 3 };

// One march element in field form, and its MARCH_ELEMn image
struct Element {
  int ops = 1;
  bool down = false;
  bool pause = false;
  std::array<bool, kOps> write{};
  std::array<bool, kOps> invert{};

  uint32_t reg() const;
  // Decodes a register value as stored, with OPS saturated to 1..6
  static Element from_reg(uint32_t value);
};

std::array<uint32_t, kElements> march_c_minus();

// MBIST registers in field form. Depths are word counts (1..4,096), not minus one.
struct Config {
  bool repair = true;
  bool fresh = false;
  uint32_t backgrounds = 1;
  uint32_t depth_cluster = kMaxDepth;
  uint32_t depth_shared = kMaxDepth;
  uint32_t positions_cluster = 0xFFFFFFFF;
  uint32_t positions_shared = 0xFFFFFFFF;
  // As written, stored saturated to 1..8
  uint32_t march_length = 6;
  uint32_t pause_length = 0;
  std::array<uint32_t, kElements> march = march_c_minus();

  uint32_t cfg_reg() const;
  uint32_t depth_reg() const;
  int elements() const;
};

// Collar parameters at one position. A position without a collar has present false.
struct CollarParams {
  bool present = false;
  int depth = 256;
  int width = 32;
  bool single_port = false;
  int words_per_row = 1;
  int spares = 2;

  int address_width() const;
  int segment_bits() const { return 2 + width + spares * (address_width() + 2); }
};

// Collar placement of the whole block. Every cluster has the cluster-class positions.
struct Layout {
  std::array<CollarParams, kPositions> cluster{};
  std::array<CollarParams, kPositions> shared{};

  const CollarParams& at(int partition, int position) const {
    return partition == kShared ? shared[position] : cluster[position];
  }
  // Repair-chain length of one partition
  int chain_bits(int partition) const;
};

struct Spare {
  bool valid = false;
  bool retired = false;
  int addr = 0;

  bool operator==(const Spare& other) const {
    return valid == other.valid && retired == other.retired && addr == other.addr;
  }
};
using Repair = std::array<Spare, kMaxSpares>;

// What a collar keeps between sessions
struct CollarState {
  Repair committed{};
  // Spare word contents, which have no reset, and whether the model knows them
  std::array<uint64_t, kMaxSpares> spare_word{};
  std::array<bool, kMaxSpares> spare_known{};
  // Spare word cells stuck by a fault: a set mask bit reads the value bit, whatever was
  // written
  std::array<uint64_t, kMaxSpares> spare_stuck_mask{};
  std::array<uint64_t, kMaxSpares> spare_stuck_value{};
  // Status of the last session, as captured into the chain
  bool fail = false;
  bool unrepairable = false;
  uint64_t first_bits = 0;

  uint64_t spare_read(int spare) const {
    return (spare_word[spare] & ~spare_stuck_mask[spare]) | (spare_stuck_value[spare] & spare_stuck_mask[spare]);
  }
};

// One cycle of a class's command stream
struct Operation {
  bool pause = false;
  bool write = false;
  bool invert = false;
  int address = 0;
  int element = 0;
  int operation = 0;
  int background = 0;
};

struct FifoEntry {
  int partition = 0;
  int position = 0;
  int address = 0;
  int operation = 0;
  int element = 0;
  int background = 0;
  bool pass2 = false;

  // MEM_FAIL_ENTRY image, VALID included
  uint32_t reg() const;
  bool operator==(const FifoEntry& other) const { return reg() == other.reg(); }
};

// Answers of one collar's status queries
struct Answers {
  bool unrepairable = false;
  std::array<bool, kMaxSpares> kept{};
  std::array<bool, kMaxSpares> released{};
};

// What a completed session leaves behind
struct Session {
  int result = kResultNone;
  bool pass2 = false;
  std::array<uint32_t, kPartitions> fail_map{};
  // Entries pushed, in order, and fails dropped, when nothing pops during the session
  std::vector<FifoEntry> fifo;
  uint32_t dropped = 0;
  std::array<std::array<Answers, kPositions>, kPartitions> answers{};
  std::array<std::array<bool, kPositions>, kPartitions> failed{};
  uint32_t fence = 0;
  bool memory_error = false;
  uint32_t repairs = 0;
  uint32_t transients = 0;
  // Stream lengths N_c, N_s and N of one pass
  uint64_t stream_cluster = 0;
  uint64_t stream_shared = 0;
  uint64_t stream = 0;
  // A read was served by a spare word whose contents the model does not know
  bool unknown_read = false;

  // Edges after M on which the phases begin, for MBIST_STAGES = stages
  uint64_t collect_offset(int stages) const;
  uint64_t commit_offset(int stages) const;
  uint64_t active_fall_offset(int stages) const;
  uint64_t release_offset(int stages) const;
  uint64_t last_operation_offset(int stages) const;
};

// Fence and memory class of a session that was aborted in MARCH or COLLECT with the given
// fail map
uint32_t aborted_fence(const std::array<uint32_t, kPartitions>& fail_map);
bool aborted_memory_error(const std::array<uint32_t, kPartitions>& fail_map);

// Data a collar writes and expects for bit i of address a, background b and invert v
uint64_t background_word(int background, int address, int width, int words_per_row, bool invert);

// Command stream of one class for one pass
std::vector<Operation> class_stream(const Config& config, uint32_t depth);

class Model {
 public:
  explicit Model(const Layout& layout);

  const Layout& layout() const { return layout_; }
  CollarState& collar(int partition, int position) { return collars_[partition][position]; }
  const CollarState& collar(int partition, int position) const { return collars_[partition][position]; }

  // The model's own copy of every macro, words and faults, and the stuck cells of the
  // spare words in front of it, taken from the harness's store before a session. A
  // position's macro id is macro::macro_id(partition, position).
  void load_macros(const std::map<int, macro::Macro>& macros);
  macro::Macro& macro(int partition, int position);

  // Functional accesses through the committed repair, while no session runs
  void functional_write(int partition, int position, int address, uint64_t data);
  uint64_t functional_read(int partition, int position, int address);

  // Runs one completed session, updating macros, spare words and committed repairs
  Session run(const Config& config);

  // Collar power-on reset of one collar: the committed repair and status clear
  void power_on_reset(int partition, int position);
  // Chain segment bits of one collar after a capture, bit 0 nearest the chain input
  std::vector<bool> segment(int partition, int position) const;
  // Whole chain of a partition after a capture, bit 0 nearest the chain input
  std::vector<bool> chain(int partition) const;
  // A chain update from chain contents laid out as chain() returns them
  void update(int partition, const std::vector<bool>& bits);

 private:
  struct Live;
  bool active(const Config& config, int partition, int position) const;

  Layout layout_;
  std::array<std::array<CollarState, kPositions>, kPartitions> collars_{};
  std::map<int, macro::Macro> macros_;
};

}  // namespace wkl::model::mbist
