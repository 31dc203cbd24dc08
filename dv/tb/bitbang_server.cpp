// OpenOCD remote_bitbang server on loopback TCP
#include "bitbang_server.h"

#include <arpa/inet.h>
#include <netinet/in.h>
#include <poll.h>
#include <signal.h>
#include <sys/socket.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <chrono>
#include <cstdlib>
#include <cstring>

namespace wkl {

std::string find_on_path(const std::string& name) {
  const char* path = std::getenv("PATH");
  if (path == nullptr) return "";
  std::string list = path;
  size_t begin = 0;
  while (begin <= list.size()) {
    size_t end = list.find(':', begin);
    if (end == std::string::npos) end = list.size();
    const std::string folder = end > begin ? list.substr(begin, end - begin) : ".";
    const std::string candidate = folder + "/" + name;
    struct stat info {};
    if (stat(candidate.c_str(), &info) == 0 && S_ISREG(info.st_mode) && access(candidate.c_str(), X_OK) == 0)
      return candidate;
    begin = end + 1;
  }
  return "";
}

BitbangServer::BitbangServer(const TestContext& test, TapBfm& tap) : test_(test), tap_(tap) {
  listen_fd_ = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd_ < 0) test_.fail(std::string("remote_bitbang: socket: ") + std::strerror(errno));
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = 0;
  if (bind(listen_fd_, reinterpret_cast<sockaddr*>(&address), sizeof address) != 0 || listen(listen_fd_, 1) != 0)
    test_.fail(std::string("remote_bitbang: bind or listen: ") + std::strerror(errno));
  socklen_t length = sizeof address;
  getsockname(listen_fd_, reinterpret_cast<sockaddr*>(&address), &length);
  port_ = ntohs(address.sin_port);
}

BitbangServer::~BitbangServer() {
  if (listen_fd_ >= 0) close(listen_fd_);
}

void BitbangServer::write_pins(bool tck, bool tms, bool tdi, OpenOcdRun& run) {
  if (!tck) {
    // A falling edge, or new values within the low phase
    if (tck_ || !tap_.low_phase_driven())
      tap_.low_phase(tms, tdi);
    else
      tap_.redrive(tms, tdi);
  } else if (!tck_) {
    if (tap_.low_phase_driven())
      tap_.redrive(tms, tdi);
    else
      tap_.low_phase(tms, tdi);
    tap_.rise();
    ++run.tck_cycles;
  }
  tck_ = tck;
}

std::string BitbangServer::serve(const char* data, size_t size, OpenOcdRun& run, bool& quit) {
  std::string responses;
  for (size_t index = 0; index < size && !quit; ++index) {
    const char command = data[index];
    ++run.commands;
    if (command >= '0' && command <= '7') {
      const int bits = command - '0';
      write_pins(bits & 4, bits & 2, bits & 1, run);
    } else if (command == 'R') {
      // OpenOCD reads in the low phase, where tdo holds the bit for the next edge
      const bool tdo = tap_.low_phase_driven() ? tap_.tdo_now() : tap_.last_tdo();
      responses.push_back(tdo ? '1' : '0');
      ++run.reads;
    } else if (command >= 'r' && command <= 'u') {
      // Reset: trst and srst, active high. The system reset is not wired.
      const bool trst = (command - 'r') & 2;
      if (trst && !trst_) ++run.trst_pulses;
      if (trst != trst_) tap_.set_trst_n(!trst);
      trst_ = trst;
    } else if (command == 'B' || command == 'b' || command == '\n' || command == '\r') {
      // Blink and line ends carry nothing for the TAP
    } else if (command == 'Q') {
      quit = true;
    } else {
      test_.fail(std::string("remote_bitbang: unexpected command '") + command + "'");
    }
  }
  return responses;
}

OpenOcdRun BitbangServer::run_openocd(const std::vector<std::string>& args, int timeout_seconds) {
  OpenOcdRun run;
  const std::string program = find_on_path("openocd");
  if (program.empty()) test_.fail("openocd is not on PATH");

  int output_pipe[2];
  if (pipe(output_pipe) != 0) test_.fail(std::string("remote_bitbang: pipe: ") + std::strerror(errno));
  std::fflush(stdout);
  const pid_t child = fork();
  if (child < 0) test_.fail(std::string("remote_bitbang: fork: ") + std::strerror(errno));
  if (child == 0) {
    dup2(output_pipe[1], 1);
    dup2(output_pipe[1], 2);
    close(output_pipe[0]);
    close(output_pipe[1]);
    close(listen_fd_);
    std::vector<std::string> words{program};
    words.insert(words.end(), args.begin(), args.end());
    std::vector<char*> argv;
    for (auto& word : words) argv.push_back(word.data());
    argv.push_back(nullptr);
    execv(program.c_str(), argv.data());
    std::_Exit(127);
  }
  close(output_pipe[1]);

  const auto deadline = std::chrono::steady_clock::now() + std::chrono::seconds(timeout_seconds);
  int connection = -1;
  bool connection_done = false;
  bool output_done = false;
  bool exited = false;
  int status = 0;
  std::string failure;
  char buffer[4096];

  while (!(exited && output_done)) {
    if (std::chrono::steady_clock::now() > deadline) {
      failure = "openocd did not finish within " + std::to_string(timeout_seconds) + " s";
      break;
    }
    pollfd fds[2];
    int count = 0;
    fds[count++] = {output_pipe[0], POLLIN, 0};
    if (!connection_done) fds[count++] = {connection >= 0 ? connection : listen_fd_, POLLIN, 0};
    if (output_done) fds[0].fd = -1;
    poll(fds, count, 50);

    if (!output_done && (fds[0].revents & (POLLIN | POLLHUP))) {
      const ssize_t got = read(output_pipe[0], buffer, sizeof buffer);
      if (got > 0)
        run.output.append(buffer, size_t(got));
      else
        output_done = true;
    }
    if (count > 1 && (fds[1].revents & (POLLIN | POLLHUP | POLLERR))) {
      if (connection < 0) {
        connection = accept(listen_fd_, nullptr, nullptr);
        if (connection < 0) {
          failure = std::string("accept: ") + std::strerror(errno);
          break;
        }
      } else {
        const ssize_t got = recv(connection, buffer, sizeof buffer, 0);
        bool quit = got <= 0;
        if (got > 0) {
          const std::string responses = serve(buffer, size_t(got), run, quit);
          if (!responses.empty() && send(connection, responses.data(), responses.size(), MSG_NOSIGNAL) < 0)
            quit = true;
        }
        if (quit) {
          close(connection);
          connection = -1;
          connection_done = true;
        }
      }
    }
    if (!exited && waitpid(child, &status, WNOHANG) == child) exited = true;
  }

  if (!exited) {
    kill(child, SIGKILL);
    waitpid(child, &status, 0);
  }
  if (connection >= 0) close(connection);
  close(output_pipe[0]);
  if (!failure.empty()) test_.fail("remote_bitbang: " + failure + ", openocd said:\n" + run.output);
  if (WIFEXITED(status)) run.exit_status = WEXITSTATUS(status);
  if (run.exit_status == 127 && run.commands == 0) test_.fail("openocd could not be started from " + program);
  return run;
}

}  // namespace wkl
