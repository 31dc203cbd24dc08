// Scan chains and session settings of the reference PE cluster
//
// The chain lengths follow the stitching in wkl_ref_cluster.sv and its PEs, and the
// netlist flow checks them against the synthesized netlist. Chain k of the cluster is
// chain k of the cluster class at the LBIST ports.
#pragma once

#include <array>
#include <cstdint>

namespace wkl::ref {

constexpr int kChains = 60;
constexpr int kPes = 6;
constexpr int kPeChains = 9;

// Chains 0 to 53 are nine per PE, 54 to 59 are the cluster level
constexpr std::array<int, kChains> kChainLength = {
    32, 35, 18, 32, 32, 33, 47, 32, 33,  // PE 0
    32, 35, 18, 32, 32, 33, 47, 32, 33,  // PE 1
    32, 35, 18, 32, 32, 33, 47, 32, 33,  // PE 2
    32, 35, 18, 32, 32, 33, 47, 32, 33,  // PE 3
    32, 35, 18, 32, 32, 33, 47, 32, 33,  // PE 4
    32, 35, 18, 32, 32, 33, 47, 32, 33,  // PE 5
    8,  16, 24, 10, 8,  32,              // cluster level
};

// Session of the coverage and attribution runs
constexpr int kPatterns = 4096;
constexpr int kShiftLength = 256;
constexpr int kSettle = 8;
constexpr int kReseedInterval = 0;
constexpr std::array<uint64_t, 8> kSeeds = {
    0x3C6EF372FE94F82Bull, 0xA54FF53A5F1D36F1ull, 0x510E527FADE682D1ull,
    0x9B05688C2B3E6C1Full, 0x1F83D9ABFB41BD6Bull, 0x5BE0CD19137E2179ull,
    0xCBBB9D5DC1059ED8ull, 0x629A292A367CD507ull,
};

// The cluster has no X cell while MACRO_BOUND holds the macro outputs, so nothing is
// masked
constexpr uint64_t kStaticMaskCluster = 0;

}  // namespace wkl::ref
