// Writes the cluster-class stimulus of every pattern of a session for the fault grader
//
// The reference model runs the session with the settings of wkl_ref_chains.h, and the
// observer keeps the stimulus of passes 0 to N-1. Pattern p is the stimulus of pass p,
// which the capture after that pass turns into the response unloaded in pass p+1.
//
// File layout, all little-endian: the magic "WKLREFP1", then patterns, shift length and
// chains as uint32, then for every pattern and chain the 256-bit stream of stimulus bits
// (bit k is shift cycle k) as four uint64, then the cluster-class mask of every chain in
// the same form.

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "env.h"
#include "wkl_model.h"
#include "wkl_ref_chains.h"

namespace {

void usage() {
  std::fprintf(stderr, "usage: wkl_ref_patterns --out FILE [--patterns N] [--reseed R]\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  std::string out_path;
  int patterns = wkl::ref::kPatterns;
  int reseed = wkl::ref::kReseedInterval;
  for (int index = 1; index < argc; ++index) {
    std::string option = argv[index];
    if (index + 1 >= argc) usage();
    if (option == "--out") {
      out_path = argv[++index];
    } else if (option == "--patterns") {
      patterns = std::atoi(argv[++index]);
    } else if (option == "--reseed") {
      reseed = std::atoi(argv[++index]);
    } else {
      usage();
    }
  }
  if (out_path.empty() || patterns < 1 || patterns > 65536 || reseed < 0 || reseed > 255) usage();

  wkl::model::Config config;
  config.patterns = uint32_t(patterns);
  config.shift_length = wkl::ref::kShiftLength;
  config.settle = wkl::ref::kSettle;
  config.reseed_interval = uint32_t(reseed);
  config.seeds = wkl::ref::kSeeds;
  config.static_mask_cluster = wkl::ref::kStaticMaskCluster;

  // The model only needs the cluster-class lengths, the shared chains are full length
  wkl::env::ChainSetup setup = wkl::env::uniform_setup(wkl::ref::kShiftLength);
  for (int chain = 0; chain < wkl::ref::kChains; ++chain) {
    setup.cluster_length[chain] = wkl::ref::kChainLength[chain];
  }

  std::vector<uint64_t> streams(size_t(patterns) * wkl::ref::kChains * 4);
  int passes_seen = 0;
  wkl::model::Model model(config, setup);
  model.run([&](const wkl::model::PassView& view) {
    ++passes_seen;
    if (view.pass >= patterns) return;
    for (int chain = 0; chain < wkl::ref::kChains; ++chain) {
      const auto& stream = (*view.cluster_stimulus)[chain];
      std::memcpy(&streams[(size_t(view.pass) * wkl::ref::kChains + chain) * 4], stream.word,
                  sizeof(stream.word));
    }
  });
  if (passes_seen != patterns + 1) {
    std::fprintf(stderr, "FAIL wkl_ref_patterns: the model ran %d passes, expected %d\n",
                 passes_seen, patterns + 1);
    return 1;
  }

  std::FILE* file = std::fopen(out_path.c_str(), "wb");
  if (!file) {
    std::fprintf(stderr, "FAIL wkl_ref_patterns: cannot write %s\n", out_path.c_str());
    return 1;
  }
  const uint32_t header[3] = {uint32_t(patterns), uint32_t(wkl::ref::kShiftLength),
                              uint32_t(wkl::ref::kChains)};
  bool ok = std::fwrite("WKLREFP1", 1, 8, file) == 8;
  ok = ok && std::fwrite(header, sizeof(header), 1, file) == 1;
  ok = ok && std::fwrite(streams.data(), sizeof(uint64_t), streams.size(), file) == streams.size();
  for (int chain = 0; chain < wkl::ref::kChains; ++chain) {
    ok = ok && std::fwrite(model.mask(0)[chain].word, sizeof(uint64_t), 4, file) == 4;
  }
  ok = (std::fclose(file) == 0) && ok;
  if (!ok) {
    std::fprintf(stderr, "FAIL wkl_ref_patterns: short write to %s\n", out_path.c_str());
    return 1;
  }
  std::printf("wrote %d patterns of %d chains to %s\n", patterns, wkl::ref::kChains,
              out_path.c_str());
  return 0;
}
