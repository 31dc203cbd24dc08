// Test runner: one test per process, up to two at a time
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <fstream>
#include <iostream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "test_registry.h"

namespace wkl {

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

bool TestContext::has_arg(const std::string& arg) const {
  return std::find(args_.begin(), args_.end(), arg) != args_.end();
}

void TestContext::note(const std::string& text) const { std::cout << "  " << name_ << ": " << text << std::endl; }

}  // namespace wkl

namespace {

struct Options {
  std::string test;
  uint64_t seed = 1;
  int jobs = 2;
  bool list = false;
  std::string known_issues = "dv/known_issues.txt";
  std::vector<std::string> passthrough;
};

const wkl::TestEntry* find_test(const std::string& name) {
  for (const auto& entry : wkl::test_registry())
    if (entry.name == name) return &entry;
  return nullptr;
}

// Runs one test in this process and prints its PASS or FAIL line
int run_one(const Options& options) {
  const wkl::TestEntry* entry = find_test(options.test);
  if (entry == nullptr) {
    std::cout << "FAIL " << options.test << " no such test" << std::endl;
    return 1;
  }
  wkl::TestContext context(entry->name, options.seed, options.passthrough);
  const auto start = std::chrono::steady_clock::now();
  try {
    entry->function(context);
  } catch (const std::exception& failure) {
    std::cout << "FAIL " << entry->name << " " << failure.what() << std::endl;
    return 1;
  } catch (...) {
    std::cout << "FAIL " << entry->name << " unknown exception" << std::endl;
    return 1;
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  char time_text[32];
  std::snprintf(time_text, sizeof time_text, "%.1f", seconds);
  std::cout << "PASS " << entry->name << " (" << time_text << " s)" << std::endl;
  return 0;
}

std::map<std::string, std::string> read_known_issues(const std::string& path) {
  std::map<std::string, std::string> known;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string name;
    if (!(fields >> name) || name[0] == '#') continue;
    std::string reason;
    std::getline(fields, reason);
    known[name] = reason;
  }
  return known;
}

// Runs every registered test in child processes. Each child's output goes to a log file
// that is printed when the child ends, so that parallel output does not interleave.
int run_all(const Options& options, const char* self) {
  const auto known = read_known_issues(options.known_issues);
  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  struct Running {
    std::string name;
    std::string log;
  };
  std::map<pid_t, Running> running;
  const auto& registry = wkl::test_registry();
  size_t next = 0;
  char log_template[] = "/tmp/wkl_tb_XXXXXX";
  const std::string log_dir = mkdtemp(log_template);

  auto finish = [&](pid_t pid, int status) {
    const Running job = running[pid];
    running.erase(pid);
    std::ifstream log(job.log);
    std::string line;
    std::string fail_line;
    bool pass_line = false;
    std::vector<std::string> lines;
    while (std::getline(log, line)) {
      lines.push_back(line);
      if (line.rfind("PASS " + job.name, 0) == 0) pass_line = true;
      if (line.rfind("FAIL ", 0) == 0 && fail_line.empty()) fail_line = line;
    }
    std::remove(job.log.c_str());
    const bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0 && pass_line && fail_line.empty();
    for (const auto& text : lines)
      if (text.rfind("PASS ", 0) != 0 && text.rfind("FAIL ", 0) != 0) std::cout << "     | " << text << "\n";
    if (ok) {
      std::string pass_text = "PASS " + job.name;
      for (const auto& text : lines)
        if (text.rfind("PASS " + job.name, 0) == 0) pass_text = text;
      std::cout << pass_text << std::endl;
      ++passed;
      if (known.count(job.name)) std::cout << "     " << job.name << " passes and can leave the known-issues list\n";
      return;
    }
    std::string reason;
    if (!fail_line.empty())
      reason = fail_line.substr(std::min(fail_line.size(), 5 + job.name.size() + 1));
    else if (WIFSIGNALED(status))
      reason = "crashed with signal " + std::to_string(WTERMSIG(status));
    else
      reason = "ended without a result, exit status " + std::to_string(WEXITSTATUS(status));
    if (known.count(job.name)) {
      std::cout << "KNOWN-FAIL " << job.name << " " << reason << " (known issue:" << known.at(job.name) << ")"
                << std::endl;
      ++known_failed;
    } else {
      std::cout << "FAIL " << job.name << " " << reason << std::endl;
      ++failed;
    }
  };

  while (next < registry.size() || !running.empty()) {
    while (next < registry.size() && static_cast<int>(running.size()) < options.jobs) {
      const std::string name = registry[next++].name;
      const std::string log = log_dir + "/" + name + ".log";
      std::fflush(stdout);
      std::cout.flush();
      const pid_t pid = fork();
      if (pid == 0) {
        if (!std::freopen(log.c_str(), "w", stdout)) std::_Exit(3);
        dup2(fileno(stdout), 2);
        std::vector<std::string> args{self, "+test=" + name, "+seed=" + std::to_string(options.seed)};
        for (const auto& arg : options.passthrough) args.push_back(arg);
        std::vector<char*> argv;
        for (auto& arg : args) argv.push_back(arg.data());
        argv.push_back(nullptr);
        execv("/proc/self/exe", argv.data());
        std::_Exit(3);
      }
      running[pid] = {name, log};
    }
    int status = 0;
    const pid_t pid = waitpid(-1, &status, 0);
    if (pid > 0 && running.count(pid)) finish(pid, status);
  }
  rmdir(log_dir.c_str());

  if (known_failed > 0) std::cout << known_failed << " known issues failed and are not counted" << std::endl;
  std::cout << passed << " passed, " << failed << " failed" << std::endl;
  return failed == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg == "--list")
      options.list = true;
    else if (arg.rfind("+test=", 0) == 0)
      options.test = arg.substr(6);
    else if (arg.rfind("+seed=", 0) == 0)
      options.seed = std::stoull(arg.substr(6));
    else if (arg.rfind("+jobs=", 0) == 0)
      options.jobs = std::max(1, std::min(2, std::stoi(arg.substr(6))));
    else if (arg.rfind("+known=", 0) == 0)
      options.known_issues = arg.substr(7);
    else
      options.passthrough.push_back(arg);
  }

  if (options.list) {
    for (const auto& entry : wkl::test_registry()) std::cout << entry.name << "\n";
    return 0;
  }
  if (!options.test.empty()) return run_one(options);
  return run_all(options, argv[0]);
}
