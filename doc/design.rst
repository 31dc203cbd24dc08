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
                                      |
                                      +--> wkl_tester_io (hybrid) --> lbist_tester_chan

Stored-pattern sessions add one unit, ``wkl_fetch``, in both builds. It holds the AXI4
read master with its drain stage on the bus reset, the prefetch buffer behind
``wkl_regfile_1r1w``, and the header, record and CRC checks, and it feeds channel words
to ``wkl_decomp`` in place of the tester pins. ``wkl_decomp`` is therefore built in both
builds. ``wkl_seq`` gains the session type and the HEADER and FILL phases, ``wkl_occ``
skips a period that finds no word, ``wkl_xctl`` applies the mask stream in
stored-pattern sessions, and ``wkl_regs`` and ``wkl_report`` gain the image registers,
the image error class and the scheduler's stored-pattern slots.

Shift period timing
-------------------

The clock controller owns the timing of every shift period and capture window. Let a
shift pulse reach the partitions on core edge P.

* ``occ_shifter_hold`` is high for one cycle per shift cycle, in the cycle that ends on
  edge P - 3. In that cycle the phase shifter's hold bits take the phase shifter output
  of the current PRPG state (when the toggle enable allows). In an LBIST session
  ``occ_prpg_advance`` is the same signal, so the PRPG advances at the end of that
  cycle. A compressed session advances the PRPG elsewhere in the period (section
  "Compressed sessions").
* In the next cycle the replicated output registers take the hold bits, so
  ``lbist_chain_scan_in`` changes on edge P - 2.
* ``occ_sample`` is valid for one cycle, the one that ends on edge P - 1, with the shift
  cycle number and a flag for the last shift cycle.

The partition-facing outputs (gated clock enables, scan enable, macro hold and PE clock
force) leave the clock controller through the same two register stages, so the
controller works in its own time base and the timeline at the ports is the one in the
interface specification. Both stages are built once per partition, so that the last one
can be placed beside the partition's clock gate. The scan-enable and PE clock-force
copies all hold the same value, and synthesis would merge each stage into one flop that
drives every partition across the die, so they carry ``keep`` like the stimulus
registers. ``make synth`` follows every one of their port bits back to its two flops
and fails when a copy has been merged.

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
signatures and returns the result 34 cycles after the snapshot. ``cmp_seq_vote_busy`` is
high while a vote runs. ``cmp_seq_busy`` is also high while a word still has entries to
push, and falls in the cycle of the last push, after which the first fails are final.

Tags are at least four cycles apart. The MISRs step only when the tag is valid and
``compare`` is set. The sequencer snapshots all 17 signatures in the cycle that the
shared partition's ``misr_tag`` shows ``interval_end``, and hands the 16 cluster
signatures to the comparator when ``cmp_seq_vote_busy`` is low. The push pipeline can stay
busy through a whole session when four or more clusters fail in every shift cycle, so the
hand-off never waits for it. A pending snapshot therefore waits at most for the vote of
the interval before it, which took its own snapshot at least one pass earlier, so one
pending snapshot is enough.

X-control compares the tag's shift cycle with the 16 window entries and, in a
compressed session, with the mask-stream entries on ``decomp_xctl_stream`` in cycle T,
and registers the hits together with each stream entry's class and chain. The decode
onto the chains runs in T + 1 from those registers, so a frame that replaces the entries
right after the last tag of a pass cannot reach that tag's masks. Outside compressed and
stored-pattern sessions ``decomp_xctl_stream`` has no valid entry (the X-control checker
asserts it), and X-control ignores the stream in every other session type.

In a compressed session the sequencer sets ``observe`` and clears ``compare`` in every
tag of passes 1 to N. The MISRs and the comparator read only ``compare``, so they never
step, push, record a first fail or vote, and the sequencer takes no snapshot. The
tester channels (``wkl_tester_io``, hybrid build only) read ``observe`` and
``COMP_CFG.COMPRESSED`` and run their own pipeline from the compactor words. Let the
tag's shift pulse fall on edge P, so T ends on P - 1.

=============  =========================================================================
cycle ending   what happens in ``wkl_tester_io``
=============  =========================================================================
P + 2          each group of four clusters XORs the words of its enabled clusters
P + 3          the four group words and the shared word are joined
P + 4          retiming stage towards the pins
P + 5          the pin register takes the word, and holds it for four cycles
P + 9          the pin register takes the next word or returns to 0
=============  =========================================================================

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
In CHECK the golden signature check in ``wkl_seq_check`` waits for the history to drain
and then compares one partition's MISR per cycle with its golden signature, in two
stages.

When ``test_mode`` falls (RESTORE, or an abort), the controller completes a committed
launch and capture pair, stops shift pulses, drops scan enable, waits S cycles without
a pulse and then runs every partition clock functionally, and shows ``functional``.

A reseed is loaded by ``seq_prpg_load`` in the cycle after the ``pass_end`` that
precedes the reseeded pass. A load and an advance never meet.

In a compressed session SEED still clears the response path but raises no
``seq_prpg_load``, and the sequencer goes on to SYNC with ``test_mode`` high and ``run``
low. The decompressor pulses ``decomp_synced`` in the cycle that ends on edge Z + 2, and
the sequencer enters SHIFT and raises ``run`` on that edge. The clock controller takes
``decomp_synced`` itself to place its grid, so it does not depend on when ``run``
rises. Passes are counted as in LBIST and ``last_pass`` keeps its meaning. The tag
carries ``observe`` from pass 1 on, and ``compare`` only in an LBIST session, so the
MISRs, the comparator and the snapshots stay idle. CHECK goes straight to its end
without waiting for a vote or running the golden check, and the failed-cluster mask of
the session event is 0.

RELEASE normally ends on ``released``. The sequencer also counts the cycles in which the
quiesce unit shows ``ack_stale`` there, and when the count reaches both
``QUIESCE_TIMEOUT`` and 16 (``ACK_RELEASE_CYCLES``) it ends the session as aborted with
a watchdog error. The two compares run side by side and are ANDed, which gives
T_R = max(``QUIESCE_TIMEOUT``, 16) without a mux in front of the 20-bit compare, and the
register still reads back as written. ``ack_stale`` is the acknowledge of the cycle
before, so with the request falling on edge R the count reaches T_R in the cycle after
edge R + T_R + 1 and the session leaves on edge R + T_R + 2. The same counter times
QUIESCE with the register value alone, and it restarts on entry to RELEASE.
``ack_stale`` also holds ``start_allowed`` low.

Compressed sessions
-------------------

In a compressed session the clock controller and the decompressor control
(``wkl_decomp``, hybrid build only) work on one grid of four core cycles that starts at
the tester's start word. Edges are counted from Z, the edge on which the channel input
register takes the start word in SYNC. The decompressor registers the match and shows
``decomp_synced`` in the cycle that ends on edge Z + 2. The clock controller leaves READY
on that edge with its period phase at 0, and the phase never restarts after that, so
phase 0 is always the cycle that ends on an edge Z + 4m - 1.

The clock controller does all frame timing. It stays in its shift state from the start
word to the end of pass N, and a segment register walks each frame through its
capture, mask, init and shift periods while ``shift_q`` counts the periods of the
segment. The capture segment has C = (S + 1) / 2 periods, rounded down, which equals
ceil((2S - 1) / 4). The window event counter runs the capture window exactly as in an
LBIST session from the last shift pulse on, and the rest of the C periods is idle. The
controller counts frames against ``PATTERNS``, so at the end of pass N - 1 it knows that
the next frame has no init periods and takes no shift words. A checker compares this
count with the sequencer's ``last_pass`` at every pass end.

Every period m runs the same pipeline. A cycle is named by the edge that ends it.

==============  ========================================================================
cycle ending    what happens in period m
==============  ========================================================================
Z + 4m - 1      phase 0, the controller decides the take, the frame start and, in a shift
                period, the hold strobe
Z + 4m          ``occ_decomp.take`` with the word kind and mask word index,
                ``occ_decomp.frame_start`` in the first period of a frame, and
                ``occ_shifter_hold`` in a shift period (P - 3). The channel input
                register takes word m on this edge.
Z + 4m + 1      ``lbist_tester_strobe``. The word register and the mask-stream entries
                take word m on this edge. ``decomp_prpg_clear`` follows a frame start, and
                the ring clears on this edge. The stimulus registers change (P - 2).
Z + 4m + 2      ``occ_sample`` valid in a shift period (P - 1)
Z + 4m + 3      ``decomp_occ.step`` and ``occ_prpg_advance`` for an init or shift word,
                with the word on ``decomp_prpg_inject``. The ring advances and the shift
                pulse P falls on this edge.
==============  ========================================================================

So the word of period m is in the ring from edge Z + 4m + 3, one edge before the hold
bits sample the ring for the next shift cycle. In an LBIST session the hold bits and the
ring step in the same cycle and the hold bits see the state before the advance, which is
why the phase shifter takes its strobe from ``occ_shifter_hold`` and not from the ring's
advance. In a compressed session the controller passes ``decomp_occ.step`` on as
``occ_prpg_advance``, so the ring never steps without a freshly taken word.

The ring is cleared on edge Z + 5 for pass 0, and on edge Z + 4m + 1 of the first
capture period m of every later frame. That edge falls after the previous pattern's last
shift word went in (Z + 4m - 1) and long before the frame's first init word. Pass N
takes no word, so its ring stays at 0 and its stimulus is 0.

The first mask word of a frame clears every mask-stream entry. Word 2e is held as the low
half, and word 2e + 1 completes entry e on the edge that takes it. An entry at or above
``MASK_ENTRIES`` shows invalid. The entries then hold until the next frame's first mask
word. When the session leaves SYNC, SHIFT and CAPTURE they hold for one more cycle and
clear on the second edge after the phase change.

The decompressor acts only in a compressed session in SYNC, SHIFT or CAPTURE. After an
abort the strobe of a take decided before it can still be high in the first cycle of
RESTORE, but no ring advance, ring clear or entry write follows. The extra cycle of the
entries is for the clock controller, which still gives the shift pulse decided in the
first cycle of RESTORE. With the abort taken on edge A_s that pulse falls on A_s + 3 and
its tag is in the cycle that ends on A_s + 2, where X-control matches it against the
entries. They clear on that same edge, so the tag is masked by its own frame's entries
like any other. ``decomp_synced`` is also gated by SYNC, so an abort in the cycle of
the match leaves it low.

================================  ========================================================
signal                            meaning
================================  ========================================================
``occ_decomp.take``               take the word of this period, high in the cycle ending
                                  on Z + 4m
``occ_decomp.kind``               with take, mask, init or shift word
``occ_decomp.mask_word``          with take of a mask word, its index 0 to 2E - 1
``occ_decomp.frame_start``        first period of a frame, clear the ring
``decomp_occ.step``               advance the ring with the word register injected, in
                                  the cycle ending on Z + 4m + 3
``occ_shifter_hold``              hold strobe of the phase shifter, P - 3
================================  ========================================================

Stored-pattern sessions in the core
-----------------------------------

A stored-pattern session is the LBIST session's response path driven by the compressed
session's stimulus path, with the fetch unit (section "Pattern fetch") in place of the
tester pins. The sequencer keeps the session type in ``stored_q`` from the start on, and
the core hands every unit but the register file and the fetch unit a session
configuration in which ``COMPRESSED`` is clear and N, L, I and E come from the accepted
header (``fetch_seq_frame``). The select is a flop, and the header fields are held from
the verdict to the next start, so the mux adds no path of its own. The fetch unit
compares the header with the registers themselves, so it gets ``regs_cfg``.

Sequencer
~~~~~~~~~

A stored-pattern start goes from IDLE to HEADER and raises ``seq_fetch_start`` in its
own cycle. HEADER goes to QUIESCE on an accepted header and straight back to IDLE on a
refused one or on any abort, and that return ends the session there: ``session_done``
covers both ends, so the result, the classes and ``IRQ_STATUS.DONE`` are posted as after
RELEASE. An abort that meets the verdict wins. The quiesce timer starts on the entry to
QUIESCE, which is the start for the other session types and the header's acceptance
here. SEED loads no seed, as in a compressed session, and goes on to FILL.

``run`` is raised in FILL already. The clock controller leaves READY when it also sees
the fetch unit's fill level, and shows ``occ_seq_frame_begin`` two edges later, on the
edge that begins the first period in the specification's numbering, and the sequencer
shows SHIFT from that edge. The passes then run and are counted as in LBIST, without
reseeding. The watchdog restarts on ``occ_seq_period_taken`` as well, so skipped periods
count against it and taken ones do not.

In CHECK, ``wkl_seq_check`` also waits for the trailer's verdict. With the CRC matched
and ``GOLDEN_ENABLE`` set it compares the MISRs with the trailer's goldens, and with a
mismatch it skips the compares, so only the cycle compares and votes can fail a cluster.
A mismatch alone fails the session without ``ERROR.SIGNATURE``.

The fetch unit's abort (error response, bad record, bus reset) joins the other abort
sources, and the unit raises it only when the sequencer will take it. ``ERROR.IMAGE``
goes out with the session end whenever ``fetch_seq_cause_set`` is high in the cycle of
the event. The flag covers ``IMAGE_STATUS.CAUSE`` and also an error that the unit judges
in the cycle after an abort stopped it, which it records only on the edge that ends the
cycle of the event (section "Pattern fetch"). ``seq_fetch_abort`` follows every accepted
abort of a stored-pattern session and the quiesce timeout, and ``seq_fetch_clear`` the
end of CHECK and the end of the session, so no beat or check changes anything after
either. The ends of HEADER and CHECK are named terms that the phase register, the
session end and the clear all read, so that synthesis takes the clear from them. Built
from the next-phase logic, which carries the scheduler's late start, the clear would
miss its budget. ``IMAGE_STATUS.HEADER_OK`` is the sequencer's own flop,
set on the HEADER to QUIESCE step, so that an abort that meets the verdict leaves it
clear.

Clock controller and decompressor control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock controller walks a stored-pattern frame with the compressed session's
segment register (mask, init, shift), but takes the LBIST path between passes: the
capture window runs in its window state, the phase restarts at the end of a pass, and the
next frame begins when the window ends. There is no capture segment and no grid.

At phase 0 of every mask, init and shift period of passes 0 to N - 1, and every mask
period of pass N, the controller raises ``occ_decomp_request``, and the decompressor
control passes it on as ``decomp_fetch_request`` and returns the fetch unit's
``available`` flag. With no word, the period is skipped: ``skip_now`` suppresses the
take and the advance decided at phase 0, and ``skip_q`` the pulse, the sample, the end
of the pass and the count of the segment in phases 1 to 3. A skipped period therefore
has the same four cycles as a taken one. The first shift period of a pass is also
skipped while ``fetch_seq_record_checked`` is low or ``fetch_seq_record_bad`` is high.
Such a held period asks for no word, so that it never takes one it would not use, and
pulses ``occ_fetch_skip`` instead, which the fetch unit counts in ``SKIP_PERIODS``.

The decompressor control takes the fetch unit's word on the edge that ends phase 0 into
``fetched_q``, and its word register and mask-stream entries take that register instead
of the channel input register at the strobe, two edges later. From there the pipeline is
the compressed session's, so the ring, the phase shifter and the mask stream see the
words exactly as they would see the tester's. The strobe pin stays low, and the tester
output channels stay 0 because the session configuration has ``COMPRESSED`` clear.
The decompressor counts FILL as active, since the first period's take reaches it while
the sequencer still shows FILL. After an abort it keeps the entries one more cycle, as in
a compressed session (section "Compressed sessions"), and ``seq_xctl_stored`` holds until
the next start, so the tag of the last shift pulse is masked by the image's entries.

X-control applies the mask-stream entries in stored-pattern sessions too
(``seq_xctl_stored``), on top of the static masks and the windows. The phase shifter
runs with low toggle off, as in a compressed session, and the quiesce unit holds the
wrappers through FILL.

Registers and reporting
~~~~~~~~~~~~~~~~~~~~~~~

``wkl_regs_image`` holds ``IMAGE_BASE_LO``, ``IMAGE_BASE_HI``, ``IMAGE_SIZE`` and
``IMAGE_CFG`` under the configuration lock and reads the fetch unit's cause, bad address,
skip count, drain and bus-reset levels. The stored-pattern start permission is a flop in
``wkl_regs_config``, ``regs_seq_stored_ok``, formed like ``regs_seq_config_ok`` from the
values the words take at the coming edge: parity, the compare rule without the
compressed exemption, an ``IMAGE_SIZE`` of at least 128 and ``ISO_OFF`` clear. The
sequencer ANDs it with its phase, the pins, the stale acknowledge, the chain and the
fetch unit's drain and bus-reset levels, which come from its synchronizers (section
"Reset crossings"). A ``CTRL`` write with more
than one start bit fails.

``ERROR.IMAGE`` and ``IRQ_ENABLE.IMAGE`` sit in the reporting unit beside the memory
class, and drive ``lbist_soc_alarm[5]``. The scheduler's slot types come from two counts,
one per ``EVERY`` register, and a due flag for the stored-pattern session, all functions
of flops, so the type of an attempt is known at its start. A slot is used by an accepted
start and by a stored-pattern attempt that only the stored-pattern rules refuse (the
LBIST permission holds and the stored one does not), and a write to either register
restarts both counts and clears the due flag.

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

Isolation follows the wrapper hold's enable. It is set with the wrappers at HOLD entry
unless the session is compressed with ``ISO_OFF``, and cleared with them, so the locked
configuration decides it once per session. Isolation and the macro write block leave the
unit from a flop per partition (``g_partition_copy``), so that the last flop of each
level can sit beside its partition and no level crosses the die from one flop. The 17
copies of each hold the same value, and synthesis would merge them, so they carry
``keep`` like the stimulus registers and the clock controller's output stages. Each
copy takes the same next value and enable as the unit's own write-block flop
(``wblock_q``), which the next-value logic reads, so the copies change on the same edges
as a single flop would and nothing changes at the ports. ``wblock_q`` carries ``keep``
too. Without it synthesis merged it into one partition's copy, whose flop then also
drove the next-value logic, and the check below counted 16 of 17. ``make synth`` follows every
bit of ``lbist_part_iso`` and ``lbist_part_macro_wblock`` to the flop that drives it and
fails unless each partition has two flops that drive no other partition's bit (the
line ``Quiesce output copies: 17 of 17 intact``). The quiesce checker asserts that the
copies of each level always agree. ``ack_stale`` is the acknowledge high
while the request is low, registered. The request is low whenever the wrappers are
transparent, so a session that leaves RELEASE on ``ack_stale`` has already released the
wrappers, isolation and request.

Register access
---------------

``wkl_apb`` registers the request in the setup phase and presents it to the register
file with ``valid`` high in the first cycle of the access phase, the wait cycle. The
register file answers in the same cycle, and the write takes effect at the end of it. A
TAP request waits while an APB request is served and sees ``ready`` when it is taken.
The register read mux has the whole wait cycle from registered address bits.

``valid`` is itself a flop, loaded from the setup phase, because APB always follows a
setup phase with its access phase. The choice between the APB and the TAP request and
the read mux therefore start from flops. The read data and error of the wait cycle go
into response flops, and ``apb_pready`` is a flop loaded from ``valid``, so the
transfer completes in the next cycle and the three APB outputs leave flops. We pay the
wait state because the path from a TAP request through the read mux to ``apb_prdata``
missed setup at the slow corner in ``make pnr-regs`` while the pins were timed against
an ideal clock. The response flops are cleared after the completing cycle, so the pins
need no gate with ``apb_psel``.

Two flops hold the slave's state, ``apb_serve_q`` for the wait cycle and
``apb_pready_q`` for the completing cycle. A request is captured whenever ``apb_psel``
is high while both are clear. That is either a setup phase or an access phase that
waited through a core reset and was never captured, so every transfer is served exactly
once, whichever of its phases the reset released. The bound checker asserts that
``valid`` falls only in a wait cycle, that the transfer completes in the cycle after it,
that ``apb_pready`` follows only a served request, and that the completing cycle shows
the answer of the wait cycle.

The register file forwards an accepted ``CTRL.START`` as ``regs_seq_start`` in that
wait cycle and refuses a start when ``seq_regs_status.start_allowed`` is low or the
same write sets ``ABORT``. The scheduler's start is qualified in the reporting unit in
the same way (allowed, and no APB or TAP start or abort in that cycle), and the register
file locks configuration writes in that cycle too.

The start permission must leave flops, because the refusal it feeds reaches
``apb_pslverr`` in the same cycle through the sequencer. The parity check over the 18
protected words and the compare rule (three clusters, golden check or compressed) are
therefore formed in ``wkl_regs_config``, the register file's unit that holds the locked
configuration words, from the values that the words take at the coming edge and kept in
one flop, ``regs_seq_config_ok``. In simulation it always equals the same
check on the stored words, and the bound checker asserts this. Only an upset that changes
a stored word without a write reaches it a cycle late. For a protected word or its
parity bit the parity abort level, which stays combinational, stops a session started in
that cycle. The compare-rule settings carry no parity, so an upset of one of them is not
detected at all, and a start in the cycle after it still sees the old rule. The sequencer
ANDs the flop with its phase, the synchronized pins and the stale-acknowledge flag.

The lock of configuration writes in the cycle of a scheduler start comes from the
reporting unit's ``report_regs_sched_allowed``, the scheduler's attempt qualified by the
start permission alone. The scheduler start itself also yields to an APB or TAP start
or abort of the same cycle, which the register file decodes late in the cycle. A cycle
in which that happens serves a ``CTRL`` write, which the lock does not touch, so the
lock can leave the decode out and ``apb_pslverr`` does not wait for it.

The TAP request (``tap_regs_req``, held valid until ``ready``) goes through the same
decode, lock and response as an APB request. Only the fail-entry and history registers
depend on the master served. Each master has a holding register with the PATTERN of the
entry its LO read saw, a valid flag, and a stale flag that any pop or the SEED cycle
sets. The history RAM in ``wkl_seq_history`` has one read port, and ``regs_seq_hist_master``
goes along with each read so that the data lands in that master's register
(``hist_data`` or ``hist_data_tap``). In the in-system build there is one master, and
these copies reduce to the single-master behaviour.

The register file compares ``PARITY_STATUS`` with its value one cycle earlier and pulses
``regs_report_parity_rise`` when a bit rises. The reporting unit ORs it into
``ERROR.PARITY`` beside the session result. ``regs_cdc_status`` is a register of the
STATUS TDR's core fields, so the crossing samples a flop and not the read mux. The
reporting unit posts the error classes one edge after ``BUSY`` falls, so ``BUSY``,
``PHASE`` and ``RESULT`` pass one more flop than ``START_ALLOWED`` and the classes on
their way into it. A snapshot that shows ``BUSY`` low then always holds the classes of
the session that has just ended.

MBIST sessions in the core
--------------------------

An MBIST session uses the same sequencer, quiesce unit, reporting and register file as
an LBIST session, and the memory BIST controller ``wkl_mbist`` does the work between
HOLD and RELEASE. The clock controller is never asked for test mode, so the partition
clocks stay functional, scan enable stays low and the phase shifter output, which only
moves on a shift advance, keeps the value that the last LBIST session left.

Starting
~~~~~~~~

``CTRL.MBIST_START`` is forwarded as ``regs_seq_start`` with ``regs_seq_mbist`` set, so
the scheduler's yield to an APB or TAP start in the same cycle covers both types. A
write with ``START`` and ``MBIST_START`` fails. The start permission of an MBIST session
skips the compare rule, so the register file keeps a second flop beside
``regs_seq_config_ok``, ``regs_seq_parity_ok``, with the parity check alone, formed from
the values that the protected words take at the coming edge in the same way. The
sequencer forms both permissions from the phase, the synchronized pins, the
stale-acknowledge flag and the controller's ``chain_busy``, shows the LBIST one in
``STATUS.START_ALLOWED``, and gives the MBIST one to the register file and the reporting
unit for the refusal and the scheduler.

The reporting unit picks the type of its next attempt from ``MBIST_SCHED.EVERY``. A
count ``sched_left_q`` holds the accepted scheduler starts still to go before the next
MBIST session. It loads EVERY on a write and reloads it when an MBIST start is taken, so
start k is an MBIST session when k is a multiple of EVERY, and a skipped attempt leaves
it alone. ``report_seq_sched_mbist`` is a function of flops only, and the attempt is
qualified by the permission of its own type.

Phases
~~~~~~

HOLD goes to MARCH instead of SWITCH, and the sequencer stays in MARCH until the
controller pulses ``done``, then goes to RELEASE. ``seq_mbist.start`` is the HOLD to
MARCH transition itself, so START leaves the controller's output registers on the edge
that enters MARCH. ``STATUS.PHASE`` shows COLLECT and COMMIT from the controller's
``collecting`` and ``committing`` flags (COMMIT also in the ``done`` cycle), so the phase
changes on the edge that the first query or the commit leaves, with no cycle of lag in
the sequencer. Only MARCH (code 11) is ever held in the phase register, and COLLECT and
COMMIT (12 and 13) are names of ``phase_e`` that the status shows.

The other units see the phase register itself on ``seq_phase``, so they see MARCH from
edge M until RELEASE begins, and only ``seq_regs_status.phase`` shows COLLECT and COMMIT.
The register file takes that status phase for ``STATUS.PHASE``, the STATUS TDR and the
fail FIFO clear in SEED. The quiesce unit and the decompressor control take
``seq_phase``. Neither of them needs the three phases apart, because the quiesce unit
treats every MBIST phase after HOLD as held and the decompressor acts only in SYNC,
SHIFT and CAPTURE. We keep the controller's flags off the port because they arrive late
in the cycle and the port crosses into other layout units. A checker that has to tell
COLLECT from COMMIT follows the status phase. The sequencer's checker asserts that the
two phases are equal except where the status shows COLLECT or COMMIT and the port
MARCH, and that the port enters MARCH only on the edge that ends a cycle with
``seq_mbist.start``.

The watchdog restarts on the controller's ``progress`` and does not fire once
``committing`` or ``done`` is high. An abort accepted in MARCH or COLLECT raises
``seq_mbist.discard`` once, in the cycle that the sequencer takes it, and the controller
drains and ends with ``done``. In COMMIT an abort is not taken at all. An abort that
meets the commit on its way out is ignored by the controller, which then reports a
completed result, and the sequencer drops the abort classes it had recorded for it.
Before MARCH an abort takes the LBIST path to RELEASE and the controller never runs.

The outcome comes with ``done`` (result, fence and memory class) and is held until the
session ends. ``STATUS.RESULT`` is pass for pass and repaired, fail for fail and aborted
for an aborted session or a release timeout. A failed MBIST session sets no
``ERROR.SIGNATURE``. The fence is the controller's, also after an abort or a release
timeout. ``MBIST_STATUS.RESULT`` is posted with the session end of MBIST sessions only,
and ``STATUS.MBIST`` is the type of the last session started.

Quiesce, PE clock force and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quiesce unit takes the session type (``seq_quiesce_mbist``) and treats the MBIST
phases after HOLD as held. An MBIST session sets no isolation. The macro write block is
set at HOLD entry as in an LBIST session, and since no restore counting runs, it stays
until the wrappers are released. The PE clock force of an MBIST session is one flop in
the quiesce unit with the wrappers' enable, so it is set on the same edge as the
wrappers and dropped on the same edge. The clock controller ORs it behind its output
stages into ``lbist_clu_pe_clk_force``. The OR never glitches, because the quiesce flop
is low in every LBIST session and the clock controller's force is low in every MBIST
session.

RELEASE after the commit is entered with ``done``, and the sequencer passes the same
cycle to the quiesce unit as ``seq_quiesce_release``. The wrappers, the PE clock force,
the macro write block and the request then all drop on the edge that RELEASE begins,
as the specification asks, where an LBIST session releases the wrappers one edge after
RELEASE begins and the request one edge later. An abort in QUIESCE or HOLD of an MBIST
session takes the LBIST path.

Registers and reporting
~~~~~~~~~~~~~~~~~~~~~~~

The MBIST registers from 0x400 to 0x4A8 sit in ``wkl_regs_mbist`` inside the register
file. It decodes its own range, keeps the locked configuration (``mbist_cfg_t``) and
``CHAIN_SELECT``, and turns accesses into ``regs_mbist`` requests: ``fifo_pop`` on a
``MEM_FAIL_ENTRY`` read while the FIFO is not empty, ``chain_capture`` or
``chain_update`` on a ``CHAIN_CTRL`` write, and ``chain_shift`` with the written word on
a ``CHAIN_DATA`` write. A chain write is refused while ``chain_busy`` is high and under
the same lock as a configuration write, so a scheduler start and a chain write in one
cycle start the session and fail the write. ``MBIST_SCHED`` and the three counters live
in the reporting unit and are read through it. The memory FIFO entry is one word, so it
needs no per-master copy.

``ERROR.MEMORY`` and ``IRQ_ENABLE.MEMORY`` sit in the reporting unit beside the four
LBIST classes, and ``lbist_soc_alarm[4]`` is the memory class. The repair and transient
counters add the counts that the controller posts with ``mbist_report_count.valid``.
The TAP's STATUS register carries ``ERROR.MEMORY`` and ``STATUS.CHAIN_BUSY`` through the
same snapshot handshake as the other core fields, registered in the register file, and
places them in bits 14 and 15.

TAP and its crossing
--------------------

``wkl_tap`` is a plain IEEE 1149.1 controller on ``tck``. All data registers share one
46-bit shift register, which takes TDI at the top bit of the selected register and
shifts out of bit 0. The Update-DR of a REG_ACCESS read or write copies operation,
address and data into an update register and raises ``tap_cdc_access.valid`` for the
next TCK cycle. The update register has no reset on purpose. A TRST that lands in that
cycle clears ``valid`` and may leave the crossing unsure whether it took the access,
but the fields it copies are the same either way.

``wkl_tap_cdc`` keeps two groups of TCK flops with different resets, and most of its
rules follow from that split:

=============  ===============================  =================================================
group          reset                            contents
=============  ===============================  =================================================
request side   core reset, through a            request, address, data, write, its copy of the
               ``wkl_reset_sync`` on ``tck``    synchronized acknowledge, its hold counter, the
                                                orphan flags, the snapshot toggle
result side    ``trst_n``                       status, read data, wait flag, its own copy of the
                                                acknowledge, the core-alive flag, its hold
                                                counter, the falling-edge copy of the request
                                                side
=============  ===============================  =================================================

The request side follows the TAP's access fields while no request is up, so the edge
that raises the request never changes them, and they stay still until the acknowledge
has been seen. A TAP reset cannot touch them. A core reset clears them at once, so the
request drops with the core.

The result side decides the status from synchronizer outputs only. It sees the
acknowledge through its own ``wkl_sync``, and the core reset through a ``wkl_sync`` of
the TCK reset synchronizer's output (``sync_core_up``). The wait flag marks an access
that was issued and has no outcome yet. The status changes as follows, first match wins:

=======================================  ==========================================
event on a TCK edge                      status
=======================================  ==========================================
wait flag set and the core is in reset   CORE_RESET (the kill)
acknowledge seen, wait flag set          OK or ERROR, with the read data
acknowledge seen, no wait flag           DISCARDED (an orphan of a TAP reset)
first edge of a TAP reset                NONE, and the wait flag clears
core reset seen while the hold runs      CORE_RESET in place of OK or ERROR
access while the core is in reset        CORE_RESET, nothing is issued
=======================================  ==========================================

An acknowledge counts only while the core is up and the falling-edge copy of the request
side is busy. An acknowledge cut short by a core reset can still come out of the
result-side synchronizer after the request side has been cleared, and it must neither
turn a CORE_RESET into DISCARDED nor complete a later access with the old response.

Each group holds the access for two more rising edges after it has seen the acknowledge
fall (``request_hold_q`` and ``result_hold_q``). A core reset clears the request side
and the acknowledge at once, but ``sync_core_up`` needs two edges to show it, so an
acknowledge can complete the access as OK just before the core reset is seen. The
result-side hold keeps the access PENDING until then, and a core reset seen while it
runs turns OK or ERROR into CORE_RESET. Both holds are two edges long, and the TAP sees
the request side through its falling-edge copy, so the end of PENDING is always set by
the request side, half a TCK period after the result-side hold has run out. That matters
for a TAP reset late in the handshake: the request side checks the TAP reset
flag against its own acknowledge and hold on the rising edge, and against a falling-edge
copy of them on the falling edge, and raises an orphan flag whenever the TAP could have
read PENDING as the reset began. The result side turns an orphan flag into DISCARDED in
``discarded_q``, and the TAP reads PENDING until the flag has been taken and cleared, so
that a later TAP reset never finds an old flag behind an outcome already shown.

The TAP reads PENDING, and a new Update-DR is ignored, while the falling-edge copy of
the request side is busy, the wait flag is set or the result-side hold runs.

The core side accepts a request once its synchronized copy is high, it has seen the
request low since reset (``armed_q``) and the last acknowledge has fallen. It copies
address and data into core flops and presents ``cdc_regs_req`` until ``ready``, so the
register file's read mux starts from core registers. The response flops have no reset.
They stay valid through a core reset for an acknowledge that is still crossing, and
the next request is the only thing that changes them.

The STATUS TDR reads a snapshot refreshed by a toggle handshake. The TCK side toggles
its request when the last one has come back, and the core copies ``regs_cdc_status``
and returns the toggle. One round takes about three TCK periods, so the snapshot is at
most about six TCK periods old at Capture-DR.

Timing exceptions
~~~~~~~~~~~~~~~~~

``syn/constraints.sdc`` declares TCK at 50 MHz in its own asynchronous clock group. The
group uses ``-allow_paths`` so that a maximum delay of one core period still applies to
every path between the domains. Each of those paths ends in a ``wkl_sync`` first stage
or in a flop that loads a word held still under a synchronized handshake, and the limit
keeps the skew between the bits of a word well below the synchronizer latency. Hold is
not checked across the domains.

Memory BIST controller
----------------------

``wkl_mbist`` runs the command side of an MBIST session on its own once the sequencer
has started it. A schedule register walks through a pass, the drain after it, the
status queries and the commit wait, and two march walks (``wkl_mbist_march``, one per
class) produce the operations of a pass. Every command leaves through one output
register per partition, so the cluster class has 16 identical copies and the shared
partition its own. The copies carry ``keep``, like the stimulus registers, so that
synthesis never merges them into one register that drives every cluster across the die.
The active levels leave the same way, as the class position mask or 0.

The sequencer and the controller meet on two pulses. ``seq_mbist.start`` is high in the
cycle that ends on edge M, so START and the active levels are on the ports from M and
the first operation from M + 1. ``seq_mbist.discard`` is high in the cycle that ends on
the abort edge A, which is the cycle in which the sequencer accepts the abort. The
controller delays it by ``MBIST_ABORT_DISCARD`` (two) flops, so the operation of edge
A + 1 still leaves and DISCARD takes edge A + 2. The phase flags in ``mbist_seq`` are decodes of the schedule register,
so they change on the edges that the specification gives for the phases, and
``mbist_seq.done`` is high in the cycle before RELEASE begins, with the result, the fence
and the memory class beside it. The sequencer only needs to follow the flags.

March walk
~~~~~~~~~~

Each walk holds the background, element, address and operation index of the operation
that leaves on the next edge. At the last operation of an address the address steps, at
the last address the element steps, and at the last element the background steps to
the next one set in the mask, all in the same cycle, so there is never a gap. The
current element's fields (operation list, last operation index, order, pause) sit in a
register that is loaded whenever the walk moves to an element, from the table entry of
the next element. The walk therefore compares only registers against registers, and the
table read by index is off the step path. A pause loads a 20-bit down counter and the
walk sends nothing until it reaches 1. A pause after the last element still runs,
because the stream length in the specification counts it.

A walk that has sent its last slot drops ``march_running``. When both walks have dropped
it, the schedule waits 2K + 6 cycles and then sends PASS2, if the fail map has any bit,
or query 0. The decision reads a flag that is set with the first fail-map bit of the
session, so it stands for an OR of the whole map without the 544-input gate. It holds
every fail of the pass by X + 2K + 6, since the last one enters the input register on
X + 2K + 5 and the map on the next edge, and the decision is taken two edges later.

Fail logger
~~~~~~~~~~~

``wkl_mbist_log`` keeps one tag line per class, 2K + 6 registers long, loaded with the
tag of each command as it enters the output registers. The tag at the end of the line
is the one whose fail bits are in the input register. Only the read and query flags of
the line have a reset.

==========  ==============================================================================
stage       what happens
==========  ==============================================================================
S           ``mem_lbist_fail`` registered, the tags at the end of the lines
S + 1       fail-map bits set, per partition the lowest failing position and the count of
            its fails (or of its query answers), the UNREPAIRABLE answers stored
S + 2       the lowest failing partition with its entry, and the sum of the 17 counts
S + 3       the entry pushed, the drop increment (fails minus the accepted push) or the
            repair or transient total updated
S + 4       drop count saturating at 0xFFFF
==========  ==============================================================================

The count of a KEPT query leaves out collars whose UNREPAIRABLE answer was 1. Query 0
comes first, so its answers are stored one edge before the first KEPT answer needs
them. The outcome needs only whether a partition had any UNREPAIRABLE or any KEPT
answer, so beside the 544 UNREPAIRABLE bits that the counts need we keep one bit per
partition of each, and the KEPT answers are not stored per collar at all. The FIFO
entry takes the shared tag line only when no cluster failed, so stage S + 2 holds one
tag rather than one per class. The 17 counts are added in a tree four adders deep, and
the lowest position is found in groups of four, so no stage holds more than one short
add or priority chain.
The fail map, the FIFO, the drop count and the totals clear on edge M together with
``MBIST_STATUS.PASS2``. The FIFO head reaches the register file masked by a flop that
is low exactly when the FIFO is empty, computed from the same push, pop and count as the
FIFO's own count, so the read path starts at flops rather than at a compare of the
count.

The outcome and the two counts are registered in every cycle of COMMIT, and done is a
flop set on the edge where the commit wait reaches 0, so everything posted with done
leaves flops. The outcome fields hold the last session's values between sessions, and
only done and the count's valid bit say when to take them. A completed session fails a
partition that holds an unrepairable collar, or a collar that kept a spare while
``MBIST_CFG.REPAIR`` is clear. An aborted session takes the fail map instead, through
one flag per partition that is set with the partition's first map bit, so the outcome
never ORs the 544 map bits. The last query answer is counted by F + 2K + 8, well
before done at F + 3K + 13.

Repair chain
~~~~~~~~~~~~

``wkl_mbist_chain`` loads a request in the cycle of the register write (the wait cycle
of an APB access, ending on W) and starts one busy counter at K + 3 for a capture or an
update and at 2K + 34 for a shift, so ``STATUS.CHAIN_BUSY`` is exactly the counter being
nonzero. A shift sends data bit j with shift j on edge W + 1 + j from a right-shifting
copy of the written word. The chain outputs of all partitions are registered on every
edge, and while the busy count is between 32 and 1 the selected partition's bit is
shifted into the result, which is loaded whole with the 32nd bit on edge W + 2K + 34,
so ``CHAIN_DATA`` never shows a partial word.

Bound checker
~~~~~~~~~~~~~

``wkl_mbist_checker`` asserts that the 16 cluster copies agree, that a running walk
that is not pausing sends a READ or WRITE on every edge, that the active levels are the
class masks or 0 and rise only with START, that every command leaves while the active
level is up, and that nothing follows COMMIT or DISCARD. For a discard accepted in
MARCH or COLLECT before COMMIT can have left, it checks DISCARD on A + 2, no command for
the rest of the session, the active level falling on A + 2K + 7 and done with result
aborted in the cycle that ends on A + 3K + 16. It also checks that every sample with a
READ fail pushes the lowest failing partition and position two edges later, that
nothing else is pushed, and that the aborted flag is set exactly when a discard of the
current session was sent. A session command never meets a march operation of either
class, since the output mux would drop the operation. COMMIT leaves only after query 8,
with repair on and no discard, and only when pass 2 ran or the fail map is empty, which
is the controller's half of the rule that no collar commits without a clean second
pass. After COMMIT or DISCARD the active level stays up for exactly 2K + 5 edges, and
the read and query flags at the end of each tag line match the commands that left a
round trip earlier. The flop that masks the FIFO head is checked against the FIFO's own
empty flag in every cycle.

Unit tests
~~~~~~~~~~

``unit_mbist``, ``unit_mbist_k0`` and ``unit_mbist_k8`` run ``dv/unit/mbist/wkl_mbist_tb.sv``
at two, zero and eight register stages, with the bound checker. The testbench builds
each class's stream from the table by its own loops and compares every command of every
partition, the active levels and the phase flags with the edges of the specification,
cycle by cycle. Stand-ins for the collars answer each command a round trip later with
stuck addresses per pass, rare transients, storms that fail every collar at once, and
random query answers, and the testbench predicts the fail map, the FIFO entries in order,
the drop count, the pass-2 decision and the outcome from what it injected. A session of
March C- over 4,096 words comes first, clean and then with faults, followed by 40
sessions of random tables, depths, masks and pauses, some with a discard at a random
edge, around the queries or after COMMIT, some with FIFO pops during the traffic, and
a few with a core reset in mid-session. The chain part captures, shifts and updates
chains of random lengths behind the same stages and checks busy, every out bit and the
updated contents. ``unit_mbist_reset_icarus`` runs a short session and a chain access in
Icarus from unknown flops and checks that every output is known from reset on.

Built by hand with the coverage flags of the coverage flow, the three Verilator tests
together reach every line and branch point of the four controller files.

Outputs that do not leave a flop
--------------------------------

Every output of both builds comes from a flop, at most through one mux level whose other
inputs are flops or constants, except these:

======================  ==========================================  =====================================
output                  path                                        reason
======================  ==========================================  =====================================
``wrap_soc_out``        ``acc_wrap_out`` through a 2:1 mux in       the wrapper is transparent in
                        ``wkl_quiesce``, select from a flop         functional mode, so the accelerator's
                                                                    outputs reach the SoC in their own
                                                                    cycle
``wrap_acc_in``         ``soc_wrap_in`` through a 2:1 mux in        the same for the SoC inputs on their
                        ``wkl_quiesce``, the other input the        way to the accelerator
                        constant idle value
``lbist_part_clk``      ``clk_core`` through the clock-gate         a gated clock, whose enable comes
                        wrapper (latch and AND)                     from the clock controller's flops
======================  ==========================================  =====================================

``lbist_clu_pe_clk_force`` stays within the rule but is worth knowing about. It is the OR
of the clock controller's second output stage and the quiesce unit's MBIST force flop
(``quiesce_occ_pe_force``), so in layout its path starts in the unit ``quiesce`` and
crosses into ``occ`` before it reaches the port. Each of the two flops is low in the
other session type, so the OR never glitches.

The memory BIST outputs leave flops with no gate behind them. ``lbist_mem_active`` and
``lbist_mem_cmd`` come from the controller's replicated output registers, and
``lbist_mem_chain`` from the repair chain's register per partition. In an MBIST session
the quiesce outputs are the same flops as in an LBIST session (``lbist_acc_quiesce_req``,
``lbist_part_macro_wblock``, ``lbist_part_iso`` and ``lbist_part_rst_n``), and the
wrapper outputs show their held values through the muxes above.

The integrator must budget the two wrapper feedthroughs as combinational paths between
the accelerator and the SoC, and treat ``lbist_part_clk`` as a generated clock. The list
comes from reading the tops and the units that drive their outputs (``wkl_apb``,
``wkl_seq``, ``wkl_occ``, ``wkl_phase_shifter``, ``wkl_quiesce``, ``wkl_report``,
``wkl_mbist`` with ``wkl_mbist_chain``, and in the hybrid build ``wkl_tap``,
``wkl_decomp`` and ``wkl_tester_io``).

Collar outputs
~~~~~~~~~~~~~~

The collar sits between the accelerator and its macro and adds no cycle to a functional
access, so most of its outputs are combinational. Only ``mem_lbist_fail`` and
``mem_lbist_chain`` leave flops (``fail_q`` and the last bit of ``chain_q``).

=========================  =========================================  ======================================
output                     path                                       reason
=========================  =========================================  ======================================
``mem_acc_rd_data``        ``macro_mem_rd_data`` through a 2:1 mux,   a repaired read returns the spare
                           select ``read_hit_q``, the other input     word, and the read path gains only
                           ``spare_read_q``                           this mux after the macro
``mem_macro_rd_en``        the accelerator's read enable through      a functional access reaches the macro
                           the mode mux (select ``active_q``), or in  in its own cycle, and a test operation
                           an MBIST session the decode of the         in the cycle after the collar has
                           command register (op, and the address      registered its command
                           below ``DEPTH``)
``mem_macro_wr_en``        the same for the write enable              the same
``mem_macro_rd_addr``      the accelerator's address or the command   the same, and a single-port bank has
                           address through the mode mux. In a         one address port
                           single-port bank a second mux picks the
                           read or write address by the write
                           enable, so the address then also follows
                           ``acc_mem_wr_en`` and the command decode
``mem_macro_wr_addr``      the same for the write address             the same
``mem_macro_wr_data``      ``acc_mem_wr_data`` through the mode       the collar forms its own write data,
                           mux, or the background word formed from    so that the command stays narrow
                           the command's background code, address
                           and invert bit
=========================  =========================================  ======================================

The integrator must budget the paths from the accelerator through the collar to the
macro, and from the macro's read data through the collar to the accelerator, as
combinational paths beside the macro's own setup and clock-to-output times. When the
collar is synthesized or laid out alone, ``syn/constraints.sdc`` gives every collar port
the block's port budget on either side. The list comes from reading
``wkl_mbist_collar``.

Nets between layout units
-------------------------

``make pnr`` lays out the hybrid build unit by unit, so every net between two layout
units is cut at a unit boundary and needs a budget on each side. ``syn/constraints.sdc``
gives such a net an arrival time A at the boundary, measured from the clock pin of a flop
of the unit, so that it follows the clock tree once that is built. The driving unit gets
an output delay of T - A - U and must deliver the net by A. The receiving unit gets an
input delay of A and has T - U - A for the rest of the path. With T = 2,083 ps and a
setup uncertainty U of 80 ps, the two sides of a net add up to 2,003 ps, which is
what a path through both units has in the whole block, and the uncertainty is charged
once.

A net that leaves a flop gets 400 ps, which covers clock to output and the wire between
units. A net formed in logic after the flops arrives later, and its figure splits the
period between the logic on the two sides. For example, ``regs_seq_start`` arrives at
900 ps, so the register file has 900 ps from its request flops through the CTRL decode
and the start refusal, and the sequencer keeps 1,103 ps for the start qualification and
its phase register.

A budget is looked up by port name, first for the port bit and then for the bus, so one
bit of a status struct can have a figure of its own, and a net that takes another name
at the receiving unit needs an entry under that name as well. Ports of the block itself
keep the block's port budgets and are not part of this scheme. Every minimum delay is
40 ps at an input and -20 ps at an output.

These nets have a figure other than 400 ps. Units are named as in ``make pnr-UNIT``.

====================================  ========  =================  =======  ===========================================
net                                   from      to                 A (ps)   formed by
====================================  ========  =================  =======  ===========================================
``tap_regs_req``                      tap       regs               300      the crossing's core flops (see below)
``rst_n``                             regs      every other unit   1000     the reset synchronizer's flop (see below)
``regs_seq_start``                    regs      seq, quiesce       900      the CTRL write decode of the APB or TAP
                                                                            request served in the cycle, refused by
                                                                            the start permissions
``regs_seq_abort``                    regs      seq, quiesce       900      the CTRL write decode
``regs_seq_mbist``                    regs      seq                850      the MBIST_START bit of the served
                                                                            request's write data and strobe
``regs_seq_parity_error``             regs      seq                800      the parity check over the 18 protected
                                                                            words
``regs_seq_hist_read``                regs      seq                950      the HIST_INDEX write decode
``regs_seq_hist_index``               regs      seq                1150     the byte-strobe merge into the served
                                                                            master's index
``regs_seq_hist_master``              regs      seq                950      the choice between the APB and the TAP
                                                                            request
``regs_cmp_fifo_pop``                 regs      cmp                1150     the FAIL_ENTRY_HI read decode, checked
                                                                            against the master's holding register
                                                                            and the FIFO count
``regs_report_write``                 regs      quiesce            1200     the write decodes of the reporting
                                                                            registers with their byte-strobe merges
``regs_report_parity_rise``           regs      quiesce            1100     the parity check compared with its
                                                                            value one cycle earlier
``regs_tap_rsp``                      regs      tap                1400     the read mux and error decode of the TAP
                                                                            request served
``regs_mbist``                        regs      mbist              1050     the chain commands and the memory FIFO
                                                                            pop decoded from the request and refused
                                                                            while a chain operation runs or the
                                                                            configuration is locked, and the chain
                                                                            data through the byte-strobe merge
``regs_report_mbist_sched``           regs      quiesce            1050     the byte-strobe merge of MBIST_SCHED
``regs_report_mbist_sched_write``     regs      quiesce            900      the MBIST_SCHED write decode
``regs_report_mbist_counter_clear``   regs      quiesce            1000     the COUNTER_CLEAR write decode with the
                                                                            written ones
``regs_report_memory_clear``          regs      quiesce            900      the ERROR write decode with the written
                                                                            ones
``regs_report_irq_memory``            regs      quiesce            1050     the written IRQ_ENABLE.MEMORY bit or the
                                                                            stored one, chosen by the strobe
``report_regs_sched_allowed``         quiesce   regs               750      the scheduler's attempt qualified by the
                                                                            start permission of its type
``report_seq_sched_start``            quiesce   seq                1130     the same, yielding to a register start
                                                                            or abort of the cycle
``seq_regs_status[297]``              seq       regs               600      STATUS.START_ALLOWED, a gate over the
                                                                            phase, the synchronized pins, the
                                                                            stale-acknowledge flag, the controller's
                                                                            chain busy and ``regs_seq_config_ok``
``seq_start_allowed``                 seq       quiesce            600      the same bit, under its name at the
                                                                            reporting unit
``seq_mbist_start_allowed``           seq       quiesce            600      the same gate with ``regs_seq_parity_ok``
``seq_regs_mbist_allowed``            seq       regs               600      the same bit, under its name at the
                                                                            register file
``seq_regs_status[304:301]``          seq       regs               650      STATUS.PHASE, which shows COLLECT and
                                                                            COMMIT from the controller's flags
``seq_report_event[23]``              seq       quiesce            1500     the start event, which follows the
                                                                            register start, the scheduler start and
                                                                            the permission of the cycle
``seq_report_mbist_start``            seq       quiesce            1350     the same event for an MBIST session
``seq_mbist``                         seq       mbist              1300     START, the HOLD to MARCH step, which
                                                                            yields to an abort request of the cycle,
                                                                            and DISCARD, an abort accepted in MARCH
``seq_quiesce_release``               seq       quiesce            600      the MARCH decode of the phase register
                                                                            with the controller's done
``seq_resp_tag``                      seq       slice,             800      ``occ_sample`` and the pass counter of
                                                slice_shared                the same cycle, with the interval end
                                                                            decoded
``seq_cmp_snapshot``                  seq       cmp                1050     the valid bit, which waits for
                                                                            ``cmp_seq_vote_busy`` of the same cycle
``seq_prpg_load``                     seq       stimulus           1000     the session clear or a reseed due, from
                                                                            the pass count, the interval and the
                                                                            reseed countdown
``seq_prpg_seed``                     seq       stimulus           700      the seed table read by the seed index
``seq_session_clear``                 seq       stimulus, slice,   600      a flop with a large fan-out (see below)
                                                slice_shared, cmp
``cmp_seq_busy``                      cmp       seq                700      the OR of the vote's busy flag, the push
                                                                            pipeline's valid bits and the entries
                                                                            left to push
``occ_prpg_advance``                  occ       stimulus           600      a mux between the clock controller's
                                                                            advance flop and the decompressor's step,
                                                                            which comes from stimulus in the same
                                                                            cycle
``decomp_synced``                     stimulus  seq, occ           600      the start-word match flop gated by the
                                                                            SYNC phase
``decomp_xctl_stream``                stimulus  slice,             600      each entry's valid bit qualified by
                                                slice_shared                MASK_ENTRIES
``seq_fetch_start``                   seq       fetch              1300     the stored-pattern start, which follows
                                                                            the register start, the scheduler start
                                                                            and the permission of the cycle
``seq_fetch_abort``                   seq       fetch              1300     an abort accepted in a stored-pattern
                                                                            session, or its quiesce timeout
``seq_fetch_clear``                   seq       fetch              1300     the session end, or the step from CHECK
                                                                            to RESTORE of the next phase
``fetch_seq_filled``                  fetch     occ                650      the fill compares over the held and
                                                                            outstanding counts (``fetch_occ_filled``
                                                                            at the clock controller)
``fetch_drain_busy``                  fetch     seq, regs          550      the drain synchronizer ORed with the two
                                                                            take flops (``fetch_seq_drain_busy``
                                                                            and ``fetch_regs_drain`` there)
``fetch_decomp_available``            fetch     stimulus           450      the port's valid flop qualified by the
                                                                            running flag
``fetch_seq_cause_set``               fetch     seq                450      a compare of the cause flops with NONE,
                                                                            ORed with an error judged after an
                                                                            abort, all from flops of the unit
``fetch_occ_record_ok``               fetch     occ                450      the record verdict flops, combined
                                                                            outside both units
``occ_decomp_request``                occ       stimulus           650      the phase-0 decode of a period that takes
                                                                            a word, held back by the record verdict
``occ_fetch_skip``                    occ       fetch              650      the same decode for a held first shift
                                                                            period
``decomp_fetch_request``              stimulus  fetch              700      ``occ_decomp_request`` passed through
``decomp_occ_available``              stimulus  occ                550      ``fetch_decomp_available`` qualified by
                                                                            the stored-pattern session flag
``seq_stored_start_allowed``          seq       quiesce, regs      600      the stored-pattern start permission, a
                                                                            gate over the common permission, the
                                                                            drain flag and the bus reset flag
                                                                            (``seq_regs_stored_allowed`` at the
                                                                            register file)
``seq_report_image``                  seq       quiesce            550      ``fetch_seq_cause_set`` qualified by the
                                                                            stored-pattern session flop
====================================  ========  =================  =======  ===========================================

Three of these nets leave a flop. ``tap_regs_req`` gets less than the default, which
leaves the register decode behind it more room. ``rst_n`` gets half the period because it
reaches every flop of the block. ``seq_session_clear`` gets 600 ps because the same flop
also clears counters and the history inside the sequencer before it reaches the port. A
figure above what the driver needs costs only the receiving unit.

The pattern fetch unit is laid out as unit ``fetch`` (``wkl_fetch`` itself, at 25%
utilization so that its 1,739 port bits fit the die edges). Its AXI4 ports and
``rst_axi_n`` are ports of the block, so they keep the block's port budgets there too,
and ``rst_axi_n`` is a false path like ``rst_core_n``. The word request from the clock
controller reaches only the port's valid flop and the skip counter inside the unit
(section "Word stream"), so a late request costs the unit little.

``make pnr-fetch`` lays the unit out with 13,297 cells and 1,991.6 um2 at 28.3%
utilization, every net routed with no DRC violation, setup slack +33.0 ps at the slow
corner and +283.3 ps at the fast one, and hold slack +47.1 ps and +5.7 ps.

Nets formed in logic within the default
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A few nets are formed in logic but arrive well within 400 ps, so they keep the default
and the driving unit is timed against it like any other:

* ``cmp_regs_status.head``, the fail FIFO head, which the comparator masks with the
  empty decode of the FIFO count. The memory BIST controller masks its own FIFO head
  with a flop instead (section "Fail logger").
* ``mbist_seq.marching``, ``collecting``, ``committing`` and ``progress``, which are
  decodes of the controller's schedule register.
* ``mbist_regs.chain_busy`` (``mbist_seq_chain_busy`` at the sequencer), a compare of
  the chain's busy counter with 0.
* ``report_seq_sched_mbist``, two compares of the scheduler's flops.

``seq_occ.last_pass``, ``cmp_seq_failed`` and ``mbist_report_count.valid`` pass one AND
or OR gate of two flops.

Memory BIST
-----------

Memory BIST has two units. The controller ``wkl_mbist`` sits in the core beside the
sequencer and sends one command per class and cycle to the partitions. The collar
``wkl_mbist_collar`` ships in ``rtl/`` outside both builds, and the integrator places
one beside every macro. Both follow section "Memory BIST" of the interface
specification, which gives every cycle seen between them.

Collar
~~~~~~

The collar has a four-stage test pipeline, counted from the edge that registers a
command:

=======  ===============================================================================
stage    what happens
=======  ===============================================================================
1        ``command_q`` holds the command. A READ or WRITE drives the macro ports, the
         applied repair is matched against the address, a matching spare is written
         or read into ``spare_read_q``, and a QUERY forms its answer from the state
2        ``tag_2_q`` waits for the macro, which returns the data in this cycle
3        ``macro_data_3_q`` and ``spare_data_3_q`` hold the two words; the compare,
         the allocation and the pass-2 confirmation run from them and the state
4        ``fail_q`` drives ``mem_lbist_fail`` (ORed with ``lost_fail_q``, below)
=======  ===============================================================================

Functional accesses share the stage-1 match logic, with the committed repair in place
of the applied one, so the spare word is read in the access cycle and the read data
path to the accelerator is ``read_hit_q ? spare_read_q : macro_mem_rd_data``. The mode
follows ``active_q``, the active level registered on the same edge as the command, so
a command is never taken in functional mode or the other way round.

The repair state is three sets of per-spare bits. ``committed_q`` (valid, retired,
address) is the only state on the power-on reset alone. ``pending_q`` has the same
fields. ``start_valid_q`` is the pending valid bit as START loaded it, and is what pass 1
applies, which is how a spare allocated in pass 1 stays out of service until pass 2
without a second address copy: an allocation only takes a spare that is neither valid
nor retired, and a starting spare is retired rather than freed, so the address of a
starting spare never changes within a session. ``new_q`` marks the spares allocated in
this session and ``confirmed_q`` those whose macro word failed again in pass 2.

``lost_q`` is set by the power-on reset and cleared only by START or START_FRESH. While
it is set the collar takes no READ, WRITE, PASS2 or COMMIT, and the first other command
after the reset sets ``unrepairable_q``. We need it because a power-on reset inside a
session clears the repair and skips the writes that the march makes meanwhile, and a
collar that simply went on would report fails at words it never wrote, or pass with a
repair it had lost. The UNREPAIRABLE answer of a lost collar runs through four flops of
its own (``lost_query_q`` to ``lost_fail_q``) on ``rst_core_n`` alone, with the timing of
the answer pipeline, so the answer is given also while the power-on reset is held, when
the rest of the pipeline and ``fail_q`` are in reset. ``mem_lbist_fail`` is the OR of
``fail_q`` and ``lost_fail_q``, two flops, so it still leaves the collar without a path
from its inputs.

All decisions that read and write the pending repair happen in stage 3, one read per
cycle, so two failing reads of one address on consecutive cycles see each other's
allocation. Session commands act in stage 1 and never meet a read in stages 2 or 3,
because the controller leaves at least 2K + 8 cycles between the last operation of a
pass and the next session command. The bound checker asserts this spacing.

The segment register ``chain_q`` holds the layout of the specification with bit 0 at
the chain input, so a shift is ``{chain_q[L-2:0], data}`` and the segment output is its
top bit. A chain update writes ``committed_q`` directly, and the checker asserts that it
never meets a COMMIT.

Two smoke tests drive the collar alone at zero stages, next to a behavioural macro.
``unit_collar_smoke`` runs directed March C- sessions (a stuck bit, a one-read
corruption, more failing addresses than spares, the repaired functional read, the chain
segment and each reset), also on a single-port bank. ``unit_collar_random`` runs random
tables, backgrounds, faults in macro and spare words, fresh analyses and chain restores,
and compares every fail bit and query answer with a small model of the rules in its
testbench. Neither replaces the collar's own testbench and proof.

The collar is synthesized alone at its largest size (4,096 words of 64 bits, four spares,
16 words per row) by ``make synth-collar``, through the layout unit ``collar`` of
``syn/config.mk`` and the block's SDC. It gives 4,866 cells and 694.6 um2, with a worst
setup slack of +598.5 ps at the slow corner before placement.

``make gls`` synthesizes the collar again at the five sizes of the harness's memories,
with the same recipe, liberty files and SDC, through the layout unit ``collar_sized``,
which takes the parameters from the command line. Its netlist simulations place these
netlists beside the block's netlist, so that memory BIST runs on gates at both ends of
the collar paths. The hold slacks are before clock-tree synthesis, as for the builds.

==========  =========================================  =====  ========  ======  =======
size        parameters                                 cells  area um2  setup   hold
                                                                        ps      ps
==========  =========================================  =====  ========  ======  =======
32 x 16     1R1W, 2 words per row, 2 spares            1,215  170.4     +574.1  -0.7
12 x 16     1R1W, 1 word per row, no spare             477    69.3      +694.6  -0.7
24 x 32     1R1W, 4 words per row, 4 spares            2,535  355.6     +609.0  -0.7
64 x 64     single-port, 4 words per row, 2 spares     3,087  435.1     +595.4  -0.7
48 x 64     single-port, 8 words per row, 3 spares     3,553  508.6     +587.2  -0.7
==========  =========================================  =====  ========  ======  =======

These figures were measured by ``make gls-collars``.

``make pnr-collar`` lays the same unit out (part of ``make pnr``): 5,634 cells and
761.7 um2 at 27.6% utilization, every net routed with no DRC violation, setup slack
+392.7 ps at the slow corner and +588.2 ps at the fast one, and hold slack +37.0 ps and
+18.2 ps.

Pattern fetch
-------------

``wkl_fetch`` reads the pattern image of a stored-pattern session from system memory
and turns it into the word stream that the decompressor control injects. It is an AXI4
read master on ``clk_core`` with one ID and 64-bit data. Bursts go into a 128-word
prefetch buffer (``wkl_regfile_1r1w``), and every word that leaves the buffer passes
the image checks before any part of it reaches the ring generator or the mask stream.
The unit has three parts besides the buffer:

* ``wkl_fetch_drain`` holds the port state, that is, the address channel register and
  the count of beats and bursts still owed. It is the only part on the bus reset
  ``rst_axi_n``, which ``wkl_fetch`` synchronizes through ``wkl_reset_sync``. It
  takes a burst from the core side only while its address register is empty, and once
  ARVALID is up it stays up with the same payload until ARREADY, whatever the core
  does. The crossings between it and the core side are in section "Reset crossings".
* ``wkl_fetch_issue`` plans the bursts on the core side. It walks the image addresses,
  cuts each burst at 16 beats, at the 4 KB boundary and at the words left in the part
  being read (the header, then the rest of the image), and plans a burst only when the
  buffer has room for all of its beats.
* ``wkl_fetch_check`` checks the window, the header against the locked registers, the
  pattern number and check word of each record, and the image CRC-32 against the
  trailer.

``wkl_fetch`` itself writes the registered beats into the buffer, reads the buffer into
a two-word queue and unpacks each record into its mask, init and shift words. The
pattern number, the check word and the padding go to the checks and never reach the
decompressor. The queue counts as part of the buffer: a word leaves the buffer when the
unpacker is done with it, and that is where the CRC sees it.

Ports
~~~~~

Every port is on ``clk_core``. A pulse is high for one cycle. "Edge E" is a rising edge
of ``clk_core``, and an output "at edge E" changes on E.

===============================  =====  ====================  ===========================================
port                             dir    type                  meaning
===============================  =====  ====================  ===========================================
``clk``                          in     1                     ``clk_core``
``rst_n``                        in     1                     synchronized core reset
``rst_axi_n``                    in     1                     bus reset pin, asynchronous assert,
                                                              released inside through ``wkl_reset_sync``
``lbist_axi_ar``                 out    ``axi_ar_t``          AR channel, from flops of the drain stage
``axi_lbist_arready``            in     1                     ARREADY
``axi_lbist_r``                  in     ``axi_r_t``           R channel, registered in the drain stage
``lbist_axi_rready``             out    1                     RREADY, a flop that is high whenever the
                                                              drain stage is out of bus reset
``regs_cfg``                     in     ``cfg_t``             locked configuration, for the header compare
``regs_image_cfg``               in     ``image_cfg_t``       locked IMAGE_BASE, IMAGE_SIZE and IMAGE_CFG
``seq_fetch_start``              in     1                     pulse, in the cycle in which a stored-pattern
                                                              start is accepted
``seq_fetch_abort``              in     1                     the session is aborted (pulse or level)
``seq_fetch_clear``              in     1                     pulse, the session has ended
``fetch_seq_header_done``        out    1                     level, the header verdict is known
``fetch_seq_header_ok``          out    1                     with done, the header passed every check
``fetch_seq_frame``              out    ``image_frame_t``     N - 1, L - 1, I and E of the accepted header
``fetch_seq_filled``             out    1                     level, the FILL phase may end
``fetch_seq_record_checked``     out    1                     level, the record now being unpacked has
                                                              been checked
``fetch_seq_record_bad``         out    1                     level, with checked, the record is not good
``fetch_seq_trailer_done``       out    1                     level, the trailer CRC has been compared
``fetch_seq_trailer_ok``         out    1                     with trailer done, the CRC matched
``fetch_seq_goldens``            out    ``image_goldens_t``   trailer word T, valid with trailer done
``fetch_seq_abort``              out    1                     pulse, an image error that aborts the
                                                              session (error response, bad record, bus
                                                              reset)
``fetch_seq_cause_set``          out    1                     level, ``IMAGE_STATUS.CAUSE`` is set, or an
                                                              error judged after an abort sets it on
                                                              the next edge
``fetch_drain_busy``             out    1                     level, ``IMAGE_STATUS.DRAIN``
``fetch_bus_reset``              out    1                     level, ``IMAGE_STATUS.BUS_RESET``
``decomp_fetch_request``         in     1                     pulse, a period needs a word
``occ_fetch_skip``               in     1                     pulse, a period was skipped without a
                                                              request (a first shift period held for its
                                                              record check)
``fetch_decomp_available``       out    1                     a word is ready on ``fetch_decomp_word``
``fetch_decomp_word``            out    16                    the next mask, init or shift word
``fetch_regs_error``             out    1                     pulse, the first image error of the session
``fetch_regs_cause``             out    ``image_cause_e``     ``IMAGE_STATUS.CAUSE``, from the edge of the
                                                              error pulse to the next start
``fetch_regs_bad_addr``          out    ``axi_addr_t``        ``IMAGE_BAD_ADDR``, with the cause
``fetch_regs_header_ok``         out    1                     ``IMAGE_STATUS.HEADER_OK``
``fetch_regs_skip_periods``      out    32                    ``SKIP_PERIODS``, saturating
===============================  =====  ====================  ===========================================

The unit does nothing outside a stored-pattern session. Let the start be accepted in the
cycle that ends on edge S, so that HEADER begins on S. On S the unit latches
``regs_image_cfg``, empties the buffer and clears the verdicts, the cause, the bad
address, ``HEADER_OK`` and the skip count. The window check is done on edge S + 2. A
window that runs past the top of the address space raises ``fetch_seq_header_done`` on
S + 3 with cause WINDOW, and nothing is read. Otherwise the header burst is planned in
the cycle after S + 3 and ARVALID rises on S + 6 at the earliest. The sequencer must
raise the start only while ``fetch_drain_busy`` and ``fetch_bus_reset`` are low.

``fetch_seq_header_done`` and ``fetch_seq_header_ok`` are the verdict of the checks
alone. The header is accepted on the edge that ends the first cycle in which both are
high, unless ``seq_fetch_abort`` or ``seq_fetch_clear`` is high in that cycle, so the
sequencer enters QUIESCE on that edge and an abort that meets it wins. ``HEADER_OK``
rises on that edge, and the data bursts are planned from it on.

``seq_fetch_abort`` and ``seq_fetch_clear`` stop the unit at the edge that ends the
cycle in which they are high, and so does an image error that aborts. No new burst is
planned, a burst already handed to the drain stage stays offered until its handshake,
the beats still owed are accepted at the port and dropped, ``fetch_decomp_available``
falls, and no beat, verdict or error changes anything after that edge. A beat accepted
on that edge, and a record or trailer verdict registered on it, are still judged in the
next cycle against ``found_running_q``, the running state of that edge. So an error
among them is recorded one edge later when the stop was an abort, and dropped when it
was the end of the session without one. For example, an error beat accepted on the edge
that takes a ``CTRL.ABORT`` sets the cause on the next edge, without an abort pulse.
A burst whose request is already up can still be taken by the drain stage on that edge,
and it is then offered like any other. A burst planned in that cycle or the one before
is dropped and never seen at the port. The
verdicts, the cause, the bad address and the skip count keep their values until the
next start. The sequencer raises ``seq_fetch_clear`` when any stored-pattern session
ends, so a completed session and one refused in HEADER stop the unit too.

Word stream
~~~~~~~~~~~

``fetch_decomp_available`` and ``fetch_decomp_word`` leave flops. The word holds while
``available`` is high, and it is taken at the edge that ends a cycle with
``decomp_fetch_request`` and ``available`` both high. The decompressor control raises
the request once in every mask, init or shift period that takes a word, in the cycle in
which the clock controller decides the period. A request that finds ``available`` low
takes nothing and counts one skipped period. A period that the clock controller skips
without a request, which is only the first shift period of a pass whose record check is
not done, is counted through ``occ_fetch_skip``, and the two never come in one cycle.
The words arrive in image order (for each pass p the 2E mask words and, for p below N,
the I init and L shift words of record p). The port does not say which kind a word is,
because the clock controller's frame already knows.

A beat accepted at the port on edge B is written into the buffer on B + 1 and can be on
``fetch_decomp_word`` from B + 4. After a take the next word is on the port from the
second edge, unless the queue is empty, so a buffer with data never makes a period skip.
The port is refilled only once ``available`` has fallen, because the request comes
from the clock controller's phase decode in the same cycle and would otherwise reach
every unpacker and queue flop through the step logic. A period is four cycles, so the
word is back two cycles before the next request.
The unpacker moves one channel word per cycle through the pattern number, the check word
and the padding, and it takes the next record's pattern number only after the last word
of the record before has been taken.

The sequencer ends FILL on ``fetch_seq_filled``. It rises on the edge on which the buffer
(with the queue) holds 113 words, or on which the last word of the image is written,
so one edge after the handshake of the beat that completes either.

Checks and verdicts
~~~~~~~~~~~~~~~~~~~

The window check adds the low 29 bits of the base and of the window size in words, and
the window runs past the top of the address space when that sum carries, every base bit
above it is 1 and the sum is not exactly 0. No stage holds more than that 30-bit add.

The header is checked word by word as it leaves the buffer. In the first stage the word
is registered beside the value that the locked registers give for it and two constant
masks, the compared bits and the reserved bits. In the second stage each check gives
one flag (identifier, version, format, settings), so no stage holds more than one 64-bit
compare and reduction. Each check keeps its first failing word. The size 16 + (N + 1) R
+ 2 words is formed by a shift-and-add multiply, one bit of R per cycle, from the edge
after word 1 passes the first stage, and it is long done when word 15 is checked.
``fetch_seq_header_done`` rises four edges after the edge on which header word 15
leaves the buffer, with the first failing check in the order of the interface
specification.

A record's check is made when its check word is unpacked, which is after its last mask
word and before its first init word. ``fetch_seq_record_checked`` rises on that edge and
falls when the unpacker takes the next record's pattern number, so for pass p it refers
to record p from before the pass's first init period to after its last shift period.
Holding the first shift period of a pass until ``fetch_seq_record_checked`` is high,
and taking ``fetch_seq_record_bad`` as an abort, belong to the sequencer and the clock
controller, because they own the frame. Only in pass N can the hold ever wait, since in
every other pass the init words come after the check word. A bad record also raises
``fetch_seq_abort`` one edge after ``fetch_seq_record_bad``, and the unit delivers no
more words.

The CRC-32 runs on every word that leaves the buffer, from header word 0 to trailer
word T, in two stages: the data term of a 64-bit word is registered first, and the
32-bit state takes it with its own term in the next cycle. Both terms are linear, so
together they are one CRC step. ``fetch_seq_trailer_done`` rises three edges after
trailer word T + 1 leaves the buffer. The golden check with the trailer's signatures,
and skipping it after a CRC mismatch, belong to the sequencer.

``fetch_regs_error`` and the cause come on the edge after the error is found, and only
the first error of a session is kept. Errors found in one cycle keep the lowest code.
An error response is found in the cycle after its beat's handshake edge and reported
on the next edge, together with ``fetch_seq_abort``. A bus reset is found in the first
cycle in which its synchronizer's output is high and reported on the next edge,
together with ``fetch_seq_abort``. A refused header raises
the error, but not ``fetch_seq_abort``, because the sequencer takes the header verdict
itself, and neither does a CRC mismatch.

An error that aborts is dropped, with no cause and no pulse, in a cycle in which
``seq_fetch_clear`` is high without ``seq_fetch_abort``. The session then ends without
an abort on the coming edge, and the sequencer would see the pulse only after CHECK (or
after HEADER), when it takes no abort. ``fetch_seq_abort`` is also held back in a cycle
in which the sequencer stops the unit itself, so every pulse is taken, as the
sequencer's checker asserts.

Owed beats and room
~~~~~~~~~~~~~~~~~~~

The drain stage counts the beats owed (up to 8 bursts of 16, so 0 to 128). A handshake
on AR adds ARLEN + 1, and every beat accepted while the count is not 0 takes one away,
in every cycle, the abort cycle included. A beat accepted while nothing is owed is
ignored and never reaches the buffer. RLAST is not used, so the drain stage keeps the
length of every burst owed in an 8-entry FIFO (``wkl_fifo``) and counts the beats of
the oldest one. A burst is taken from the core side only while the address register is
empty and fewer than 8 bursts are owed. RREADY is high whenever the drain stage is out
of bus reset, so every owed beat is accepted in the cycle it arrives.

The core side reserves the beats of a burst when it plans it and gives a reservation
back when a word leaves the buffer. A burst is planned only when the reservations plus
its beats fit the buffer, so the words in the buffer plus the beats owed never exceed
128 and every beat finds a free slot. The plan is formed over two cycles from registers
(the burst length from the address and the words left, then the room from the
reservations), and the decision to plan a burst reads only flops. A stop in the cycle
of a plan, which can come late from the sequencer, only keeps that burst off the bus,
and its reservation stays until the next start clears the counts. The 4 KB cut needs no
wide compare: a burst that starts in the last 16 words of a 4 KB page is cut to the
words left in that page, 16 minus address bits [6:3]. The address counters step their
low 9 bits and take a precomputed increment of the rest on a wrap, so no stage holds a
40-bit add.

After a core reset the core side holds no reservation, while the drain stage may still
owe beats of the lost session. Those beats are dropped, and the start rule on
``fetch_drain_busy`` keeps the next stored-pattern session from starting before they
have all arrived, so none can land in a new session's buffer. A bus reset alone clears
the drain stage. A stored-pattern session that is running then ends with cause
BUS_RESET, since its owed beats will never come.

Reset crossings
~~~~~~~~~~~~~~~

The drain stage and the core side share ``clk_core`` but not a reset, and either reset
asserts between edges. A flop on one reset can therefore change at any point of a cycle
as seen from a flop on the other. A flop that samples it near its edge can go metastable
or, across a bus, take some bits old and some new. We keep two rules so that this never
reaches logic that acts on it:

* No core side flop or output reads the bus reset, or a flop that the bus reset clears,
  except the first stage of a synchronizer.
* No drain stage flop reads a flop that the core reset clears asynchronously, the core
  reset itself or a port driven from the core side.

``make test-reset_crossing`` checks both on the unit's netlist after ``read_slang``, cut
down to single-bit cells, by following every flop input and core side output back
through combinational logic. It is part of ``make test``. The crossings are these:

=================  ============  ===========  ========================================
signal             from          to           how it crosses
=================  ============  ===========  ========================================
bus reset level    drain reset   core side    ``u_bus_reset_sync``, without reset
drain flag         drain stage   seq, regs    ``u_drain_sync``, without reset, ORed
                                              with the take acknowledge of the last
                                              two edges
registered beat    drain stage   buffer       ``beat_valid_q``, ``beat_data_q`` and
                                              ``beat_resp_q``, flops without reset
take acknowledge   drain stage   planner      ``issue_taken_q``, a flop without reset
burst request      planner       drain stage  ``request_q``, cleared synchronously
burst payload      planner       drain stage  address, length, ARCACHE and ARPROT,
                                              flops without reset
=================  ============  ===========  ========================================

The bus reset synchronizer samples the drain stage's reset, not the pin. The reset
synchronizer holds that net low until the second edge after ``rst_axi_n`` rises, so even
a glitch on the pin is low across a whole edge and reaches the first stage on the edge
after it falls or the one after that. For example, a pin low from just after edge 99 to
just before edge 100 keeps the drain stage in reset until edge 101. The first stage
takes it on 100, ``fetch_bus_reset`` is high from 101 to 102, the unit records cause
BUS_RESET and raises ``fetch_seq_abort`` on 102, and the sequencer takes the abort on
103. The status reads 1 in the drain stage's first cycle out of reset and 0 from the
edge after. The synchronizers have no reset. Neither reset can then change their outputs
between edges, and the two edges of the core reset's synchronized release flush them.

The drain flag's synchronizer is two edges late. A burst that the drain stage takes on
edge E raises ARVALID on E, but the synchronized flag shows it only from E + 2, so the
core side ORs in the take acknowledge (high in the cycle after a take) and its copy one
edge later. The flag is then never low while an address is offered or a beat is owed
(checker property ``drain_flag_a``), and a stored-pattern start never meets either
(``start_after_drain_a``). It stays high for two cycles after the drain stage empties.

The registered beat has no reset. RREADY is low in the bus reset, so ``beat_valid_q``
clears on the reset's first edge, and a beat torn by the assertion belongs to a session
that the bus reset aborts before the word could reach the port. The take acknowledge
also has no reset, so the planner drops its request even when a bus reset follows the
take.

In the other direction, the planner loads a burst's payload on the edge of its plan and
raises ``request_q`` on the next. ``request_q`` clears synchronously on the core reset
and stays up until the edge after the take, while the address register is full, so the
same burst is never taken twice. A core reset whose arrival tears the payload on one
edge has cleared the request by the next, and a request that goes metastable has a whole
cycle to settle before the drain stage samples it. ARCACHE and ARPROT come with the
payload, so a burst is never offered with the core reset's zeros. The cost is one edge
of latency on every burst and one burst that can still be taken on the edge of a stop
(section "Ports"). Bursts are issued at most one every four cycles, which is far more
than one beat a cycle needs.

Synthesis and netlist runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

With the fetch unit, ``make synth`` (run by ``make gls``) gives the figures below for
the two builds on ASAP7 at 480 MHz, before placement. The hold slack is before
clock-tree synthesis, and the stimulus, MBIST command, clock controller and quiesce
output copies are kept, 17 of 17 each in both builds.

===========  =======  ========  ========  =======
build        cells    area um2  setup ps  hold ps
===========  =======  ========  ========  =======
in-system    107,040  16,103.8  +516.0    -21.9
hybrid       109,732  16,538.9  +563.0    -21.9
===========  =======  ========  ========  =======

The port refill rule of section "Word stream" keeps the clock controller's word
request out of the unpacker. The burst plan on flops alone and the registered record
number keep a late stop or start out of the counters' carry chains, because synthesis
moves the enable of a counter into its adder.

``make gls`` runs ``stored_smoke`` on each build's netlist (``gls_stored_wkl_lbist_insys``
and ``gls_stored_wkl_lbist_hybrid``), beside ``compare_one_fault``, ``mbist_stuck_at``
and the reset check from unknown values. In the run that measured the figures above,
all eight checks passed, and the stored-pattern session took 817 cycles on both
netlists, as in RTL simulation.
