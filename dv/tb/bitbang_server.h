// OpenOCD remote_bitbang server on loopback TCP, driving the TAP master's pins
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tap_bfm.h"
#include "test_registry.h"

namespace wkl {

struct OpenOcdRun {
  int exit_status = -1;
  std::string output;
  uint64_t commands = 0;
  uint64_t reads = 0;
  uint64_t tck_cycles = 0;
  uint64_t trst_pulses = 0;
};

// Each rising tck edge that OpenOCD writes becomes exactly one tck cycle of the
// simulation, so the TAP sees OpenOCD's sequence whatever the harness's tck rate.
class BitbangServer {
 public:
  BitbangServer(const TestContext& test, TapBfm& tap);
  ~BitbangServer();
  BitbangServer(const BitbangServer&) = delete;
  BitbangServer& operator=(const BitbangServer&) = delete;

  // Port picked by the kernel on 127.0.0.1
  int port() const { return port_; }

  // Starts openocd with the given arguments, serves its one connection and returns
  // when openocd has exited. A missing openocd, a time-out or a protocol error fails
  // the test.
  OpenOcdRun run_openocd(const std::vector<std::string>& args, int timeout_seconds);

 private:
  // Handles the received bytes and returns the read responses to send back
  std::string serve(const char* data, size_t size, OpenOcdRun& run, bool& quit);
  void write_pins(bool tck, bool tms, bool tdi, OpenOcdRun& run);

  const TestContext& test_;
  TapBfm& tap_;
  int listen_fd_ = -1;
  int port_ = 0;
  bool tck_ = false;
  bool trst_ = false;
};

// Full path of an executable on PATH, empty when there is none
std::string find_on_path(const std::string& name);

}  // namespace wkl
