// Words and fault hooks of the behavioural macros (dv/models), reached from SystemVerilog
// through DPI. A macro is known by its id, partition * 32 + position.
#pragma once

#include <cstdint>
#include <map>
#include <vector>

namespace wkl::macro {

constexpr int kPositions = 32;
inline int macro_id(int partition, int position) { return partition * kPositions + position; }

enum class FaultKind {
  // Cell (address, bit) reads and holds value
  kStuckAt,
  // Cell (address, bit) can't make the transition to value
  kTransition,
  // A write that moves aggressor cell (aggressor_address, aggressor_bit) along
  // aggressor_edge flips victim cell (address, bit), or forces it to value when flip is
  // false
  kCoupling,
  // Accesses to address reach the word of alias_address instead
  kDecoderAlias,
  // Accesses to address reach no word: writes are lost and reads return 0
  kDecoderNone,
  // One read of address (any address if address is negative) returns the word XOR mask,
  // after skip such reads have passed. The stored word is left alone.
  kTransient,
};

// Aggressor transitions that trigger a coupling fault
enum class Edge { kAny, kRise, kFall };

struct Fault {
  FaultKind kind = FaultKind::kStuckAt;
  int address = 0;
  int bit = 0;
  int value = 0;
  int aggressor_address = 0;
  int aggressor_bit = 0;
  Edge aggressor_edge = Edge::kAny;
  bool flip = true;
  int alias_address = 0;
  uint64_t mask = 1;
  int skip = 0;
};

class Macro {
 public:
  Macro(int depth, int width, bool single_port, uint64_t seed);

  int depth() const { return depth_; }
  int width() const { return width_; }
  bool single_port() const { return single_port_; }

  // Port accesses, through every fault
  uint64_t read(int address);
  void write(int address, uint64_t data);

  // Stored word, seen and set past the decoder and every fault
  uint64_t peek(int address) const { return words_.at(address); }
  void poke(int address, uint64_t data) { words_.at(address) = data & word_mask_; }

  void add_fault(const Fault& fault);
  void clear_faults() { faults_.clear(); }
  // Transient faults that have not fired yet
  int pending_transients() const;

  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }

 private:
  struct Armed {
    Fault fault;
    int skip_left = 0;
    bool spent = false;
  };

  // Word behind a port address, or -1 for none
  int decode(int address) const;
  uint64_t apply_stuck(int word, uint64_t data) const;

  int depth_;
  int width_;
  bool single_port_;
  uint64_t word_mask_;
  std::vector<uint64_t> words_;
  std::vector<Armed> faults_;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
};

// Stuck cells in the spare words of the collar in front of macro id. The harness top hooks
// a few bits of each spare word and forces a stuck one on the collar's spare storage from
// the next core edge on, so that it reads value whatever is written to it. Every spare
// word has its default hooked bit, which moves with the partition and the spare, and the
// lowest and highest bits of the word are hooked too.
int spare_hook_bit(int id, int spare);
// The default hooked bit, or the given one. Both throw when that bit is not hooked.
void set_spare_stuck(int id, int spare, int value);
void set_spare_stuck(int id, int spare, int value, int bit);
void clear_spare_faults(int id);
uint64_t spare_stuck_mask(int id, int spare);
uint64_t spare_stuck_value(int id, int spare);

// Drops every macro and spare fault and seeds the contents of the macros registered from
// now on. The harness calls it before it builds the design.
void reset_store(uint64_t seed);
bool exists(int id);
Macro& get(int id);
const std::map<int, Macro>& all();

}  // namespace wkl::macro
