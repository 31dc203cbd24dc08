// TAP instructions, register access and a whole session through the TAP

#include <cstdio>
#include <map>
#include <regex>

#include "bitbang_server.h"
#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// TMS sequence from Run-Test/Idle to a state, found by breadth-first search
std::vector<bool> path_from_idle(TapState target) {
  std::vector<std::vector<bool>> paths(16);
  std::vector<bool> seen(16, false);
  std::deque<TapState> queue{TapState::kRunTestIdle};
  seen[int(TapState::kRunTestIdle)] = true;
  while (!queue.empty()) {
    const TapState state = queue.front();
    queue.pop_front();
    for (bool tms : {false, true}) {
      const TapState next = tap_next(state, tms);
      if (seen[int(next)]) continue;
      seen[int(next)] = true;
      paths[int(next)] = paths[int(state)];
      paths[int(next)].push_back(tms);
      queue.push_back(next);
    }
  }
  return paths[int(target)];
}

void check_idcode(TestContext& test, TapBfm& tap, uint64_t filler, const std::string& what) {
  test.check_eq(tap.instruction(), kTapIrIdcode, what + ": instruction tracked by the master");
  // 64 bits through the 32-bit register show the IDCODE and then the first bits shifted in
  const uint64_t captured = tap.dr_scan(filler, 64);
  test.check_eq(uint32_t(captured), kTapIdcodeDefault, what + ": IDCODE");
  test.check_eq(uint32_t(captured >> 32), uint32_t(filler), what + ": IDCODE register length");
}

}  // namespace

// IDCODE after trst_n and after Test-Logic-Reset through TMS from every state, and
// BYPASS on every code that selects it
WKL_HYBRID_TEST(tap_idcode_bypass) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  std::mt19937_64 random(test.seed() * 31 + 7);

  tap.reset_by_trst();
  check_idcode(test, tap, random(), "after trst_n");

  for (int index = 0; index < 16; ++index) {
    const TapState target = static_cast<TapState>(index);
    const std::string what = std::string("five TMS-high cycles from ") + tap_state_name(target);
    tap.ir_scan(kTapIrBypass);
    tap.idle(1);
    for (bool tms : path_from_idle(target)) tap.clock(tms, true);
    test.check(tap.state() == target, what + ": the master missed the state");
    tap.reset_by_tms();
    check_idcode(test, tap, random(), what);
  }

  for (uint32_t code = 0; code < 16; ++code) {
    if (code == kTapIrIdcode || code == kTapIrRegAccess || code == kTapIrStatus) continue;
    const std::string what = "BYPASS with code " + std::to_string(code);
    tap.ir_scan(code);
    const uint64_t value = random() & ((uint64_t(1) << 41) - 1);
    const uint64_t captured = tap.dr_scan(value, 41);
    test.check_eq(captured & 1, 0u, what + ": captured bit");
    test.check_eq(captured >> 1, value & ((uint64_t(1) << 40) - 1), what + ": one-bit delay");
  }

  // STATUS TDR with the core idle after reset, and REG_ACCESS length 46
  const uint32_t status = tap.status_tdr();
  test.check_eq(status, kTapStatusStartAllowed, "STATUS TDR after reset");
  tap.select(kTapIrRegAccess);
  const uint64_t marker = random() & 0x3FFFF;
  const uint64_t captured = tap.dr_scan(marker, 64);
  test.check_eq(captured >> 46, marker, "REG_ACCESS register length");
  test.check_eq((captured >> 32) & 7, uint64_t(kTapNone), "REG_ACCESS status before any access");
  test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER), 0u, "GOLDEN_CLUSTER after OP 0 scans");
  check_accelerator(test, harness);
}

// Register reads and writes through the TAP against the register map, with errors,
// locking, OP 0 and 3, and an update that meets an outstanding access
WKL_HYBRID_TEST(tap_reg_access) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 17 + 3);

  // Reset values of the identification and hybrid-only registers
  test.check_eq(tap.read_ok(WKL_REG_ID), WKL_ID_VALUE, "ID");
  test.check_eq(tap.read_ok(WKL_REG_BUILD), kBuildHybrid, "BUILD");
  test.check_eq(tap.read_ok(kRegCompCfg), 0x400u, "COMP_CFG reset value");
  test.check_eq(tap.read_ok(kRegChanClusterEnable), 0xFFFFu, "CHAN_CLUSTER_ENABLE reset value");
  test.check_eq(tap.read_ok(WKL_REG_COMPARE_ENABLE), 0xFFFFu, "COMPARE_ENABLE reset value");
  test.check_eq(tap.read_ok(WKL_REG_CLOCK_CFG), 0x208u, "CLOCK_CFG reset value");

  // Seeds and goldens through the TAP, read back by both masters, parity clean
  std::array<uint32_t, 18> words{};
  for (int index = 0; index < 16; ++index) {
    words[index] = uint32_t(random());
    tap.write_ok(index % 2 ? WKL_REG_SEED_HI(index / 2) : WKL_REG_SEED_LO(index / 2), words[index]);
  }
  words[16] = uint32_t(random());
  words[17] = uint32_t(random());
  tap.write_ok(WKL_REG_GOLDEN_CLUSTER, words[16]);
  tap.write_ok(WKL_REG_GOLDEN_SHARED, words[17]);
  for (int index = 0; index < 18; ++index) {
    const uint32_t addr = index == 16   ? WKL_REG_GOLDEN_CLUSTER
                          : index == 17 ? WKL_REG_GOLDEN_SHARED
                          : index % 2   ? WKL_REG_SEED_HI(index / 2)
                                        : WKL_REG_SEED_LO(index / 2);
    test.check_eq(tap.read_ok(addr), words[index], "protected word " + std::to_string(index) + " through the TAP");
    test.check_eq(read_ok(test, harness, addr), words[index], "protected word " + std::to_string(index) + " by APB");
  }
  test.check_eq(tap.read_ok(WKL_REG_PARITY_STATUS), 0u, "PARITY_STATUS after TAP writes");

  // Field widths and saturation as APB sees them
  tap.write_ok(WKL_REG_COMPARE_ENABLE, 0xFFFFFFFF);
  test.check_eq(tap.read_ok(WKL_REG_COMPARE_ENABLE), 0xFFFFu, "COMPARE_ENABLE after writing all ones");
  tap.write_ok(WKL_REG_CLOCK_CFG, 0x1F);
  test.check_eq(tap.read_ok(WKL_REG_CLOCK_CFG), 20u, "CLOCK_CFG.SETTLE saturated");
  write_ok(test, harness, WKL_REG_IRQ_ENABLE, 0x15);
  test.check_eq(tap.read_ok(WKL_REG_IRQ_ENABLE), 0x15u, "IRQ_ENABLE written by APB, read through the TAP");
  write_ok(test, harness, WKL_REG_IRQ_ENABLE, 0);

  // Errors
  TapOutcome outcome = tap.write(WKL_REG_ID, 0x12345678);
  test.check_eq(outcome.status, uint32_t(kTapError), "write to ID");
  test.check_eq(tap.read_ok(WKL_REG_ID), WKL_ID_VALUE, "ID after a write");
  for (uint32_t addr : {0x04Cu, 0x0A8u, 0x3FCu, 0xFFCu}) {
    outcome = tap.write(addr, 0xFFFFFFFF);
    test.check_eq(outcome.status, uint32_t(kTapError), "write to unmapped " + hex(addr));
    outcome = tap.read(addr);
    test.check_eq(outcome.status, uint32_t(kTapError), "read of unmapped " + hex(addr));
  }
  test.check_eq(tap.read_ok(WKL_REG_CTRL), 0u, "read of the write-only CTRL");

  // OP 0 and OP 3 issue nothing and leave the last outcome in place
  const uint32_t golden = tap.read_ok(WKL_REG_GOLDEN_CLUSTER);
  outcome = tap.poll();
  test.check(outcome.status == kTapOk && outcome.rdata == golden, "OP 0 poll after a read");
  tap.issue(kTapOpNoneAlso, WKL_REG_GOLDEN_CLUSTER, ~golden);
  tap.idle(16);
  outcome = tap.poll();
  test.check(outcome.status == kTapOk && outcome.rdata == golden, "poll after OP 3");
  test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER), golden, "GOLDEN_CLUSTER after OP 3");

  // A second full scan straight after an update issues its own access, because the
  // first one has completed long before 46 shift cycles are over
  for (int round = 0; round < 4; ++round) {
    const uint32_t first = uint32_t(random());
    const uint32_t second = uint32_t(random());
    tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, first, TapState::kUpdateDr);
    const TapOutcome seen = tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, second);
    test.check(seen.status == kTapPending || seen.status == kTapOk,
               std::string("capture right after an update: ") + tap_status_name(seen.status));
    test.check_eq(tap.wait().status, uint32_t(kTapOk), "second write after a full scan");
    test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), second, "GOLDEN_SHARED after two writes");
  }

  // An update one shift cycle after the capture, while the write before may still be
  // outstanding. The bit shifted in makes OP a write, and ADDR and DATA come from the
  // captured outcome (ADDR 0 or 1, the ID register), so an update that is not ignored
  // fails with ERROR. An ignored one leaves the outcome of the first write.
  int ignored = 0;
  for (int round = 0; round < 8; ++round) {
    const uint32_t value = uint32_t(random());
    tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, value, TapState::kUpdateDr);
    for (bool tms : {true, false, false}) tap.clock(tms);
    tap.clock(true, true);
    tap.to_idle();
    const uint32_t status = tap.wait().status;
    test.check(status == kTapOk || status == kTapError,
               std::string("update right after a capture: ") + tap_status_name(status));
    if (status == kTapOk) ++ignored;
    test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), value, "GOLDEN_SHARED after a short scan");
    test.check_eq(read_ok(test, harness, WKL_REG_ID), WKL_ID_VALUE, "ID after a short scan");
    for (int idle = 0; idle < round; ++idle) tap.clock(false);
  }
  test.note(std::to_string(ignored) + " of 8 short-scan updates were ignored while the write was outstanding");

  // Locking during a session started by APB, and a refused TAP start
  Config config = small_config(test.seed(), 80, 32);
  predict_passing(test, config, setup);
  program(test, harness, config);
  start_session(test, harness);
  outcome = tap.write(WKL_REG_PATTERNS, 3);
  test.check_eq(outcome.status, uint32_t(kTapError), "locked PATTERNS write during a session");
  test.check_eq(tap.read_ok(WKL_REG_PATTERNS), config.patterns - 1, "PATTERNS after a locked write");
  outcome = tap.write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
  test.check_eq(outcome.status, uint32_t(kTapError), "CTRL.START through the TAP while busy");
  tap.write_ok(WKL_REG_IRQ_ENABLE, WKL_IRQ_ENABLE_DONE_MASK);
  test.check(tap.read_ok(WKL_REG_STATUS) & WKL_STATUS_BUSY_MASK, "session over before the TAP accesses ended");
  wait_idle(test, harness, 200000);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN");
  test.check_eq(status_result(tap.read_ok(WKL_REG_STATUS)), uint32_t(WKL_RESULT_PASS), "STATUS.RESULT");
  test.check(harness.ports().irq, "interrupt after a DONE enabled through the TAP");
  check_accelerator(test, harness);
}

// A session configured, started, polled and read out through the TAP alone, one that
// passes and one with a fault in one cluster
WKL_HYBRID_TEST(tap_session) {
  env::ChainSetup setup = env::uniform_setup(24);
  Harness harness(test, setup);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();

  for (int round = 0; round < 2; ++round) {
    const std::string what = round == 0 ? "passing session" : "session with a fault";
    Config config = small_config(test.seed() + round, 70, 24);
    Session expected = predict_passing(test, config, setup);
    if (round == 1) {
      env::Fault fault;
      fault.active = true;
      fault.cluster = 5;
      fault.chain = 17;
      fault.cell = 9;
      fault.value = 1;
      harness.add_fault(fault);
      expected = predict(config, harness.setup());
      model::Model::judge(expected, config);
      test.check(expected.result == model::kResultFail, what + ": the model predicts no failure");
    }
    program_tap(tap, config);
    tap.write_ok(WKL_REG_CTRL, WKL_CTRL_START_MASK);

    // Phases seen through the STATUS TDR and through REG_ACCESS reads of STATUS
    uint32_t phases_tdr = 0;
    uint32_t phases_reg = 0;
    for (int poll = 0;; ++poll) {
      test.check(poll < 2000, what + ": still busy after 2000 polls");
      const uint32_t status = tap.status_tdr();
      phases_tdr |= 1u << tap_status_phase(status);
      const uint32_t reg = tap.read_ok(WKL_REG_STATUS);
      phases_reg |= 1u << status_phase(reg);
      test.check_eq(tap_status_phase(status) == 0, (status & kTapStatusBusy) == 0,
                    what + ": STATUS TDR BUSY against PHASE");
      if (!(status & kTapStatusBusy) && !(reg & WKL_STATUS_BUSY_MASK) && poll > 0) break;
    }
    test.check((phases_tdr & (1u << WKL_PHASE_SHIFT)) && (phases_reg & (1u << WKL_PHASE_SHIFT)),
               what + ": SHIFT never seen while polling, phases " + hex(phases_tdr) + " and " + hex(phases_reg));

    const uint32_t status = tap.status_tdr();
    test.check_eq(tap_status_result(status), uint32_t(expected.result), what + ": STATUS TDR RESULT");
    test.check_eq((status & kTapStatusErrorMask) >> kTapStatusErrorShift, expected.errors,
                  what + ": STATUS TDR ERROR");
    check_session_tap(test, tap, expected);
    test.check_eq(tap.read_ok(WKL_REG_COUNT_RUN), uint32_t(round + 1), what + ": COUNT_RUN");
    test.check_eq(tap.read_ok(WKL_REG_COUNT_FAIL), uint32_t(round), what + ": COUNT_FAIL");
    tap.write_ok(WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
    tap.write_ok(WKL_REG_FENCE, 0xFFFF);
    harness.clear_faults();
  }
  check_accelerator(test, harness);
}

// OpenOCD drives the TAP over remote_bitbang: it checks the IDCODE in its chain scan,
// reads it again after trst, and writes and reads a register
WKL_HYBRID_TEST(tap_openocd) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_tms();
  const uint32_t data = uint32_t(test.seed() * 0x9E3779B1u) | 1;
  const uint32_t addr = WKL_REG_GOLDEN_SHARED;

  BitbangServer server(test, tap);
  char check[64];
  std::snprintf(check, sizeof check, "wkl_check 0x%03x 0x%08x", addr, data);
  const std::vector<std::string> args{"-f", "dv/tests/cases/wkl_tap.cfg",
                                      "-c", "remote_bitbang port " + std::to_string(server.port()),
                                      "-c", "init",
                                      "-c", check,
                                      "-c", "shutdown"};
  const OpenOcdRun run = server.run_openocd(args, 50);
  test.note("openocd ran " + std::to_string(run.tck_cycles) + " TCK cycles, " + std::to_string(run.reads) +
            " reads, " + std::to_string(run.trst_pulses) + " trst pulses");
  if (run.exit_status != 0)
    test.fail("openocd exited with status " + std::to_string(run.exit_status) + ":\n" + run.output);

  // OpenOCD prints the scans as hex without a prefix
  std::map<std::string, uint64_t> values;
  const std::regex line_pattern("WKL ([A-Z_]+) ([0-9a-fA-F]+)");
  for (std::sregex_iterator it(run.output.begin(), run.output.end(), line_pattern), end; it != end; ++it)
    values[(*it)[1].str()] = std::stoull((*it)[2].str(), nullptr, 16);
  for (const char* key : {"IDCODE", "WRITE", "READ"})
    if (!values.count(key)) test.fail(std::string("no WKL ") + key + " line in the openocd output:\n" + run.output);
  test.check(run.output.find("tap/device found: 0x1574b001") != std::string::npos,
             "openocd's chain scan did not find IDCODE 0x1574b001:\n" + run.output);
  test.check(run.trst_pulses >= 1, "openocd never pulsed trst");

  test.check_eq(values["IDCODE"], uint64_t(kTapIdcodeDefault), "IDCODE through openocd");
  test.check_eq(values["WRITE"], uint64_t(kTapOk) << 32, "REG_ACCESS outcome of the write through openocd");
  test.check_eq(values["READ"], (uint64_t(kTapOk) << 32) | data, "REG_ACCESS outcome of the read through openocd");
  test.check_eq(read_ok(test, harness, addr), data, "GOLDEN_SHARED by APB after the openocd write");
  test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, "PARITY_STATUS after the openocd write");
}
