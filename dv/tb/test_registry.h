// Test registration and failure reporting for the top-level tests
#pragma once

#include <cstdint>
#include <functional>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

namespace wkl {

// Thrown by a failed check, the cycle watchdog or a harness error
class TestFailure : public std::runtime_error {
 public:
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

class TestContext {
 public:
  TestContext(std::string name, uint64_t seed, std::vector<std::string> args)
      : name_(std::move(name)), seed_(seed), args_(std::move(args)) {}

  const std::string& name() const { return name_; }
  uint64_t seed() const { return seed_; }
  // Plusargs and options given to the binary, passed on to Verilator
  const std::vector<std::string>& args() const { return args_; }
  bool has_arg(const std::string& arg) const;

  [[noreturn]] void fail(const std::string& reason) const { throw TestFailure(reason); }
  void check(bool condition, const std::string& reason) const {
    if (!condition) fail(reason);
  }
  template <typename A, typename B>
  void check_eq(const A& seen, const B& expected, const std::string& what) const {
    if (!(seen == expected)) {
      std::ostringstream text;
      text << what << ": expected 0x" << std::hex << static_cast<uint64_t>(expected) << ", seen 0x"
           << static_cast<uint64_t>(seen);
      fail(text.str());
    }
  }

  // Informational line in the test's log
  void note(const std::string& text) const;

 private:
  std::string name_;
  uint64_t seed_;
  std::vector<std::string> args_;
};

using TestFunction = std::function<void(TestContext&)>;

struct TestEntry {
  std::string name;
  TestFunction function;
};

std::vector<TestEntry>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestFunction function) {
    test_registry().push_back({name, std::move(function)});
  }
};

}  // namespace wkl

// Registers a test. The body sees the context as `test`.
#define WKL_TEST(name)                                                                 \
  static void wkl_test_##name(::wkl::TestContext& test);                               \
  static ::wkl::TestRegistrar wkl_test_registrar_##name(#name, wkl_test_##name);       \
  static void wkl_test_##name([[maybe_unused]] ::wkl::TestContext& test)

// Registers a test of the hybrid build. A file with these tests is built into the hybrid
// testbench only.
#define WKL_HYBRID_TEST(name) WKL_TEST(name)
