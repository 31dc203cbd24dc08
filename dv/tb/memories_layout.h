// Collars of the harness's memories (dv/tb/wkl_tb_memories.sv) in the memory BIST model's
// terms
#pragma once

#include <vector>

#include "wkl_model_mbist.h"

namespace wkl::tests {

inline model::mbist::Layout harness_layout() {
  model::mbist::Layout layout;
  auto place = [](model::mbist::CollarParams& params, int depth, int width, bool single_port, int words_per_row,
                  int spares) {
    params.present = true;
    params.depth = depth;
    params.width = width;
    params.single_port = single_port;
    params.words_per_row = words_per_row;
    params.spares = spares;
  };
  place(layout.cluster[0], 32, 16, false, 2, 2);
  place(layout.cluster[1], 12, 16, false, 1, 0);
  place(layout.cluster[2], 24, 32, false, 4, 4);
  place(layout.shared[0], 64, 64, true, 4, 2);
  place(layout.shared[3], 48, 64, true, 8, 3);
  return layout;
}

inline std::vector<int> collar_positions(const model::mbist::Layout& layout, int partition) {
  std::vector<int> positions;
  for (int position = 0; position < model::mbist::kPositions; ++position)
    if (layout.at(partition, position).present) positions.push_back(position);
  return positions;
}

}  // namespace wkl::tests
