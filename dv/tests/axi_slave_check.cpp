// The harness's AXI4 read slave and its protocol monitor, against a plain C++ master

#include <deque>
#include <random>

#include "axi_slave.h"
#include "test_registry.h"

using namespace wkl;

namespace {

constexpr uint64_t kBase = 0x8000'0000ull;

struct Request {
  uint64_t addr = 0;
  int beats = 1;
};

// A well-behaved master: offers queued bursts in order with at most max_in_flight
// owed, keeps each offer until its handshake and holds RREADY high. Tests break one rule
// at a time through the pins.
struct Master {
  AxiReadSlave& slave;
  std::deque<Request> pending;
  AxiMasterPins pins;
  std::vector<uint64_t> handshake_edges;
  std::vector<AxiBeatRecord> beats;
  int max_in_flight = 1000;
  int in_flight = 0;
  bool offering = false;
  bool rready = true;

  explicit Master(AxiReadSlave& s) : slave(s) {}

  void prepare() {
    if (!offering && !pending.empty() && in_flight < max_in_flight) offering = true;
    pins.arvalid = offering;
    if (offering) {
      pins.araddr = pending.front().addr;
      pins.arlen = uint8_t(pending.front().beats - 1);
    }
    pins.arsize = 3;
    pins.arburst = kAxiBurstIncr;
    pins.arid = 0;
    pins.rready = rready;
  }

  void edge() {
    const AxiSlavePins out = slave.outputs();
    const bool ar = pins.arvalid && out.arready;
    const bool r = out.rvalid && pins.rready;
    slave.tick(pins);
    if (r) {
      beats.push_back({slave.edges(), 0, out.rdata, out.rresp, out.rlast});
      if (out.rlast) --in_flight;
    }
    if (ar && offering) {
      pending.pop_front();
      offering = false;
      ++in_flight;
      handshake_edges.push_back(slave.edges());
    }
  }

  void step(int cycles = 1) {
    for (int cycle = 0; cycle < cycles; ++cycle) {
      prepare();
      edge();
    }
  }

  bool run_until_drained(int limit) {
    for (int cycle = 0; cycle < limit; ++cycle) {
      if (pending.empty() && slave.beats_owed() == 0) return true;
      step();
    }
    return false;
  }
};

std::vector<uint64_t> fill(AxiReadSlave& slave, uint64_t base, int words, uint64_t seed) {
  std::mt19937_64 random(seed);
  std::vector<uint64_t> values(words);
  for (auto& value : values) value = random();
  slave.load(base, values);
  return values;
}

// Data and RLAST of every beat against the memory, in burst order
void check_beats(TestContext& test, const Master& master, const std::vector<Request>& bursts,
                 const std::vector<uint64_t>& memory, const std::string& what) {
  size_t beat = 0;
  for (const Request& burst : bursts) {
    for (int index = 0; index < burst.beats; ++index, ++beat) {
      test.check(beat < master.beats.size(), what + ": beats missing");
      const uint64_t word = (burst.addr - kBase) / 8 + uint64_t(index);
      test.check_eq(master.beats[beat].data, memory.at(word), what + ": beat " + std::to_string(beat));
      test.check_eq(master.beats[beat].last, index + 1 == burst.beats,
                    what + ": RLAST of beat " + std::to_string(beat));
      test.check_eq(master.beats[beat].resp, kAxiOkay, what + ": RRESP of beat " + std::to_string(beat));
    }
  }
  test.check_eq(master.beats.size(), beat, what + ": beat count");
}

// Runs a master that breaks one rule and returns the monitor's breach count
template <typename Body>
int breaches(const AxiSlaveConfig& config, Body body) {
  AxiReadSlave slave(config);
  Master master(slave);
  body(master);
  return slave.errors();
}

}  // namespace

WKL_TEST(axi_slave_model) {
  // Latency: the first beat's handshake comes exactly L edges after the address's
  for (int latency : {1, 2, 7, 256, 1024}) {
    AxiSlaveConfig config;
    config.latency = latency;
    AxiReadSlave slave(config);
    const auto memory = fill(slave, kBase, 64, 1);
    Master master(slave);
    const std::vector<Request> bursts{{kBase, 16}, {kBase + 128, 16}, {kBase + 256, 3}};
    for (const auto& burst : bursts) master.pending.push_back(burst);
    test.check(master.run_until_drained(latency + 200), "latency " + std::to_string(latency) + ": not drained");
    check_beats(test, master, bursts, memory, "latency " + std::to_string(latency));
    test.check_eq(master.beats[0].edge, master.handshake_edges[0] + uint64_t(latency),
                  "latency " + std::to_string(latency) + ": first beat edge");
    for (size_t beat = 1; beat < master.beats.size(); ++beat)
      test.check(master.beats[beat].edge == master.beats[beat - 1].edge + 1 ||
                     (beat >= 16 && master.beats[beat].edge ==
                                        master.handshake_edges[beat / 16] + uint64_t(latency)),
                 "latency " + std::to_string(latency) + ": unexpected gap before beat " + std::to_string(beat));
    slave.check(test);
  }

  // Gaps and ARREADY back-pressure keep data and order
  {
    AxiSlaveConfig config;
    config.seed = test.seed();
    config.latency = 20;
    config.latency_spread = 30;
    config.gap_percent = 40;
    config.gap_max = 6;
    config.arready_low_percent = 60;
    AxiReadSlave slave(config);
    const auto memory = fill(slave, kBase, 512, 2);
    Master master(slave);
    master.max_in_flight = 8;
    std::vector<Request> bursts;
    for (int index = 0; index < 40; ++index) bursts.push_back({kBase + 128 * uint64_t(index % 32), 1 + index % 16});
    for (const auto& burst : bursts) master.pending.push_back(burst);
    int stalled_offers = 0;
    int owed_peak = 0;
    for (int cycle = 0; cycle < 20000 && (!master.pending.empty() || slave.beats_owed() > 0); ++cycle) {
      master.prepare();
      if (master.pins.arvalid && !slave.outputs().arready) ++stalled_offers;
      master.edge();
      owed_peak = std::max(owed_peak, slave.bursts_owed());
    }
    check_beats(test, master, bursts, memory, "gaps");
    test.check(slave.gap_edges() > 20, "gaps: too few gap cycles");
    test.check(stalled_offers > 10, "gaps: too few ARREADY stalls");
    test.check(owed_peak >= 4, "gaps: too few bursts in flight");
    slave.check(test);
  }

  // A fixed ARREADY wait puts every address handshake a known number of edges after
  // the address is first offered
  for (int wait : {0, 1, 3}) {
    AxiSlaveConfig config;
    config.arready_wait = wait;
    AxiReadSlave slave(config);
    Master master(slave);
    for (int burst = 0; burst < 3; ++burst) master.pending.push_back({kBase + 128 * uint64_t(burst), 2});
    std::vector<uint64_t> offered;
    for (int cycle = 0; cycle < 40; ++cycle) {
      const bool was_offering = master.offering;
      master.prepare();
      if (master.offering && !was_offering) offered.push_back(slave.edges() + 1);
      master.edge();
    }
    test.check_eq(master.handshake_edges.size(), size_t(3), "ARREADY wait: handshakes");
    for (size_t burst = 0; burst < 3; ++burst)
      test.check_eq(master.handshake_edges[burst], offered.at(burst) + uint64_t(wait),
                    "ARREADY wait " + std::to_string(wait) + ": handshake edge of burst " + std::to_string(burst));
    slave.check(test);
  }

  // Error responses on chosen beats, the rest of the burst as usual
  {
    AxiReadSlave slave;
    const auto memory = fill(slave, kBase, 32, 3);
    slave.set_error(kBase + 8 * 5, kAxiSlverr);
    slave.set_error(kBase + 8 * 17, kAxiDecerr);
    Master master(slave);
    master.pending.push_back({kBase, 16});
    master.pending.push_back({kBase + 128, 16});
    test.check(master.run_until_drained(100), "errors: not drained");
    test.check_eq(master.beats.size(), size_t(32), "errors: beat count");
    for (size_t beat = 0; beat < 32; ++beat) {
      const uint8_t resp = beat == 5 ? kAxiSlverr : beat == 17 ? kAxiDecerr : kAxiOkay;
      test.check_eq(master.beats[beat].resp, resp, "errors: RRESP of beat " + std::to_string(beat));
      if (resp == kAxiOkay) test.check_eq(master.beats[beat].data, memory[beat], "errors: data");
    }
    slave.check(test);
  }

  // Silent memory takes addresses and owes the beats until it speaks again
  {
    AxiReadSlave slave;
    const auto memory = fill(slave, kBase, 32, 4);
    slave.set_silent(true);
    Master master(slave);
    master.pending.push_back({kBase, 16});
    master.pending.push_back({kBase + 128, 8});
    master.step(500);
    test.check(master.beats.empty() && master.pending.empty(), "silent: a beat came or an address was refused");
    test.check_eq(slave.beats_owed(), 24, "silent: beats owed");
    slave.set_silent(false);
    test.check(master.run_until_drained(100), "silent: not drained after speaking");
    check_beats(test, master, {{kBase, 16}, {kBase + 128, 8}}, memory, "silent");
    slave.check(test);
  }

  // The bus reset drops what is owed, and nothing stale follows it
  {
    AxiSlaveConfig config;
    config.latency = 50;
    AxiReadSlave slave(config);
    const auto memory = fill(slave, kBase, 64, 5);
    Master master(slave);
    master.pending.push_back({kBase, 16});
    master.pending.push_back({kBase + 128, 16});
    master.step(10);
    test.check_eq(slave.beats_owed(), 32, "reset: beats owed before");
    slave.set_reset(true);
    test.check(!slave.outputs().arready && !slave.outputs().rvalid, "reset: outputs high in reset");
    master.pins = AxiMasterPins();
    for (int cycle = 0; cycle < 3; ++cycle) slave.tick(master.pins);
    slave.set_reset(false);
    test.check_eq(slave.beats_owed(), 0, "reset: beats owed after");
    test.check_eq(slave.beats_dropped(), uint64_t(32), "reset: beats dropped");
    master.in_flight = 0;
    master.pins = AxiMasterPins();
    slave.tick(master.pins);
    master.pending.push_back({kBase + 256, 4});
    test.check(master.run_until_drained(200), "reset: not drained");
    check_beats(test, master, {{kBase + 256, 4}}, memory, "reset");
    slave.check(test);
  }

  // The monitor finds each broken rule, one at a time
  AxiSlaveConfig strict;
  strict.latency = 40;
  strict.arready_low_percent = 100;
  auto offer = [](Master& master, uint64_t addr, int beats) {
    master.pending.push_back({addr, beats});
    master.prepare();
  };
  struct Case {
    const char* name;
    int seen;
  };
  std::vector<Case> cases;
  cases.push_back({"ARVALID withdrawn", breaches(strict, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.edge();
                     m.pins.arvalid = false;
                     m.edge();
                   })});
  cases.push_back({"ARADDR changed", breaches(strict, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.edge();
                     m.pins.araddr += 8;
                     m.edge();
                   })});
  cases.push_back({"ARLEN changed", breaches(strict, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.edge();
                     m.pins.arlen = 7;
                     m.edge();
                   })});
  cases.push_back({"ARCACHE changed", breaches(strict, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.edge();
                     m.pins.arcache = 2;
                     m.edge();
                   })});
  AxiSlaveConfig open;
  open.latency = 40;
  cases.push_back({"4 KB crossing", breaches(open, [&](Master& m) {
                     offer(m, kBase + 4096 - 64, 16);
                     m.edge();
                   })});
  cases.push_back({"ARLEN above 15", breaches(open, [&](Master& m) {
                     offer(m, kBase, 17);
                     m.edge();
                   })});
  cases.push_back({"ARSIZE not 3", breaches(open, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.pins.arsize = 2;
                     m.edge();
                   })});
  cases.push_back({"ARBURST not INCR", breaches(open, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.pins.arburst = 2;
                     m.edge();
                   })});
  cases.push_back({"ARID not 0", breaches(open, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.pins.arid = 1;
                     m.edge();
                   })});
  cases.push_back({"unaligned address", breaches(open, [&](Master& m) {
                     offer(m, kBase + 4, 1);
                     m.edge();
                   })});
  cases.push_back({"nine bursts owed", breaches(open, [&](Master& m) {
                     for (int burst = 0; burst < 9; ++burst) m.pending.push_back({kBase + 128 * uint64_t(burst), 1});
                     m.step(12);
                   })});
  AxiSlaveConfig small = open;
  small.max_beats = 40;
  cases.push_back({"more beats owed than allowed", breaches(small, [&](Master& m) {
                     for (int burst = 0; burst < 3; ++burst) m.pending.push_back({kBase + 128 * uint64_t(burst), 16});
                     m.step(5);
                   })});
  cases.push_back({"RREADY low while owed", breaches(open, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.edge();
                     m.rready = false;
                     m.step(1);
                   })});
  cases.push_back({"ARVALID in bus reset", breaches(open, [&](Master& m) {
                     m.slave.set_reset(true);
                     offer(m, kBase, 4);
                     m.edge();
                   })});
  AxiSlaveConfig window = open;
  window.window_base = kBase;
  window.window_size = 256;
  cases.push_back({"burst outside the window", breaches(window, [&](Master& m) {
                     offer(m, kBase + 192, 16);
                     m.edge();
                   })});
  AxiSlaveConfig attributes = open;
  attributes.arcache = 3;
  attributes.arprot = 2;
  cases.push_back({"ARCACHE and ARPROT", breaches(attributes, [&](Master& m) {
                     offer(m, kBase, 4);
                     m.edge();
                   })});
  for (const Case& entry : cases) test.check(entry.seen > 0, std::string("monitor missed: ") + entry.name);

  // And stays quiet for legal ones at the limits
  const int legal = breaches(open, [&](Master& m) {
    for (int burst = 0; burst < 8; ++burst) m.pending.push_back({kBase + 4096 - 128 + 128 * uint64_t(burst), 16});
    m.step(12);
    test.check_eq(m.slave.bursts_owed(), 8, "legal run: bursts owed");
    test.check_eq(m.slave.beats_owed(), 128, "legal run: beats owed");
    m.step(300);
  });
  test.check_eq(legal, 0, "monitor breaches on a legal run of 8 bursts of 16 beats");

  // fail_fast throws at the breach
  AxiSlaveConfig fast = open;
  fast.fail_fast = true;
  bool thrown = false;
  try {
    breaches(fast, [&](Master& m) {
      offer(m, kBase + 4, 1);
      m.edge();
    });
  } catch (const TestFailure&) {
    thrown = true;
  }
  test.check(thrown, "fail_fast did not throw");
  test.note(std::to_string(cases.size()) + " broken rules caught, legal limits pass");
}
