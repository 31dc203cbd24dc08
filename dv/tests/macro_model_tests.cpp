// Behavioural macro faults on their own, without the design
#include <cstdint>

#include "macro_store.h"
#include "test_registry.h"

namespace {

using wkl::macro::Edge;
using wkl::macro::Fault;
using wkl::macro::FaultKind;
using wkl::macro::Macro;

}  // namespace

WKL_TEST(macro_model_faults) {
  // Stuck-at 1 on bit 3 of word 5
  {
    Macro macro(16, 16, false, test.seed());
    Fault fault;
    fault.kind = FaultKind::kStuckAt;
    fault.address = 5;
    fault.bit = 3;
    fault.value = 1;
    macro.add_fault(fault);
    macro.write(5, 0);
    test.check_eq(macro.read(5), 0x8u, "stuck-at 1 read of 0");
    macro.write(5, 0xFFFF);
    test.check_eq(macro.read(5), 0xFFFFu, "stuck-at 1 read of all ones");
    macro.write(4, 0);
    test.check_eq(macro.read(4), 0u, "neighbour of a stuck cell");
  }

  // Bit 0 of word 2 can't rise
  {
    Macro macro(16, 8, false, test.seed());
    Fault fault;
    fault.kind = FaultKind::kTransition;
    fault.address = 2;
    fault.bit = 0;
    fault.value = 1;
    macro.poke(2, 0);
    macro.add_fault(fault);
    macro.write(2, 0xFF);
    test.check_eq(macro.read(2), 0xFEu, "rising transition fault");
    macro.poke(2, 0xFF);
    macro.write(2, 0x00);
    test.check_eq(macro.read(2), 0x00u, "falling transition on a rise fault");
  }

  // A rise of word 1 bit 2 flips word 9 bit 7, and a fall of word 3 bit 0 forces word 9
  // bit 6 to 1
  {
    Macro macro(16, 8, false, test.seed());
    Fault flip;
    flip.kind = FaultKind::kCoupling;
    flip.aggressor_address = 1;
    flip.aggressor_bit = 2;
    flip.aggressor_edge = Edge::kRise;
    flip.address = 9;
    flip.bit = 7;
    macro.add_fault(flip);
    Fault force;
    force.kind = FaultKind::kCoupling;
    force.aggressor_address = 3;
    force.aggressor_bit = 0;
    force.aggressor_edge = Edge::kFall;
    force.flip = false;
    force.address = 9;
    force.bit = 6;
    force.value = 1;
    macro.add_fault(force);
    macro.write(1, 0);
    macro.write(3, 1);
    macro.write(9, 0);
    macro.write(1, 0x04);
    test.check_eq(macro.read(9), 0x80u, "victim after an aggressor rise");
    macro.write(1, 0x04);
    test.check_eq(macro.read(9), 0x80u, "victim after an aggressor write without a transition");
    macro.write(1, 0);
    test.check_eq(macro.read(9), 0x80u, "victim after an aggressor fall");
    macro.write(3, 0);
    test.check_eq(macro.read(9), 0xC0u, "victim after the forcing aggressor fell");
  }

  // Address 6 reaches word 2, and address 7 reaches no word
  {
    Macro macro(8, 16, true, test.seed());
    Fault alias;
    alias.kind = FaultKind::kDecoderAlias;
    alias.address = 6;
    alias.alias_address = 2;
    macro.add_fault(alias);
    Fault none;
    none.kind = FaultKind::kDecoderNone;
    none.address = 7;
    macro.add_fault(none);
    const uint64_t word6 = macro.peek(6);
    macro.write(2, 0x1111);
    macro.write(6, 0x2222);
    test.check_eq(macro.read(2), 0x2222u, "word 2 after a write to its alias");
    test.check_eq(macro.peek(6), word6, "word 6 behind an aliased address");
    const uint64_t word7 = macro.peek(7);
    macro.write(7, ~word7 & 0xFFFF);
    test.check_eq(macro.peek(7), word7, "word 7 after a write that reached no word");
    test.check_eq(macro.read(7), 0u, "read of an address that reaches no word");
  }

  // The second read of address 4 has bit 1 flipped, once
  {
    Macro macro(8, 16, false, test.seed());
    Fault transient;
    transient.kind = FaultKind::kTransient;
    transient.address = 4;
    transient.mask = 0x2;
    transient.skip = 1;
    macro.add_fault(transient);
    macro.write(4, 0x100);
    test.check_eq(macro.read(3), macro.peek(3), "read of another address");
    test.check_eq(macro.read(4), 0x100u, "first read of the transient address");
    test.check_eq(macro.read(4), 0x102u, "second read of the transient address");
    test.check_eq(macro.read(4), 0x100u, "third read of the transient address");
    test.check_eq(macro.peek(4), 0x100u, "stored word after the transient");
    test.check_eq(macro.pending_transients(), 0, "transients left");
  }

  // Power-up contents differ between seeds and stay inside the width
  {
    Macro first(32, 12, false, 1);
    Macro second(32, 12, false, 2);
    int differ = 0;
    for (int address = 0; address < 32; ++address) {
      test.check(first.peek(address) < 0x1000, "power-up word wider than the macro");
      if (first.peek(address) != second.peek(address)) ++differ;
    }
    test.check(differ > 16, "power-up contents hardly depend on the seed");
  }
}
