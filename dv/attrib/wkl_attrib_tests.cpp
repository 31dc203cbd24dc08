// Stuck-at faults on the reference cluster netlist and the block's attribution of them

#include <array>
#include <chrono>
#include <cstdio>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vwkl_lbist_insys.h"
#include "session_util.h"
#include "wkl_ref_chains.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr int kIntervalPatterns = 64;
constexpr int kPulsesPerPattern = 2;
constexpr double kTargetPercent = 98.0;
constexpr uint64_t kPollCycles = 128;

struct FaultCase {
  int index = 0;
  int value = 0;
  int slot = 0;
  int pattern = 0;
  std::string site;
};

struct FaultList {
  int control_slot = 0;
  int control_intervals = 0;
  std::vector<FaultCase> faults;
};

// Plusarg +name=value
std::string plusarg(const TestContext& test, const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (const std::string& arg : test.args())
    if (arg.rfind(prefix, 0) == 0) return arg.substr(prefix.size());
  test.fail("missing plusarg " + prefix + "...");
}

FaultList read_faults(const TestContext& test, const std::string& path) {
  std::ifstream file(path);
  test.check(file.good(), "cannot read " + path);
  FaultList list;
  bool control = false;
  std::string line;
  for (int number = 1; std::getline(file, line); ++number) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "control") {
      fields >> list.control_slot >> list.control_intervals;
      control = bool(fields);
    } else if (kind == "fault") {
      FaultCase fault;
      fields >> fault.index >> fault.value >> fault.slot >> fault.pattern >> std::ws;
      std::getline(fields, fault.site);
      test.check(bool(fields) && fault.index == int(list.faults.size()) + 1 && fault.slot >= 0 &&
                     fault.slot < env::kClusters && fault.pattern >= 0 && !fault.site.empty(),
                 path + ":" + std::to_string(number) + ": cannot read '" + line + "'");
      list.faults.push_back(fault);
    } else {
      test.fail(path + ":" + std::to_string(number) + ": cannot read '" + line + "'");
    }
  }
  test.check(control && list.control_intervals > 0, path + " has no control line");
  test.check(!list.faults.empty(), path + " lists no fault");
  return list;
}

// Cluster captures of the fault-free netlist. Every cluster's behavioural chains take
// them in place of their own capture function, pattern by pattern.
class CaptureReplay {
 public:
  CaptureReplay(const TestContext& test, const std::string& path) : test_(test) {
    std::ifstream file(path, std::ios::binary);
    char magic[8] = {};
    uint32_t header[2] = {};
    file.read(magic, sizeof magic);
    file.read(reinterpret_cast<char*>(header), sizeof header);
    test.check(file.good() && std::string(magic, 8) == "WKLATTC1", path + " is not a capture file");
    patterns_ = int(header[0]);
    test.check(int(header[1]) == ref::kChains, path + " has the wrong number of chains");
    words_.resize(size_t(patterns_) * ref::kChains * 4);
    file.read(reinterpret_cast<char*>(words_.data()), std::streamsize(words_.size() * sizeof(uint64_t)));
    test.check(file.good(), path + " is short");
  }

  int patterns() const { return patterns_; }
  void rewind() { pulses_.fill(0); }

  bool capture(int partition, env::PartitionState& state) {
    if (!env::is_cluster(partition)) return false;
    const int pattern = pulses_[partition]++ / kPulsesPerPattern;
    if (pattern >= patterns_)
      test_.fail("cluster " + std::to_string(partition) + " captured pattern " + std::to_string(pattern) +
                 ", past the " + std::to_string(patterns_) + " recorded captures");
    const uint64_t* words = &words_[size_t(pattern) * ref::kChains * 4];
    for (int chain = 0; chain < ref::kChains; ++chain) {
      env::ChainBits bits;
      for (int word = 3; word >= 0; --word) {
        bits <<= 64;
        bits |= env::ChainBits(words[chain * 4 + word]);
      }
      state.value[chain] = bits;
      state.known[chain].set();
    }
    return true;
  }

 private:
  const TestContext& test_;
  int patterns_ = 0;
  std::vector<uint64_t> words_;
  std::array<int, env::kClusters> pulses_{};
};

// The session of the coverage run. The grader holds the PE clocks forced on in capture,
// so PE_FORCE_CAPTURE is set. No golden signature is known for the netlist, so the
// golden check is off, which the start rule allows with all 16 clusters compared.
Config coverage_session() {
  Config config;
  config.patterns = ref::kPatterns;
  config.shift_length = ref::kShiftLength;
  config.settle = ref::kSettle;
  config.reseed_interval = ref::kReseedInterval;
  config.seeds = ref::kSeeds;
  config.static_mask_cluster = ref::kStaticMaskCluster;
  config.pe_force_capture = true;
  config.golden_enable = false;
  return config;
}

struct RunResult {
  std::array<uint32_t, env::kClusters> first_fail{};
  std::array<uint32_t, env::kClusters> vote_fail{};
  uint32_t fail_status = 0;
  uint32_t status = 0;
  uint32_t voted = 0;
  uint64_t cycles = 0;
};

// One session with the netlist in the given slot, until the given number of intervals
// has been voted or, when that covers the whole session, until it ends
RunResult run_slot(TestContext& test, CaptureReplay& replay, int slot, int fault, int intervals) {
  const Config config = coverage_session();
  env::ChainSetup setup = env::uniform_setup(ref::kShiftLength);
  for (int chain = 0; chain < ref::kChains; ++chain) setup.cluster_length[chain] = ref::kChainLength[chain];
  setup.capture_override = [&replay](int partition, env::PartitionState& state) {
    return replay.capture(partition, state);
  };
  replay.rewind();

  HarnessOptions options;
  options.seed = test.seed() * 65537 + uint64_t(fault) + 1;
  options.cycle_limit = session_cycle_bound(config);
  Harness harness(test, setup, options);
  harness.dut().attrib_slot = uint8_t(slot);
  harness.dut().attrib_fault = uint16_t(fault);
  harness.reset();

  program(test, harness, config);
  const uint64_t start = start_session(test, harness);
  const bool to_end = intervals * kIntervalPatterns >= int(config.patterns);
  RunResult result;
  while (harness.ports().busy || harness.cycle() <= start + 1) {
    harness.step(kPollCycles);
    if (!to_end) {
      result.voted = read_ok(test, harness, WKL_REG_PROGRESS) >> WKL_PROGRESS_VOTED_SHIFT;
      if (int(result.voted) >= intervals) break;
    }
  }
  if (to_end) {
    result.voted = read_ok(test, harness, WKL_REG_PROGRESS) >> WKL_PROGRESS_VOTED_SHIFT;
  } else {
    test.check(int(result.voted) >= intervals, "the session ended after " + std::to_string(result.voted) +
                                                  " intervals were voted, expected " + std::to_string(intervals));
  }

  for (int cluster = 0; cluster < env::kClusters; ++cluster) {
    result.first_fail[cluster] = read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster));
    result.vote_fail[cluster] = read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster));
  }
  result.fail_status = read_ok(test, harness, WKL_REG_FAIL_STATUS);
  result.status = read_ok(test, harness, WKL_REG_STATUS);
  result.cycles = harness.cycle() - start;
  check_accelerator(test, harness);
  return result;
}

std::string first_fail_text(uint32_t value) {
  if (!(value & WKL_FIRST_FAIL_VALID_MASK)) return "no first fail";
  return "first fail pattern " +
         std::to_string(WKL_FIELD_GET(value, WKL_FIRST_FAIL_PATTERN_MASK, WKL_FIRST_FAIL_PATTERN_SHIFT)) +
         " shift " + std::to_string(WKL_FIELD_GET(value, WKL_FIRST_FAIL_SHIFT_MASK, WKL_FIRST_FAIL_SHIFT_SHIFT));
}

std::string vote_fail_text(uint32_t value) {
  if (!(value & WKL_VOTE_FAIL_VALID_MASK)) return "no vote fail";
  return "vote fail interval " +
         std::to_string(WKL_FIELD_GET(value, WKL_VOTE_FAIL_INTERVAL_MASK, WKL_VOTE_FAIL_INTERVAL_SHIFT));
}

// The fault-free control: no fail entry, first fail or vote fail in any cluster
bool run_control(TestContext& test, CaptureReplay& replay, const FaultList& list) {
  const auto start = std::chrono::steady_clock::now();
  const RunResult result = run_slot(test, replay, list.control_slot, 0, list.control_intervals);
  std::vector<std::string> problems;
  for (int cluster = 0; cluster < env::kClusters; ++cluster) {
    if (result.first_fail[cluster] & WKL_FIRST_FAIL_VALID_MASK)
      problems.push_back("cluster " + std::to_string(cluster) + " " + first_fail_text(result.first_fail[cluster]));
    if (result.vote_fail[cluster] & WKL_VOTE_FAIL_VALID_MASK)
      problems.push_back("cluster " + std::to_string(cluster) + " " + vote_fail_text(result.vote_fail[cluster]));
  }
  if (result.fail_status != 0) problems.push_back("FAIL_STATUS " + hex(result.fail_status));
  if (result.status & WKL_STATUS_NO_MAJORITY_MASK) problems.push_back("STATUS.NO_MAJORITY set");
  if (!(result.status & WKL_STATUS_BUSY_MASK) && status_result(result.status) != model::kResultPass)
    problems.push_back("session result " + std::to_string(status_result(result.status)) + ", not pass");
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  char text[160];
  std::snprintf(text, sizeof text, "control, netlist in slot %d without a fault: %u intervals voted in %llu cycles (%.1f s)",
                list.control_slot, result.voted, static_cast<unsigned long long>(result.cycles), seconds);
  test.note(text);
  for (const std::string& problem : problems) test.note("  control FAIL: " + problem);
  return problems.empty();
}

}  // namespace

// Runs the control and the faults of +attrib_faults, with the captures of
// +attrib_captures, and prints every miss. +attrib_shard=K/N runs every Nth fault from
// the Kth, and the control in shard 0 only.
WKL_TEST(attribution) {
  const FaultList list = read_faults(test, plusarg(test, "attrib_faults"));
  CaptureReplay replay(test, plusarg(test, "attrib_captures"));
  int shard = 0;
  int shards = 1;
  for (const std::string& arg : test.args())
    if (arg.rfind("+attrib_shard=", 0) == 0)
      test.check(std::sscanf(arg.c_str(), "+attrib_shard=%d/%d", &shard, &shards) == 2 && shards > 0 &&
                     shard >= 0 && shard < shards,
                 "cannot read " + arg);

  const bool control_clean = shard != 0 || run_control(test, replay, list);

  int runs = 0;
  int attributed = 0;
  int exact = 0;
  int broken = 0;
  for (const FaultCase& fault : list.faults) {
    if ((fault.index - 1) % shards != shard) continue;
    const auto start = std::chrono::steady_clock::now();
    const int interval = fault.pattern / kIntervalPatterns;
    const std::string name = "fault " + std::to_string(fault.index) + " SA" + std::to_string(fault.value) + " " + fault.site;
    ++runs;

    // A run that cannot finish counts as a miss, and the test fails after the others ran
    RunResult result;
    try {
      result = run_slot(test, replay, fault.slot, fault.index, interval + 1);
    } catch (const std::exception& error) {
      ++broken;
      test.note("MISS " + name + ": cluster " + std::to_string(fault.slot) + ", expected interval " +
                std::to_string(interval) + ", the run failed: " + error.what());
      continue;
    }

    const uint32_t first = result.first_fail[fault.slot];
    const uint32_t vote = result.vote_fail[fault.slot];
    const int first_pattern = int(WKL_FIELD_GET(first, WKL_FIRST_FAIL_PATTERN_MASK, WKL_FIRST_FAIL_PATTERN_SHIFT));
    const bool first_ok = (first & WKL_FIRST_FAIL_VALID_MASK) && first_pattern / kIntervalPatterns == interval;
    const bool vote_ok = (vote & WKL_VOTE_FAIL_VALID_MASK) &&
                         int(WKL_FIELD_GET(vote, WKL_VOTE_FAIL_INTERVAL_MASK, WKL_VOTE_FAIL_INTERVAL_SHIFT)) == interval;
    std::string others;
    for (int cluster = 0; cluster < env::kClusters; ++cluster) {
      if (cluster == fault.slot) continue;
      if ((result.first_fail[cluster] & WKL_FIRST_FAIL_VALID_MASK) || (result.vote_fail[cluster] & WKL_VOTE_FAIL_VALID_MASK))
        others += ", cluster " + std::to_string(cluster) + " named too (" +
                  first_fail_text(result.first_fail[cluster]) + ", " + vote_fail_text(result.vote_fail[cluster]) + ")";
    }
    const bool ok = first_ok && vote_ok && others.empty();
    attributed += ok;
    exact += ok && first_pattern == fault.pattern;

    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    char text[128];
    std::snprintf(text, sizeof text, "cluster %d, expected interval %d (pattern %d), seen ", fault.slot, interval,
                  fault.pattern);
    char time_text[32];
    std::snprintf(time_text, sizeof time_text, " (%.1f s)", seconds);
    test.note(std::string(ok ? "attributed " : "MISS ") + name + ": " + text + first_fail_text(first) + ", " +
              vote_fail_text(vote) + others + time_text);
  }

  const double percent = runs > 0 ? 100.0 * attributed / runs : 0.0;
  char summary[200];
  std::snprintf(summary, sizeof summary,
                "%d of %d faults attributed to the right cluster and interval (%.2f%%, target %.0f%%), "
                "%d at the exact first detecting pattern",
                attributed, runs, percent, kTargetPercent, exact);
  test.note(summary);
  test.check(runs > 0, "no fault in this shard");
  test.check(control_clean, "the fault-free control saw a fail");
  test.check(broken == 0, std::to_string(broken) + " fault runs failed to finish");
  test.check(percent >= kTargetPercent, "attribution below the target");
}
