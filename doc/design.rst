Wakatipu-LBIST design
=====================

This document describes how the units of the core (``wkl_lbist``) divide the work and
what each one promises the others. What is seen at the block's ports and registers is
specified in "Wakatipu-LBIST interface specification". Every unit runs on ``clk_core``
and the synchronized core reset ``rst_n``. The unit ports are declared in the core top,
and the shared types are in ``wkl_pkg``.

Block diagram
-------------

::

                 APB4                      pll_lock, abort pin
                   |                              |
               wkl_apb --- wkl_regs --------- wkl_seq ------ wkl_report --> irq, alarms, fence
                              |  cfg           |   |   \
                              |                |   |    wkl_quiesce --> quiesce req/ack, wrappers,
                              |                |   |                    isolation, resets, macro wblock
                              |             wkl_occ --> partition clocks, scan enable,
                              |                |        macro hold, PE clock force
                              |                | advance, sample
                  wkl_prpg -> wkl_phase_shifter --> lbist_chain_scan_in (1,024)
                                               |
   chain_lbist_scan_out --> wkl_compactor x17 --> wkl_misr x17 --> signatures, snapshots
                                 ^    |
                          wkl_xctl    +--> wkl_cmp (16 cluster words) --> fail FIFO, first fail, vote

Shift period timing
-------------------

The clock controller owns the timing of every shift period and capture window. Let a
shift pulse reach the partitions on core edge P.

* ``occ_prpg_advance`` is high for one cycle per shift cycle, in the cycle that ends on
  edge P - 3. In that cycle the phase shifter's hold bits take the phase shifter output
  of the current PRPG state (when the toggle enable allows), and at its end the PRPG
  advances.
* In the next cycle the replicated output registers take the hold bits, so
  ``lbist_chain_scan_in`` changes on edge P - 2.
* ``occ_sample`` is valid for one cycle, the one that ends on edge P - 1, with the shift
  cycle number and a flag for the last shift cycle.

The partition-facing outputs (gated clock enables, scan enable, macro hold and PE clock
force) leave the clock controller through the same two register stages, so the
controller works in its own time base and the timeline at the ports is the one in the
interface specification.

Response pipeline
-----------------

The sequencer forms the response tag from ``occ_sample`` and its pass counter in the
same cycle T (combinationally from registers). Every unit on the response path keeps a
fixed latency from T.

=======  ===============================================================================
cycle    what happens
=======  ===============================================================================
T        ``seq_resp_tag`` valid, compactors register scan-out and the tag at the end of T
T + 2    ``xctl_*_mask`` valid for the tag of cycle T, held until the next tag
T + 3    ``compactor_word`` and ``compactor_tag`` valid for one cycle, the MISRs and the
         comparator take them
T + 4    ``misr_tag`` valid for one cycle, the signature includes the word
=======  ===============================================================================

The comparator registers the per-position counts at T + 4 and the majority, ties and
mismatches at T + 5, and pushes entry k of a word at T + 5 + k (k from 0 to 3). A first
fail is recorded at T + 5 and visible at T + 6. Its vote keeps its own copy of the 16
signatures and returns the result 34 cycles after the snapshot. ``cmp_seq_busy`` is high
while a vote runs and while a word still has entries to push, and falls in the cycle of
the last push, so that a snapshot can be handed over even in the shortest gap between
passes.

Tags are at least four cycles apart. The MISRs step only when the tag is valid and
``compare`` is set. The sequencer snapshots all 17 signatures in the cycle that the
shared partition's ``misr_tag`` shows ``interval_end``, and hands the 16 cluster
signatures to the comparator when ``cmp_seq_busy`` is low. Only the last interval of a
session can follow the previous one closely, so one pending snapshot is enough.

Sequencer and clock controller
------------------------------

``seq_occ.test_mode`` rises in SWITCH. The clock controller stops the functional clocks,
raises scan enable one cycle after the last functional pulse, and shows ``ready`` once
scan enable has settled. The sequencer loads the seed in SEED and then raises ``run``.
While ``run`` is high the controller runs a pass, then a capture window, then the next
pass, and pulses ``pass_start`` on the first stimulus advance of each pass and
``pass_end`` on its last. ``capture`` is high during a window. The sequencer counts
passes on ``pass_start`` and raises ``last_pass`` while pass N runs. After pass N the
controller drops scan enable, lets it settle with the clocks stopped and shows ``done``.

When ``test_mode`` falls (RESTORE, or an abort), the controller completes a committed
launch and capture pair, stops shift pulses, drops scan enable, waits S cycles without
a pulse and then runs every partition clock functionally, and shows ``functional``.

A reseed is loaded by ``seq_prpg_load`` in the cycle after the ``pass_end`` that
precedes the reseeded pass. A load and an advance never meet.

Quiesce unit
------------

The quiesce unit follows ``seq_phase``:

* QUIESCE raises the request while the acknowledge is low, and ``acked`` shows both
  high,
* HOLD captures the accelerator outputs into the wrapper cells and sets isolation and
  the macro write block, and ``held`` follows one cycle later,
* RESTORE asserts every partition reset and drops the macro write block on the edge
  after ``occ_functional`` is first seen, which is after scan enable has fallen and
  settled and one edge before the first functional pulse. It then counts 8 cycles,
  releases the shared partition, and releases cluster c 4 (c + 1) cycles later, after
  which ``restored`` is high. Asserting the resets on entry to RESTORE instead would let
  a scan-enable change still in the clock controller's output stages reach a partition
  held in reset.
* RELEASE makes the wrappers transparent and clears isolation, drops the request one
  cycle later, and shows ``released`` once the request and the acknowledge are both
  low.

An abort in QUIESCE or HOLD sends the sequencer straight to RELEASE.

Register access
---------------

``wkl_apb`` registers the request in the setup phase and presents it to the register
file with ``valid`` high in the access phase. The register file answers in the same
cycle, and the write takes effect at the end of it. A TAP request waits while an APB
request is served and sees ``ready`` when it is taken. The register read mux has the
whole access cycle from registered address bits.

The register file forwards an accepted ``CTRL.START`` as ``regs_seq_start`` in that
access cycle and refuses a start when ``seq_regs_status.start_allowed`` is low or the
same write sets ``ABORT``. The scheduler's start is qualified in the reporting unit in
the same way (allowed, and no APB or TAP start or abort in that cycle), and the register
file locks configuration writes in that cycle too.
