// Behavioural macro words and faults
#include "macro_store.h"

#include <array>
#include <random>
#include <stdexcept>
#include <string>

namespace wkl::macro {

namespace {

std::map<int, Macro>& store() {
  static std::map<int, Macro> macros;
  return macros;
}

uint64_t& store_seed() {
  static uint64_t seed = 1;
  return seed;
}

uint64_t bit_of(int bit) { return uint64_t{1} << bit; }

// Hooked bits of every spare word by slot (slot 0 the default) and their stuck values (-1
// for none), per collar, and a count that changes with every edit so that the harness top
// knows when to read them again
constexpr int kSpares = 4;
constexpr int kSlots = 3;

struct SpareHook {
  std::array<std::array<int, kSlots>, kSpares> bit{{{-1, -1, -1}, {-1, -1, -1}, {-1, -1, -1}, {-1, -1, -1}}};
  std::array<std::array<int, kSlots>, kSpares> stuck{{{-1, -1, -1}, {-1, -1, -1}, {-1, -1, -1}, {-1, -1, -1}}};
};

std::map<int, SpareHook>& spare_hooks() {
  static std::map<int, SpareHook> hooks;
  return hooks;
}

int& spare_fault_version() {
  static int version = 0;
  return version;
}

SpareHook* find_hook(int id, int spare) {
  auto found = spare_hooks().find(id);
  if (found == spare_hooks().end() || spare < 0 || spare >= kSpares || found->second.bit[spare][0] < 0) return nullptr;
  return &found->second;
}

// Slot of a hooked bit, or -1
int find_slot(const SpareHook& hook, int spare, int bit) {
  for (int slot = 0; slot < kSlots; ++slot)
    if (hook.bit[spare][slot] >= 0 && hook.bit[spare][slot] == bit) return slot;
  return -1;
}

}  // namespace

Macro::Macro(int depth, int width, bool single_port, uint64_t seed)
    : depth_(depth),
      width_(width),
      single_port_(single_port),
      word_mask_(width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1),
      words_(static_cast<size_t>(depth)) {
  // No reset on the array: power-up contents are random
  std::mt19937_64 random(seed);
  for (uint64_t& word : words_) word = random() & word_mask_;
}

int Macro::decode(int address) const {
  if (address < 0 || address >= depth_) return -1;
  for (const Armed& armed : faults_) {
    if (armed.fault.address != address) continue;
    if (armed.fault.kind == FaultKind::kDecoderNone) return -1;
    if (armed.fault.kind == FaultKind::kDecoderAlias) return armed.fault.alias_address;
  }
  return address;
}

uint64_t Macro::apply_stuck(int word, uint64_t data) const {
  for (const Armed& armed : faults_) {
    const Fault& fault = armed.fault;
    if (fault.kind != FaultKind::kStuckAt || fault.address != word) continue;
    data = fault.value ? (data | bit_of(fault.bit)) : (data & ~bit_of(fault.bit));
  }
  return data;
}

uint64_t Macro::read(int address) {
  ++reads_;
  const int word = decode(address);
  uint64_t data = word < 0 ? 0 : apply_stuck(word, words_[word]);
  for (Armed& armed : faults_) {
    const Fault& fault = armed.fault;
    if (fault.kind != FaultKind::kTransient || armed.spent) continue;
    if (fault.address >= 0 && fault.address != address) continue;
    if (armed.skip_left > 0) {
      --armed.skip_left;
      continue;
    }
    armed.spent = true;
    data ^= fault.mask & word_mask_;
  }
  return data;
}

void Macro::write(int address, uint64_t data) {
  ++writes_;
  const int word = decode(address);
  if (word < 0) return;
  const uint64_t old_word = words_[word];
  uint64_t new_word = data & word_mask_;

  // Cells that can't make a transition keep their old value
  for (const Armed& armed : faults_) {
    const Fault& fault = armed.fault;
    if (fault.kind != FaultKind::kTransition || fault.address != word) continue;
    const uint64_t bit = bit_of(fault.bit);
    const bool before = old_word & bit;
    const bool after = new_word & bit;
    if (before != after && after == (fault.value != 0)) new_word = (new_word & ~bit) | (old_word & bit);
  }
  new_word = apply_stuck(word, new_word);
  words_[word] = new_word;

  // Couplings from the cells that this write moved
  for (const Armed& armed : faults_) {
    const Fault& fault = armed.fault;
    if (fault.kind != FaultKind::kCoupling || fault.aggressor_address != word) continue;
    const uint64_t bit = bit_of(fault.aggressor_bit);
    const bool before = old_word & bit;
    const bool after = new_word & bit;
    if (before == after) continue;
    if (fault.aggressor_edge == Edge::kRise && !after) continue;
    if (fault.aggressor_edge == Edge::kFall && after) continue;
    uint64_t& victim = words_[fault.address];
    const uint64_t victim_bit = bit_of(fault.bit);
    if (fault.flip)
      victim ^= victim_bit;
    else
      victim = fault.value ? (victim | victim_bit) : (victim & ~victim_bit);
    victim = apply_stuck(fault.address, victim);
  }
}

void Macro::add_fault(const Fault& fault) {
  auto in_range = [this](int address) { return address >= 0 && address < depth_; };
  const bool address_ok = fault.kind == FaultKind::kTransient ? fault.address < depth_ : in_range(fault.address);
  if (!address_ok || fault.bit < 0 || fault.bit >= width_ ||
      (fault.kind == FaultKind::kCoupling &&
       (!in_range(fault.aggressor_address) || fault.aggressor_bit < 0 || fault.aggressor_bit >= width_)) ||
      (fault.kind == FaultKind::kDecoderAlias && !in_range(fault.alias_address)))
    throw std::invalid_argument("macro fault outside the macro");
  Armed armed;
  armed.fault = fault;
  armed.skip_left = fault.skip;
  faults_.push_back(armed);
}

int Macro::pending_transients() const {
  int count = 0;
  for (const Armed& armed : faults_)
    if (armed.fault.kind == FaultKind::kTransient && !armed.spent) ++count;
  return count;
}

int spare_hook_bit(int id, int spare) {
  const SpareHook* hook = find_hook(id, spare);
  return hook == nullptr ? -1 : hook->bit[spare][0];
}

void set_spare_stuck(int id, int spare, int value) { set_spare_stuck(id, spare, value, spare_hook_bit(id, spare)); }

void set_spare_stuck(int id, int spare, int value, int bit) {
  SpareHook* hook = find_hook(id, spare);
  const int slot = hook == nullptr ? -1 : find_slot(*hook, spare, bit);
  if (slot < 0) throw std::invalid_argument("spare word bit without a fault hook");
  hook->stuck[spare][slot] = value ? 1 : 0;
  ++spare_fault_version();
}

void clear_spare_faults(int id) {
  auto found = spare_hooks().find(id);
  if (found != spare_hooks().end())
    for (auto& slots : found->second.stuck) slots.fill(-1);
  ++spare_fault_version();
}

uint64_t spare_stuck_mask(int id, int spare) {
  const SpareHook* hook = find_hook(id, spare);
  uint64_t mask = 0;
  if (hook == nullptr) return mask;
  for (int slot = 0; slot < kSlots; ++slot)
    if (hook->stuck[spare][slot] >= 0) mask |= bit_of(hook->bit[spare][slot]);
  return mask;
}

uint64_t spare_stuck_value(int id, int spare) {
  const SpareHook* hook = find_hook(id, spare);
  uint64_t value = 0;
  if (hook == nullptr) return value;
  for (int slot = 0; slot < kSlots; ++slot)
    if (hook->stuck[spare][slot] == 1) value |= bit_of(hook->bit[spare][slot]);
  return value;
}

void reset_store(uint64_t seed) {
  store().clear();
  spare_hooks().clear();
  ++spare_fault_version();
  store_seed() = seed;
}

bool exists(int id) { return store().count(id) != 0; }

Macro& get(int id) {
  auto found = store().find(id);
  if (found == store().end()) throw std::out_of_range("no macro with id " + std::to_string(id));
  return found->second;
}

const std::map<int, Macro>& all() { return store(); }

}  // namespace wkl::macro

// DPI entry points of dv/models/wkl_tb_macro_pkg.sv
extern "C" {

void wkl_macro_register(int id, int depth, int width, int single_port) {
  using wkl::macro::store;
  const uint64_t seed = wkl::macro::store_seed() * 0x9E3779B97F4A7C15ull + static_cast<uint64_t>(id);
  store().erase(id);
  store().emplace(id, wkl::macro::Macro(depth, width, single_port != 0, seed));
}

unsigned long long wkl_macro_read(int id, int address) {
  return wkl::macro::get(id).read(address);
}

void wkl_macro_write(int id, int address, unsigned long long data) {
  wkl::macro::get(id).write(address, data);
}

// Spare word hooks of dv/tb/wkl_tb_memories.sv. The version argument of the look-up is not
// used here. It makes the harness top call it again when the version changes.
void wkl_spare_hook(int id, int spare, int slot, int bit) {
  if (spare >= 0 && spare < wkl::macro::kSpares && slot >= 0 && slot < wkl::macro::kSlots)
    wkl::macro::spare_hooks()[id].bit[spare][slot] = bit;
}

int wkl_spare_fault_version() { return wkl::macro::spare_fault_version(); }

// 0 for no fault, 2 for stuck at 0 and 3 for stuck at 1
int wkl_spare_stuck(int id, int spare, int slot, int) {
  const wkl::macro::SpareHook* hook = wkl::macro::find_hook(id, spare);
  if (hook == nullptr || slot < 0 || slot >= wkl::macro::kSlots || hook->stuck[spare][slot] < 0) return 0;
  return 2 + hook->stuck[spare][slot];
}

}
