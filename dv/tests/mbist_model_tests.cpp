// The memory BIST model against the worked figures of the interface specification

#include "test_registry.h"
#include "wkl_model_mbist.h"

using namespace wkl;
namespace mbist = wkl::model::mbist;

WKL_TEST(mbist_model_reference) {
  // Backgrounds: W = 4 and R = 2 put address 5 in row 2 on columns 1, 3, 5 and 7
  test.check_eq(mbist::background_word(mbist::kCheckerboard, 5, 4, 2, false), 0xFu, "checkerboard at address 5");
  test.check_eq(mbist::background_word(mbist::kCheckerboard, 6, 4, 2, false), 0xFu, "checkerboard at address 6");
  test.check_eq(mbist::background_word(mbist::kCheckerboard, 4, 4, 2, false), 0x0u, "checkerboard at address 4");
  test.check_eq(mbist::background_word(mbist::kColumnStripe, 3, 4, 1, false), 0xAu, "column stripe at R = 1");
  test.check_eq(mbist::background_word(mbist::kRowStripe, 5, 8, 2, true), 0xFFu, "inverted row stripe in row 2");
  test.check_eq(mbist::background_word(mbist::kSolid, 9, 64, 1, true), ~0ull, "inverted solid at 64 bits");

  // March C- reset values and 40,960 cycles over 4,096 words
  const std::array<uint32_t, mbist::kElements> march = mbist::march_c_minus();
  const uint32_t expected[] = {0x101, 0xC02, 0x602, 0xC0A, 0x60A, 0x1, 0x1, 0x1};
  for (int element = 0; element < mbist::kElements; ++element)
    test.check_eq(march[element], expected[element], "MARCH_ELEM" + std::to_string(element));
  mbist::Config config;
  test.check_eq(mbist::class_stream(config, 4096).size(), size_t(40960), "March C- stream over 4,096 words");

  // Stream length with pauses and backgrounds: N = B (D sum n_e + P_L pauses)
  config.backgrounds = 0x5;
  config.pause_length = 7;
  config.march[1] |= 0x10;
  config.march[3] |= 0x10;
  test.check_eq(mbist::class_stream(config, 10).size(), size_t(2 * (10 * 10 + 7 * 2)), "stream with pauses");

  // Saturated fields: OPS 0 reads as 1 and 7 as 6, MARCH_LENGTH 0 as 1 and 15 as 8
  test.check_eq(mbist::Element::from_reg(0).ops, 1, "OPS 0");
  test.check_eq(mbist::Element::from_reg(7).ops, 6, "OPS 7");
  config.march_length = 0;
  test.check_eq(config.elements(), 1, "MARCH_LENGTH 0");
  config.march_length = 15;
  test.check_eq(config.elements(), 8, "MARCH_LENGTH 15");

  // A segment of width 32, depth 256 and two spares has 54 bits
  mbist::CollarParams params;
  params.present = true;
  test.check_eq(params.segment_bits(), 54, "segment bits");

  // One stuck cell: pass 1 fails and allocates, pass 2 confirms, the spare is committed
  mbist::Layout layout;
  layout.cluster[0] = params;
  layout.cluster[0].depth = 16;
  mbist::Model model(layout);
  std::map<int, macro::Macro> macros;
  for (int partition = 0; partition < mbist::kClusters; ++partition)
    macros.emplace(macro::macro_id(partition, 0), macro::Macro(16, 32, false, 1 + uint64_t(partition)));
  macro::Fault fault;
  fault.address = 5;
  fault.bit = 3;
  fault.value = 1;
  macros.at(macro::macro_id(7, 0)).add_fault(fault);
  model.load_macros(macros);
  mbist::Config small;
  small.depth_cluster = 16;
  small.depth_shared = 16;
  mbist::Session session = model.run(small);
  test.check_eq(session.result, int(mbist::kResultRepaired), "result with one stuck cell");
  test.check(session.pass2, "no second pass");
  test.check_eq(session.fail_map[7], 1u, "fail map of cluster 7");
  test.check_eq(session.repairs, 1u, "repairs");
  test.check(model.collar(7, 0).committed[0].valid && model.collar(7, 0).committed[0].addr == 5, "committed spare");
  // r0 of element 1 at address 5 is the first failing read
  test.check_eq(session.fifo.front().reg(), 0x80000000u | 5u | 1u << 15 | 7u << 26, "first FIFO entry");

  // Offsets of the schedule at K = 2: X_2 = N + 2K + 8 + N with a second pass
  test.check_eq(session.last_operation_offset(2), 2 * session.stream + 12, "last operation");
  test.check_eq(session.commit_offset(2), 2 * session.stream + 12 + 21, "COMMIT");
  test.check_eq(session.release_offset(2), 2 * session.stream + 12 + 21 + 20, "RELEASE");
}
