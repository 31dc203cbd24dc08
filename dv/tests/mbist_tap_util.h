// Memory BIST bench of the hybrid build with both masters: register access through APB,
// through the TAP, or mixed

#pragma once

#include <random>
#include <string>
#include <vector>

#include "mbist_random_util.h"
#include "tap_util.h"

namespace wkl::tests {

constexpr uint32_t kTapStatusMemory = 1u << 14;

struct TapMbistBench {
  Harness harness;
  TapBfm tap;
  mbist::Model model;
  Access apb;
  Access tap_access;
  CommandMonitor monitor;
  DrainMonitor drain;
  int stages = 0;

  // A fixed acknowledge delay and hold, when given, make every session of a kind end on
  // the same edge
  explicit TapMbistBench(TestContext& test, int ack_delay = 0, int ack_hold = -1)
      : harness(test, env::uniform_setup(8)),
        tap(test, harness),
        model(harness_layout()),
        apb(apb_access(test, harness)),
        tap_access({[this](uint32_t addr) { return tap.read_ok(addr); },
                    [this](uint32_t addr, uint32_t data) { tap.write_ok(addr, data); }}) {
    if (ack_delay > 0) {
      AccelConfig fixed;
      fixed.ack_delay_min = fixed.ack_delay_max = ack_delay;
      if (ack_hold >= 0) fixed.ack_hold_min = fixed.ack_hold_max = ack_hold;
      harness.accel().configure(fixed);
    }
    harness.reset();
    tap.reset_by_trst();
    model.load_macros(macro::all());
    stages = harness_stages(harness);
    monitor.attach(harness);
    harness.add_callback([this](Harness& h) { drain.observe(h); });
  }

  TapMbistBench(const TapMbistBench&) = delete;
  TapMbistBench& operator=(const TapMbistBench&) = delete;

  // Each register access goes through APB or the TAP, drawn per access
  Access mixed(std::mt19937_64& random) {
    return {[this, &random](uint32_t addr) { return random() % 2 ? tap.read_ok(addr) : apb.read(addr); },
            [this, &random](uint32_t addr, uint32_t data) {
              if (random() % 2)
                tap.write_ok(addr, data);
              else
                apb.write(addr, data);
            }};
  }

  // APB for every access but CTRL, which goes through the TAP
  Access start_by_tap() {
    return {apb.read, [this](uint32_t addr, uint32_t data) {
              if (addr == WKL_REG_CTRL)
                tap.write_ok(addr, data);
              else
                apb.write(addr, data);
            }};
  }

  void clear_status(const Access& access) {
    access.write(WKL_REG_ERROR, kErrorAll);
    access.write(WKL_REG_FENCE, 0xFFFF);
    access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  }

  void collar_power_on_reset() {
    harness.set_collar_por((1u << mbist::kPartitions) - 1);
    harness.step(2);
    harness.set_collar_por(0);
    harness.step(1);
    power_on_reset_all(model);
  }
};

// Chains of the given partitions through the given master against the model
inline void check_some_chains(TestContext& test, const Access& access, const mbist::Model& model,
                              const std::vector<int>& partitions) {
  for (int partition : partitions) {
    const std::vector<bool> expected = model.chain(partition);
    const std::vector<bool> seen = read_chain(test, access, partition, int(expected.size()));
    test.check(seen == expected, "repair chain of partition " + std::to_string(partition) + ": expected" +
                                     describe_segment(model.layout(), partition, expected) + ", seen" +
                                     describe_segment(model.layout(), partition, seen));
  }
}

}  // namespace wkl::tests
