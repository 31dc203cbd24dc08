// Encoded test cubes reach their cells through the decompressor

#include <fstream>
#include <sstream>

#include "comp_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// One specified cell of a cube: class (cluster or shared), chain, cell and value
struct CubeCell {
  bool shared = false;
  int chain = 0;
  int cell = 0;
  bool value = false;
};

// Cubes encoded by the project's cube encoder, in dv/tests/cases
struct CubeFile {
  int shift_length = 0;
  int chain_length = 0;
  int init_cycles = 0;
  int patterns = 0;
  std::vector<std::vector<uint16_t>> words;
  std::vector<std::vector<CubeCell>> cells;
};

CubeFile read_cube_file(TestContext& test, const std::string& path) {
  std::ifstream file(path);
  test.check(file.good(), "cannot read " + path);
  CubeFile cube;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    const std::string where = path + " line " + std::to_string(number);
    bool ok = true;
    if (key == "shift_length") {
      ok = bool(fields >> cube.shift_length);
    } else if (key == "chain_length") {
      ok = bool(fields >> cube.chain_length);
    } else if (key == "init_cycles") {
      ok = bool(fields >> cube.init_cycles);
    } else if (key == "patterns") {
      ok = bool(fields >> cube.patterns);
    } else if (key == "pattern") {
      int index = -1;
      ok = bool(fields >> index) && index == int(cube.words.size());
      cube.words.emplace_back();
      cube.cells.emplace_back();
    } else if (key == "word") {
      std::string text;
      ok = bool(fields >> text) && !cube.words.empty() && text.size() == 4 &&
           text.find_first_not_of("0123456789abcdefABCDEF") == std::string::npos;
      if (ok) cube.words.back().push_back(uint16_t(std::stoul(text, nullptr, 16)));
    } else if (key == "cell") {
      std::string kind;
      CubeCell cell;
      int value = -1;
      ok = bool(fields >> kind >> cell.chain >> cell.cell >> value) && !cube.cells.empty() &&
           (kind == "cluster" || kind == "shared") && (value == 0 || value == 1);
      cell.shared = kind == "shared";
      cell.value = value == 1;
      ok = ok && cell.chain >= 0 && cell.chain < (cell.shared ? env::kSharedChains : env::kClusterChains) &&
           cell.cell >= 0 && cell.cell < cube.chain_length;
      if (ok) cube.cells.back().push_back(cell);
    } else {
      ok = false;
    }
    std::string rest;
    test.check(ok && !(fields >> rest), "unparsed " + where + ": " + line);
  }
  test.check(cube.shift_length >= 1 && cube.shift_length <= 256 && cube.chain_length >= 1 &&
                 cube.chain_length <= cube.shift_length && cube.init_cycles >= 4 && cube.init_cycles <= 15,
             path + ": header out of range");
  test.check(cube.patterns >= 1 && int(cube.words.size()) == cube.patterns, path + ": pattern count");
  for (int pattern = 0; pattern < cube.patterns; ++pattern) {
    test.check_eq(cube.words[pattern].size(), size_t(cube.init_cycles + cube.shift_length),
                  path + ": words of pattern " + std::to_string(pattern));
    test.check(!cube.cells[pattern].empty(), path + ": no cells in pattern " + std::to_string(pattern));
  }
  return cube;
}

}  // namespace

// The encoded cubes of dv/tests/cases, driven through the channels. After each load
// every specified cell holds its value in every cluster or in the shared partition,
// and the model loads the same values.
WKL_HYBRID_TEST(comp_cube_cases) {
  const char* files[] = {"dv/tests/cases/comp_cube_l16.txt", "dv/tests/cases/comp_cube_l32_chain24_init6.txt",
                         "dv/tests/cases/comp_cube_l256.txt"};
  int index = 0;
  for (const char* path : files) {
    const CubeFile cube = read_cube_file(test, path);
    env::ChainSetup setup = env::uniform_setup(cube.chain_length, 61 + uint64_t(index));
    Harness harness(test, setup);
    harness.reset();
    CompConfig config = comp_config(test.seed() + index, uint32_t(cube.patterns), uint32_t(cube.shift_length), 1,
                                    uint32_t(cube.init_cycles));
    config.chan_cluster_enable = 0x0001;
    std::vector<uint16_t> words = random_words(config, test.seed() + 70 + index);
    const auto periods = model::comp_schedule(config);
    for (size_t position = 0; position < periods.size(); ++position) {
      const model::Period& period = periods[position];
      if (period.pass >= cube.patterns) continue;
      if (period.kind == model::PeriodKind::kInit) words[position + 1] = cube.words[period.pass][period.index];
      if (period.kind == model::PeriodKind::kShift)
        words[position + 1] = cube.words[period.pass][cube.init_cycles + period.index];
    }

    const CompSession predicted = model::CompModel(config, setup).run(words, true);
    for (int pattern = 0; pattern < cube.patterns; ++pattern)
      for (const CubeCell& cell : cube.cells[pattern])
        test.check(predicted.loaded[pattern][cell.shared ? env::kSharedPartition : 0].value[cell.chain][cell.cell] ==
                       cell.value,
                   std::string(path) + ": the model does not load a specified cell of pattern " +
                       std::to_string(pattern));

    int checked = 0;
    uint64_t cells = 0;
    std::string mismatch;
    CompRunOptions options;
    options.on_sync = [&](Harness& h, const TesterBfm& bfm) {
      std::vector<uint64_t> loaded_edges;
      for (int pattern = 0; pattern < cube.patterns; ++pattern)
        loaded_edges.push_back(bfm.launch_edge(pattern) - 1 - uint64_t(config.settle()));
      h.add_callback([&, loaded_edges](Harness& inner) {
        for (int pattern = 0; pattern < cube.patterns; ++pattern) {
          if (inner.cycle() != loaded_edges[pattern]) continue;
          for (const CubeCell& cell : cube.cells[pattern]) {
            for (int partition = 0; partition < env::kPartitions; ++partition) {
              if (cell.shared != (partition == env::kSharedPartition)) continue;
              ++cells;
              if (inner.chains(partition).value[cell.chain][cell.cell] != cell.value && mismatch.empty())
                mismatch = "pattern " + std::to_string(pattern) + " partition " + std::to_string(partition) +
                           " chain " + std::to_string(cell.chain) + " cell " + std::to_string(cell.cell);
            }
          }
          ++checked;
        }
      });
    };
    run_comp_session(test, harness, config, words, path, options);
    test.check_eq(checked, cube.patterns, std::string(path) + ": loads checked");
    test.check(mismatch.empty(), std::string(path) + ": specified cell not loaded, " + mismatch);
    check_accelerator(test, harness);
    test.note(std::string(path) + ": " + std::to_string(cells) + " cell copies checked");
    ++index;
  }
}
