// APB and TAP as two masters: a TAP write racing a session start, and interleaved
// reads of the fail FIFO and the history

#include <algorithm>
#include <map>

#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// The fail FIFO and each master's holding register as the specification's section
// "Register access from the TAP" describes them
struct TwoMasterFifo {
  struct Copy {
    bool valid = false;
    model::FailEntry entry;
    bool popped_since = false;
    bool operator==(const Copy& other) const {
      return valid == other.valid && popped_since == other.popped_since && (!valid || entry == other.entry);
    }
  };
  std::deque<model::FailEntry> fifo;
  std::array<Copy, 2> copy{};

  bool operator==(const TwoMasterFifo& other) const {
    return copy[0] == other.copy[0] && copy[1] == other.copy[1] && fifo.size() == other.fifo.size() &&
           std::equal(fifo.begin(), fifo.end(), other.fifo.begin());
  }

  void pop() {
    fifo.pop_front();
    for (Copy& held : copy) held.popped_since = true;
  }

  uint32_t read_lo(int master) {
    Copy& held = copy[master];
    if (fifo.empty()) {
      held.valid = false;
      return 0;
    }
    held = {true, fifo.front(), false};
    return held.entry.lo();
  }

  uint32_t read_hi(int master) {
    Copy& held = copy[master];
    if (held.valid) {
      const bool pop_now = !held.popped_since;
      const uint32_t value = held.entry.hi() & (pop_now ? ~0u : ~WKL_FAIL_HI_VALID_MASK);
      held.valid = false;
      if (pop_now) pop();
      return value;
    }
    if (fifo.empty()) return 0;
    const uint32_t value = fifo.front().hi();
    pop();
    return value;
  }

  uint32_t access(int master, bool hi) { return hi ? read_hi(master) : read_lo(master); }
};

constexpr int kApb = 0;
constexpr int kTap = 1;

const char* master_name(int master) { return master == kApb ? "APB" : "TAP"; }

// A session whose fault in cluster 3 leaves entries in the FIFO, checked against the model
Session fill_fifo(TestContext& test, Harness& harness, Config& config, int session) {
  env::Fault fault;
  fault.active = true;
  fault.cluster = 3;
  fault.chain = 7 + session;
  fault.cell = 2 + session;
  fault.value = 1;
  harness.clear_faults();
  harness.add_fault(fault);
  Session expected = predict(config, harness.setup());
  model::Model::judge(expected, config);
  write_ok(test, harness, WKL_REG_FENCE, 0xFFFF);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  run_session(test, harness, config);
  const uint32_t count = WKL_FIELD_GET(read_ok(test, harness, WKL_REG_FAIL_STATUS), WKL_FAIL_STATUS_COUNT_MASK,
                                       WKL_FAIL_STATUS_COUNT_SHIFT);
  test.check_eq(count, uint32_t(expected.fifo_without_pops().size()), "FAIL_STATUS entries after the session");
  test.check(count >= 8, "too few fail entries for the test, " + std::to_string(count));
  return expected;
}

uint32_t master_read(TestContext& test, Harness& harness, TapBfm& tap, int master, uint32_t addr) {
  return master == kApb ? read_ok(test, harness, addr) : tap.read_ok(addr);
}

}  // namespace

// A TAP write of GOLDEN_CLUSTER whose update sweeps across a session start from APB,
// then from the scheduler. A write served before the start completes with OK and the
// session uses it; one served in the start cycle or later completes with ERROR and
// changes nothing.
WKL_HYBRID_TEST(tap_config_race) {
  env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  Config config = small_config(test.seed(), 6, 8);
  const Session expected = predict_passing(test, config, setup);
  const uint32_t good = config.golden_cluster;
  const uint32_t bad = good ^ 0x5A5AA5A5u;
  program(test, harness, config);

  for (int source = 0; source < 2; ++source) {
    const std::string name = source == 0 ? "APB start" : "scheduler start";
    std::map<std::string, int> outcomes;
    int64_t first_ok = 1000;
    int64_t last_error = -1000;
    for (uint64_t delay = 1; delay <= 72; ++delay) {
      write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, good);
      tap.issue(kTapOpWrite, WKL_REG_GOLDEN_CLUSTER, bad, TapState::kPauseDr);

      // The start lands about 25 core edges before to 45 after the update
      uint64_t start_edge = 0;
      ApbHandle start;
      ApbHandle period;
      int watch = 0;
      if (source == 0) {
        start = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK, 0xF, harness.cycle() + delay);
      } else {
        period = harness.queue_write(WKL_REG_SCHED_PERIOD, uint32_t(delay), 0xF, harness.cycle() + 1);
        watch = harness.add_callback([&start_edge, period](Harness& h) {
          if (start_edge == 0 && h.ports().busy) {
            start_edge = h.cycle() - 1;
            h.queue_write(WKL_REG_SCHED_PERIOD, 0);
          }
        });
        harness.step(2);
      }
      tap.update_from_pause();
      const uint64_t update = tap.update_cycle();
      const TapOutcome outcome = tap.wait();
      if (period) test.check(period->done && !period->error, name + ": SCHED_PERIOD write");
      if (source == 0) {
        harness.wait(start);
        test.check(!start->error, name + ": CTRL.START refused");
        start_edge = start->serve_edge;
      }
      wait_idle(test, harness, 20000);
      if (watch) harness.remove_callback(watch);
      while (!harness.apb_idle()) harness.step();

      const int64_t offset = int64_t(start_edge) - int64_t(update);
      const std::string what = name + " " + std::to_string(offset) + " core edges after the TAP update";
      const uint32_t golden = read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER);
      const uint32_t result = status_result(read_ok(test, harness, WKL_REG_STATUS));
      if (outcome.status == kTapOk) {
        test.check_eq(golden, bad, what + ": GOLDEN_CLUSTER after an OK write");
        test.check_eq(result, uint32_t(WKL_RESULT_FAIL), what + ": session with the written golden value");
        test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0xFFFFu, what + ": FENCE");
        first_ok = std::min(first_ok, offset);
      } else if (outcome.status == kTapError) {
        test.check_eq(golden, good, what + ": GOLDEN_CLUSTER after a locked write");
        test.check_eq(result, uint32_t(expected.result), what + ": session with the old golden value");
        last_error = std::max(last_error, offset);
      } else {
        test.fail(what + ": status " + tap_status_name(outcome.status));
      }
      outcomes[tap_status_name(outcome.status)]++;
      write_ok(test, harness, WKL_REG_FENCE, 0xFFFF);
      write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
    }
    test.note(name + ": " + std::to_string(outcomes["OK"]) + " writes before the start, " +
              std::to_string(outcomes["ERROR"]) + " locked, OK from offset " + std::to_string(first_ok) +
              ", ERROR up to " + std::to_string(last_error));
    test.check(outcomes["OK"] > 0 && outcomes["ERROR"] > 0, name + ": the sweep did not cross the start");
  }
  check_accelerator(test, harness);
}

// H-03: APB and TAP drain the fail FIFO with interleaved LO and HI reads, first in
// turn and then with accesses that meet, and read the history through their own
// HIST_INDEX
WKL_HYBRID_TEST(tap_fifo_two_masters) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 11 + 4);
  Config config = small_config(test.seed(), 200, 16);
  predict_passing(test, config, setup);
  program(test, harness, config);

  // Accesses in turn, starting with the case of the review
  Session expected = fill_fifo(test, harness, config, 0);
  TwoMasterFifo reference;
  for (const auto& entry : expected.fifo_without_pops()) reference.fifo.push_back(entry);
  std::vector<std::pair<int, bool>> script{{kApb, false}, {kTap, false}, {kApb, true}, {kTap, true},
                                           {kTap, false}, {kApb, false}, {kTap, true}, {kApb, true}};
  for (int step = 0; step < 200 || !reference.fifo.empty(); ++step) {
    test.check(step < 2000, "FIFO not drained after 2000 reads");
    const int master = step < int(script.size()) ? script[step].first : int(random() % 2);
    const bool hi = step < int(script.size()) ? script[step].second : (random() % 3 == 0);
    const uint32_t addr = hi ? WKL_REG_FAIL_ENTRY_HI : WKL_REG_FAIL_ENTRY_LO;
    const uint32_t wanted = reference.access(master, hi);
    test.check_eq(master_read(test, harness, tap, master, addr), wanted,
                  "read " + std::to_string(step) + ", " + master_name(master) + (hi ? " HI" : " LO"));
  }
  for (int master : {kApb, kTap}) {
    if (!reference.copy[master].valid) continue;
    const uint32_t wanted = reference.read_hi(master);
    test.check_eq(master_read(test, harness, tap, master, WKL_REG_FAIL_ENTRY_HI), wanted,
                  std::string("last HI read by ") + master_name(master));
  }

  // History through each master's own index, in turn
  const int entries = expected.history_count;
  test.check(entries >= 3, "too few history entries");
  auto entry_lo = [&](int index) {
    return expected.intervals[index].no_majority ? 0u : expected.intervals[index].majority;
  };
  std::array<int, 2> index{1, entries - 1};
  write_ok(test, harness, WKL_REG_HIST_INDEX, uint32_t(index[kApb]));
  tap.write_ok(WKL_REG_HIST_INDEX, uint32_t(index[kTap]));
  for (int step = 0; step < 40; ++step) {
    const int master = int(random() % 2);
    const int what = int(random() % 4);
    const std::string text = "history step " + std::to_string(step) + ", " + master_name(master);
    if (what == 0) {
      index[master] = int(random() % entries);
      if (master == kApb)
        write_ok(test, harness, WKL_REG_HIST_INDEX, uint32_t(index[master]));
      else
        tap.write_ok(WKL_REG_HIST_INDEX, uint32_t(index[master]));
    } else if (what == 1) {
      test.check_eq(master_read(test, harness, tap, master, WKL_REG_HIST_INDEX), uint32_t(index[master]),
                    text + " HIST_INDEX");
    } else if (what == 2) {
      test.check_eq(master_read(test, harness, tap, master, WKL_REG_HIST_DATA_LO), entry_lo(index[master]),
                    text + " HIST_DATA_LO of entry " + std::to_string(index[master]));
    } else {
      test.check_eq(master_read(test, harness, tap, master, WKL_REG_HIST_DATA_HI),
                    expected.intervals[index[master]].snapshot[model::kShared],
                    text + " HIST_DATA_HI of entry " + std::to_string(index[master]));
    }
  }

  // Accesses that meet: each TAP read has an APB read of the FIFO or an APB write of
  // HIST_INDEX placed around its update. The results must match one of the two
  // orders, and the set of states that could follow is carried on.
  expected = fill_fifo(test, harness, config, 1);
  std::vector<TwoMasterFifo> states(1);
  for (const auto& entry : expected.fifo_without_pops()) states[0].fifo.push_back(entry);
  int history_meets = 0;
  for (int step = 0; step < 160; ++step) {
    const bool apb_hi = random() % 3 == 0;
    const bool tap_hi = random() % 3 == 0;
    const bool history = step % 8 == 7;
    const int tap_index = int(random() % entries);
    const int apb_index = int(random() % entries);
    if (history) tap.write_ok(WKL_REG_HIST_INDEX, uint32_t(tap_index));

    const uint32_t tap_addr = history ? WKL_REG_HIST_DATA_LO : tap_hi ? WKL_REG_FAIL_ENTRY_HI : WKL_REG_FAIL_ENTRY_LO;
    tap.issue(kTapOpRead, tap_addr, 0, TapState::kPauseDr);
    ApbHandle apb = history ? harness.queue_write(WKL_REG_HIST_INDEX, uint32_t(apb_index), 0xF,
                                                  harness.cycle() + 1 + random() % 50)
                            : harness.queue_read(apb_hi ? WKL_REG_FAIL_ENTRY_HI : WKL_REG_FAIL_ENTRY_LO,
                                                 harness.cycle() + 1 + random() % 50);
    tap.update_from_pause();
    const TapOutcome outcome = tap.wait();
    harness.wait(apb);
    const std::string text = "meeting " + std::to_string(step);
    test.check(outcome.status == kTapOk && !apb->error, text + ": access failed");

    if (history) {
      ++history_meets;
      test.check_eq(outcome.rdata, entry_lo(tap_index), text + ": TAP HIST_DATA_LO beside an APB HIST_INDEX write");
      test.check_eq(read_ok(test, harness, WKL_REG_HIST_DATA_LO), entry_lo(apb_index), text + ": APB HIST_DATA_LO");
      continue;
    }
    std::vector<TwoMasterFifo> next;
    for (const TwoMasterFifo& state : states) {
      for (int order = 0; order < 2; ++order) {
        TwoMasterFifo copy = state;
        uint32_t apb_value = 0;
        uint32_t tap_value = 0;
        if (order == 0) {
          apb_value = copy.access(kApb, apb_hi);
          tap_value = copy.access(kTap, tap_hi);
        } else {
          tap_value = copy.access(kTap, tap_hi);
          apb_value = copy.access(kApb, apb_hi);
        }
        if (apb_value == apb->rdata && tap_value == outcome.rdata &&
            std::find(next.begin(), next.end(), copy) == next.end())
          next.push_back(copy);
      }
    }
    if (next.empty())
      test.fail(text + ": APB " + (apb_hi ? "HI " : "LO ") + hex(apb->rdata) + " and TAP " + (tap_hi ? "HI " : "LO ") +
                hex(outcome.rdata) + " fit no order of the two reads");
    states = next;
  }
  test.note(std::to_string(history_meets) + " history meetings, " + std::to_string(states.size()) +
            " possible FIFO states at the end");
  check_accelerator(test, harness);
}
