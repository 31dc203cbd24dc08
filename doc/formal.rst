Wakatipu-LBIST formal proofs
============================

We use SymbiYosys for the few properties that random simulation is least likely to
break: the fail FIFO keeping its words in order, the quiesce handshake and the order of
the functional resets, the settle window and pulse pair of the clock controller with its
exit bound, the comparator's push schedule, the memory collar's repair rules, the TAP
register access across the TCK crossing under a reset of either side, and the AXI4 read
master's drain stage and burst planning under a core reset, a bus reset and an abort. Each proof has
a small harness in ``formal/`` that instantiates one unit, drives its inputs from free
values under the assumptions listed below, and states the properties as immediate
assertions. The harness reads internal registers by hierarchical name where a property
or an inductive invariant needs them. ``make formal`` runs every proof and ``make
formal-NAME`` runs one.

Every harness holds reset in its first cycle and leaves ``rst_n`` free after that, so
a reset can fall in any cycle of any operation. The asynchronous resets are modelled by
the usual ``async2sync`` step of SymbiYosys, which treats them as synchronous to
``clk``. The TAP crossing has two clocks and is modelled differently, as its own section
below describes.

Results
-------

Every proof below is unbounded. The ``abc pdr`` proofs find their own inductive
invariant, and the ``smtbmc yices`` proofs close by k-induction at the stated depth,
helped by invariants on the pointers and the storage that the harness asserts as well.

The longest proofs hand PDR a smaller model. In the ones marked reduced, ABC first
rewrites the logic (``dc2``), merges the flops that provably track each other
(``scorr``) and rewrites again. The two TAP crossing proofs, marked retimed, retime the
flops (``dretime``) before that, which takes the status proof from 693 flops to 429.
Each of these steps keeps the behaviour at the outputs, which are the assertions, so
the proof is the same. At the end PDR checks its inductive invariant on the model it
was given.

Their engine line also passes ``pdr`` a second ``-l`` and a ``-y``. The second ``-l``
turns off the anytime schedule that sby asks for. In that schedule PDR works on one
assertion at a time and moves on when a time slice runs out, so it does different work
in each run, and the reduced three-spare proof took between 60 and 140 s. Without it
PDR works on all assertions at once and does the same work in every run, which was
faster for each of the six reduced models. ``-y`` orders the flops by structure. Note
that the log then gives the verdict of the whole proof and not one line per assertion.

The times are from ``make formal-NAME``, one proof at a time, on an eight-core machine
at a load of about 13. On the same machine, at loads of 6 to 17, the earlier engines
(plain ``abc pdr``, and ``abc scorr; pdr`` for the clock controller and TAP status
proofs) took 650 s for the eleven proofs, 250 s of it in ``collar_three_spares``. ``make formal`` with its default
of two proofs at a time took 52 s and 73 s in two runs there, at loads of 13 and 11,
and 60 s as the ``formal`` test under the test runner of ``make test``.

=====================  =========================================  =========================  =======  ======
proof                  unit and size                              engine                     result   time
=====================  =========================================  =========================  =======  ======
fifo4                  ``wkl_fifo``, DEPTH 4, WIDTH 4             abc pdr                    PASS     1 s
fifo5                  ``wkl_fifo``, DEPTH 5, WIDTH 3             smtbmc yices, k = 2        PASS     1 s
fifo64                 ``wkl_fifo``, DEPTH 64, WIDTH 45           smtbmc yices, k = 2        PASS     2 s
quiesce                ``wkl_quiesce``, one wrapper bit each way  abc pdr                    PASS     1 s
occ                    ``wkl_occ``, settle 1 to 3, L up to 3,     abc pdr, reduced           PASS     14 s
                       LBIST and compressed sessions
cmp_push               ``wkl_cmp`` without the interval vote      abc pdr                    PASS     5 s
tap_cdc_access         ``wkl_tap_cdc``, free TCK and core clock,  abc pdr, retimed, reduced  PASS     5 s
                       free ``trst_n`` and ``rst_core_n``
tap_cdc_status         the same harness with the status           abc pdr, retimed, reduced  PASS     12 s
                       properties
collar                 ``wkl_mbist_collar``, DEPTH 2, WIDTH 1,    abc pdr, reduced           PASS     15 s
                       1R1W, two spares
collar_bank            ``wkl_mbist_collar``, DEPTH 3, WIDTH 2,    abc pdr, reduced           PASS     16 s
                       single port, WORDS_PER_ROW 2, two spares
collar_three_spares    ``wkl_mbist_collar``, DEPTH 2, WIDTH 1,    abc pdr, reduced           PASS     21 s
                       1R1W, three spares
fetch_drain            ``wkl_fetch_drain`` and                    abc pdr, reduced           PASS     13 s
                       ``wkl_fetch_issue``, buffer of 8 words,
                       bursts of up to 4 beats, 3 bursts owed
=====================  =========================================  =========================  =======  ======

The 64-deep, 45-bit FIFO is the fail FIFO exactly as the comparator instantiates it,
and DEPTH 5 covers a pointer wrap that is not a power of two.

Before committing the harnesses we checked that each one can fail. A copy of the RTL
with one deliberate fault was run against each harness (a FIFO write that inverts the
data at one fill level, a quiesce request raised without waiting for the acknowledge,
the cluster resets released in reverse order, a launch pulse one cycle early, and a
pending mask that is not reduced after a push), and every one of them failed. We also
checked that a launch pulse on an enabled partition and a completed restore are
reachable in the clock controller and quiesce harnesses. These runs are not part of
``make formal``.

The faster engines were checked the same way, on copies of the RTL with one planted
fault each. A launch pulse one cycle early (``launch_at_q`` at S - 2) fails ``occ`` at
step 12 on the settle-window assertion. Leaving out the late core reset that turns OK
or ERROR into CORE_RESET (``reset_seen_late``) fails ``tap_cdc_status`` at step 28 on
the outcome assertion. A retired spare counted as a free one fails
``collar_three_spares``, where PDR finds a failing assertion in frame 37. Each of them
failed within 10 s. A completion on the TCK side that no longer waits for the
acknowledge to fall (without ``done_q``) passes ``tap_cdc_access`` with the old engine
and the new one, and fails ``tap_cdc_status``.

Note that this fault ends ``collar_three_spares`` in ERROR, without a trace, with the
old engine as well as the new one. One input of that proof's AIGER model has no entry
in the witness map that sby writes, and sby's conversion of PDR's counterexample stops
on it. The other proofs' models have no such input. A trace can be had from ``smtbmc
yices`` in bmc mode, which found the same fault at step 19 in about two minutes.

Properties
----------

Every property is also written as concurrent SVA in the unit's bound checker, which runs
in every Verilator test. The last column names that assertion, and the section on
simulation twins below says where the checker states a property differently.

Fail FIFO
~~~~~~~~~

One pushed word, chosen by the solver, is followed with a ghost count of the entries
ahead of it. Because the solver may pick any word and any data, a word that is lost,
duplicated, overwritten or reordered makes one of these assertions fail.

======================================================================  =======================================
property                                                                checker assertion
======================================================================  =======================================
the count never exceeds DEPTH                                           ``count_in_range_a``
``full`` and ``empty`` match the count                                  ``full_flag_a``, ``empty_flag_a``
the count follows the accepted pushes and pops, and a clear empties it  ``count_update_a``, ``clear_empties_a``
the tracked word stays inside the FIFO until it is popped               ``shadow_count_a``
the tracked word is at the head, with its data, when its count is 0     ``head_matches_shadow_a``
pointer distance matches the count (inductive invariant)                ``pointers_match_count_a``
the tracked word sits in its storage slot (inductive invariant)         ``storage_matches_shadow_a``
======================================================================  =======================================

Acceptance is taken from the rules in "Wakatipu-LBIST interface specification",
section "Fail entry": a pop while empty and a push while full without a pop are
ignored, a push and a pop while full both take effect, and a clear wins.

Quiesce and restore
~~~~~~~~~~~~~~~~~~~

The sequencer phase is a free input that may take every transition the sequencer can
make, including every abort and those of a stored-pattern session (IDLE to HEADER, HEADER
to QUIESCE or back to IDLE, SEED to FILL and FILL to SHIFT or RESTORE). QUIESCE goes to
HOLD only once ``acked`` is high, HOLD to
SWITCH once ``held`` is high, RESTORE to RELEASE once ``restored`` is high and RELEASE
to IDLE once ``released`` or ``ack_stale`` is high (the sequencer's release timeout).
The compressed and ISO_OFF settings are free inputs that hold while the phase is not
IDLE, as the register lock makes them. ``occ_functional`` is high outside SWITCH to RESTORE
and stays high once it has risen in RESTORE. The acknowledge follows the integration
rule of the interface specification: it rises only while the request is high and is low
16 cycles after the request fell. The accelerator model is not reset with the block, so
a reset in mid-session can leave a stale acknowledge high.

==========================================================================  ============================
property                                                                    checker assertion
==========================================================================  ============================
the request never rises in a cycle after the acknowledge was high           ``request_rise_ack_low_a``
``released`` implies request, acknowledge and wrapper hold low              ``released_quiet_a``
isolation follows the wrapper hold, except in ISO_OFF sessions              ``iso_with_wrappers_a``
``ack_stale`` is the acknowledge high beside a low request, a cycle late    ``ack_stale_follows_a``
the macro write block is on only while the wrappers hold                    ``wblock_inside_hold_a``
in IDLE the wrappers are transparent, resets released, write block off      ``idle_functional_a``
in HEADER the request is low as well, so a refused header switches nothing  (harness only)
a partition reset is asserted only in RESTORE                               ``resets_only_in_restore_a``
the shared partition is released before every cluster                       ``shared_released_first_a``
cluster c is released no later than cluster c + 1                           ``cluster_order_a``
the resets are asserted only on the edge after ``occ_functional`` was seen  ``reset_after_functional_a``
``restored`` implies every reset released                                   ``restored_all_released_a``
==========================================================================  ============================

Clock controller
~~~~~~~~~~~~~~~~

``test_mode``, ``run`` and ``last_pass`` are free, so test mode can fall in any cycle
of a pass or a capture window. The only assumption on them is that test mode does not
rise again before ``functional`` has been shown, as the sequencer waits for it in
RESTORE. The clocking fields of the configuration are free but constant, with the
settle time S from 1 to 3, the pass length L from 1 to 3 shift cycles, and any capture
enable, macro bound, single-pulse and PE force setting. The compressed setting is free
and constant too. In a compressed session the start word's pulse and the decompressor's
ring advance are free inputs, with up to two patterns, up to one mask entry and four
init periods, so the padded capture window is proved to keep the settle time before the
next pass's first shift pulse. The stored-pattern setting is free and constant as well
(never together with the compressed one), and the fetch unit's fill level, word arrival
and record check are free inputs, so that any mask, init or shift period may be skipped
and any first shift period held. The properties are checked at the gate enables and scan
enables as they leave the last output stage, for all 17 partitions.

===============================================================================  =================
property                                                                         checker assertion
===============================================================================  =================
no partition pulse unless its scan enable last changed at least S cycles before  ``settle_a``
a first pulse with scan enable low is followed by a second one (double pulse)    ``port_pair_a``
a launch slot is followed by its capture slot (double pulse)                     ``pair_a``
``functional`` is shown within 2S + 8 cycles after test mode falls               ``exit_bound_a``
===============================================================================  =================

The checker's ``exit_bound_a`` allows 2 x 20 + 8 cycles for every settle value, and the
proof shows the tighter bound 2S + 8 for S up to 3.

Comparator push schedule
~~~~~~~~~~~~~~~~~~~~~~~~

The 16 cluster words, ``compare``, the session clear and the FIFO pops are free. The
compare enables are free but held, as the register file locks them during a session,
and words are at least four cycles apart. The interval vote gets no snapshot. The
harness records the word's entries (its failing clusters, or cluster 0 alone without a
majority) when the word enters stage 2, and the clusters pushed since then.

==============================================================================  ==========================
property                                                                        checker assertion
==============================================================================  ==========================
at most four pushes per word                                                    ``pushes_per_word_a``
pushes in strictly ascending cluster order                                      ``pushes_ascending_a``
a pushed cluster is enabled for compare, unless the entry has no majority       ``push_cluster_enabled_a``
an entry without a majority is cluster 0 and the only push of its word          ``no_majority_entry_a``
a new word enters stage 2 only when the last one is done or at its last slot    ``previous_word_done_a``
every push is an entry of its word that was not pushed before                   ``push_new_entry_a``
the entries not pushed by the fourth slot are exactly those counted as dropped  ``left_over_dropped_a``
pending and pushed entries together make up the word (inductive invariant)      ``pending_makes_word_a``
==============================================================================  ==========================

At most one push per cycle holds by construction, because the comparator has a
single push port into the FIFO, so it needs no proof.

Memory collar
~~~~~~~~~~~~~

The collar harness sees only the collar's ports, since its repair state is not in the
specification by name. It places the collar beside the testbench's reference model
(``dv/unit/collar/wkl_mbist_collar_ref.sv``), which keeps the repair state of the
interface specification, section "Memory BIST", and predicts every output. Commands,
chain controls, functional accesses, the macro's read data and both resets are free,
with these assumptions, which are what the controller and the register file guarantee:

* a session begins with one START or START_FRESH on a rising active level, and every
  other command comes inside a session,
* reads and writes carry the pass flag of the last START or PASS2,
* a session command comes at least 8 cycles after the last read or write, and the active
  level falls at least 6 cycles after the last command,
* a chain operation comes only outside a session, one control at a time, at least 8
  cycles after the last command, and the next command at least 4 cycles after it,
* a field that an op does not use is 0, and a query code is one of the nine,
* a single-port bank never sees a functional read and write in one cycle.

Spare words have no reset, so the model marks a spare word known once it has been
written, and the harness assumes no test read of a spare that was never written. A
functional read of such a spare is not compared.

The first group of assertions compares the collar with the model, and the second states
the repair rules on the model's state. Together they give the rules for the collar as
seen at its ports. The rules are asserted in the same form in the port checker
``wkl_mbist_collar_port_checker``, which is bound to the collar in the collar's unit
tests.

===================================================================================  ==================================
property                                                                             checker assertion
===================================================================================  ==================================
every fail bit and query answer matches the model                                    ``fail_bit_a``
the repair-chain output matches the model                                            ``chain_out_a``
a functional read returns the model's word, from the spare or the macro              ``functional_read_data_a``
with the active level low, accesses pass to the macro unchanged                      ``functional_read_through_a``,
                                                                                     ``functional_write_through_a``
with it high, the macro is written exactly by the test writes, and read where the    ``test_write_a``, ``test_read_a``
model needs the macro word
a single-port bank gets one enable at a time and one address                         ``one_macro_port_a``
no address held by two pending spares, unless the starting repair had two there      ``no_address_on_two_spares_a``
no spare serves a read in the pass that allocated it                                 ``new_spare_not_serving_pass1_a``
no commit after a failing pass 2, and a new spare is committed only when kept        ``commit_needs_clean_pass2_a``,
                                                                                     ``commit_new_spare_confirmed_a``
a retired spare never comes back without the power-on reset or a chain update        ``retired_sticky_a``
the committed repair changes only on a commit or a chain update                      ``committed_changes_a``
===================================================================================  ==================================

Before committing the harness we checked that it can fail and that it reaches the
cases it is about. A copy of the model that commits every pending spare, kept or not,
failed the proof at step 20. A cover run (``smtbmc yices``, 40 steps) reached a commit of
a kept spare, a released spare left out of a commit, a retirement committed, a failing
pass-2 read, a failing pass-1 read served by a starting spare, and a functional read from
a spare, all within 22 steps. These runs are not part of ``make formal``.

Pattern fetch drain stage
~~~~~~~~~~~~~~~~~~~~~~~~~

The harness connects ``wkl_fetch_drain`` and ``wkl_fetch_issue`` as ``wkl_fetch`` does,
at a 16-bit address, bursts of up to 4 beats, at most 3 bursts owed and a buffer of 8
words. The buffer is smaller than the 12 beats that could be owed, so the room rule is
what keeps the owed beats inside it. The buffer itself is a count: a beat is written
when the session ran on the edge that accepted it and it has no error response, and a
word leaves it in any cycle while it holds one and the session runs. Every stop counts
as an abort here, so a beat accepted on the stop edge is written, as the unit writes it
after an abort. The core reset, the bus reset, ARREADY, RVALID
and RRESP are free in every cycle, and so are the stop (an abort, the session end or an
image error), the hold of the window check, the header limit and its word count, the
header's word count, the base address, ARCACHE and ARPROT. RVALID may come while
nothing is owed, which the drain stage must ignore. The only assumption is the start
rule: a start comes while the drain stage is idle and out of bus reset and no session
runs. Both resets are low in the first step.

Three ghost counts follow the design from outside: the beats owed as seen at the port
alone (ARLEN + 1 on each address handshake, one less on each beat accepted while the
count is not 0), the words in the buffer, and whether a session has started since the
last core reset. The last property group is an inductive strengthening that PDR would
otherwise have to find: the reservations of the burst planner cover the words in the
buffer and every beat on its way (owed, offered at the port, or planned, which includes
a plan waiting one edge for its request), and the beats
that a core reset leaves behind in the drain stage still fit the buffer.

======================================================================================  ====================================
property                                                                                checker assertion
======================================================================================  ====================================
a raised ARVALID holds, with its payload, until the handshake, whatever the core        ``ar_stable_a``
reset and the stop do (only the bus reset withdraws it)
no burst crosses a 4 KB boundary, ARLEN + 1 is at most the burst length, and the        ``ar_no_boundary_a``, ``ar_len_a``,
fixed fields are INCR, 8 bytes and ID 0                                                 ``ar_fixed_fields_a``
the owed count equals the beats of the bursts handshaken less the beats received        ``owed_follows_port_a``,
                                                                                        ``owed_in_range_a``
at most 3 bursts are owed, and none exactly when no beat is owed                        ``bursts_in_range_a``,
                                                                                        ``bursts_with_beats_a``
RREADY is high whenever a beat is owed, and busy is ARVALID or a beat owed              ``rready_while_owed_a``,
                                                                                        ``drain_busy_a``
the words in the buffer plus the beats owed never exceed the buffer, so it never        ``owed_fits_buffer_a``,
overflows                                                                               ``buffer_in_range_a``
ARVALID and RREADY are low while the drain stage is in bus reset                        ``bus_reset_quiet_a``
the reservations add up and cover every beat on its way (inductive invariant)           ``reservations_add_up_a``,
                                                                                        ``on_the_way_reserved_a``
the beats owed and offered fit the buffer, also after a core reset (inductive           ``offered_fits_buffer_a``
invariant)
======================================================================================  ====================================

The checker states the bursts rule at the full size (at most 8 bursts and ARLEN at most
15) and adds rules that need the whole unit: an address is offered only while the
session runs and lies inside its window, a word on the port holds until it is taken or
the unit stops, and no word is shown after an abort or the session end.

The proof is unbounded. Before committing it we checked that it can fail, on copies of
the RTL with one deliberate fault each, run against the harness with ``smtbmc yices``
in bmc mode at 40 steps: ARVALID dropped when the core side stops offering (caught by
the hold assertion), the payload reloaded while ARVALID waits (the payload assertion),
no 4 KB cut (the boundary assertion), a burst planned with one word more room than the
buffer has (the reservation bound), and ARLEN beats owed instead of ARLEN + 1 (the owed
count). Each one failed. These runs are not part of ``make formal``.

TAP crossing
~~~~~~~~~~~~

The crossing has two asynchronous clocks and resets that act at once, so we run it with
``multiclock on``. TCK and the core clock are free inputs that the solver may change in
every step, and a flop is clocked in the step where its clock input goes from 0 to 1.
The edges of the two clocks therefore fall in any order, in the same step or far apart,
and either clock may stop for a while. ``trst_n`` and ``rst_core_n`` are low in the
first step and free after it, and they act asynchronously as in silicon. The core side
gets ``rst_n`` from ``wkl_reset_sync`` as in the top level. We chose this over
clock-enable ticks because the crossing's flops have real clocks and asynchronous resets
and no enable that a tick could drive.

The harness keeps its own bookkeeping in flops that update in every solver step. The
slang front end has no global clock, so these flops sit on a dummy input
``formal_clk``, and the ``.sby`` file turns them into flops of the solver step with
``formalff -clk2ff`` before the multiclock transform.

The TAP controller is not in the proof. Its outputs are free within what the controller
can do: the access and the TAP reset flag change only on TCK edges, ``trst_n`` low holds
the access low and the flag high, and an access comes only after two TCK edges out of
Test-Logic-Reset (the controller needs five). The register file's ``ready``, read data
and error are free in every cycle.

The harness follows one access at a time. It starts on the TCK edge where the crossing
takes an update (its ``issue`` or ``issue_in_reset``), and the harness checks that the
update was one that may be taken. It ends at the first capture that reads anything but
PENDING, where a capture is a TCK edge with ``trst_n`` high on both sides and at least
one edge after the TAP reset, and reads the result of the step before the edge. The
core serves the access on a core edge that samples ``valid`` and ``ready`` with
``rst_n`` high. The rules below use three more terms:

* A core reset meets the access when ``rst_core_n`` falls while the request
  (``tck_req_q``) or the acknowledge (``core_ack_q``) is high, or on the edge that takes
  the access. It comes near the access when it falls after both are low while the TAP
  still reads PENDING, which the specification lets end either way.
* A TAP reset meets the access when ``trst_n`` is low or the TAP reset flag is high in
  a step with the request or the acknowledge high before and after it. A TAP reset in
  the step that ends the handshake could fall on either side of it, so it does not
  count. A TAP reset in a later step, while the access is still open, comes after the
  handshake.
* An access is taken in reset when it is taken while ``rst_core_n`` is low or on one of
  the first four TCK edges after it rises (five when the release meets an edge). This
  is the time in which the interface specification counts the core as in reset.

The properties are split into two proofs of the same harness. ``tap_cdc_access`` sets
``CHECK_STATUS`` to 0 and proves what the core does with the access, and
``tap_cdc_status`` adds what the TAP reads.

========================================================================================  ===============================================================================
property                                                                                  checker assertion
========================================================================================  ===============================================================================
an update is taken only while valid and not while the last handshake is up                ``access_taken_when_valid_a``
the core serves only an open access, once, not one taken in reset or met by a core reset  ``served_once_a``
the core serves the address, data and write of the update, with every byte strobe         ``served_as_issued_a``, ``full_strobes_a``
an access is served exactly once unless a core reset met it, never if taken in reset      ``served_exactly_once_a``
an access whose outcome was not read is replaced only after its handshake ended           ``superseded_after_handshake_a``
without a reset the outcome is read within 18 TCK edges (progress)                        ``access_progress_a``
a core reset that meets the access alone completes it within four TCK edges               ``core_reset_completes_a``
an update is ignored only while an access is open (status)                                ``update_ignored_only_while_open_a``
the outcome read is one of those in the table below (status)                              ``outcome_defined_a``, ``outcome_core_reset_a``, ``outcome_discarded_served_a``
a capture reads PENDING only while an access is open (status)                             ``no_pending_without_access_a``
a read outcome holds until the next access, or NONE from a TAP reset (status)             ``outcome_held_a``
========================================================================================  ===============================================================================

The properties marked (status) are in ``tap_cdc_status`` only, and the others are in both
proofs. Progress is claimed only while the core clock has an edge in every TCK period and
the register file keeps the TAP waiting at most one cycle, as it does behind an APB
access. The core reset bound means that a capture on the fifth TCK edge after the reset,
or any later one, reads the outcome.

The 18 edges are the bound that the interface specification gives for an access's
outcome: the 16 of the handshake and the two edges that the TAP keeps reading PENDING
after it. The outcomes follow the sections "TAP" and "Resets in the hybrid build"
of the interface specification. Read data is 0 in every outcome but OK of a read.

========================================================  ==========================================
resets during the access                                  outcome read
========================================================  ==========================================
none                                                      OK with the served read data, or ERROR as
                                                          served, or CORE_RESET when taken in reset
a TAP reset met it                                        DISCARDED, and the access was served once,
                                                          or NONE when a second TAP reset came after
                                                          the handshake
a TAP reset came but did not meet it                      as without a reset, NONE, or DISCARDED
a core reset met it                                       CORE_RESET
a core reset met it, a TAP reset came but did not         CORE_RESET or NONE
both met it                                               DISCARDED (served once) or NONE
a core reset came near it                                 as if it had met it, or as if it had not
========================================================  ==========================================

The row for both resets allows either status because the specification decides between
them by whether the TCK side took the acknowledge before it saw the core reset, which
the harness does not follow. A second TAP reset after the handshake may begin while the
TAP still reads PENDING or after it, and the harness does not tell these apart, so it
allows NONE there. The rule that a TAP reset which begins while PENDING is read ends in
DISCARDED is therefore checked by the ``unit_tap_cdc_ack_reset`` sweep and the top-level
test ``tap_trst_on_acknowledge``, not by the proof.

``tap_cdc_access`` passes. Before committing it we checked that it can fail, on copies of
the RTL with one deliberate fault each: the request side copying the access fields while
the request is up, the acknowledge dropping one cycle after it rose, and an access taken
while the TCK side counts the core as in reset. Each one failed. Removing the ``armed_q``
condition from the core's accept did not fail, because a core reset clears the request
on both sides at once, so that condition never decides anything in this harness. A cover
run showed that a serve, a read completing OK with its data, ERROR, DISCARDED, and
CORE_RESET after a serve are all reached, within 25 steps. These runs are not part of
``make formal``.

``tap_cdc_status`` passes too.

The proof used to fail in three cases, and the crossing was changed for each.

1. The TAP read a final status and then PENDING again. An access is orphaned by a TAP
   reset while its request is up, the core serves it, and ``rst_core_n`` falls before
   the TCK side has seen the acknowledge. The core reset clears the request side, but
   the acknowledge is still in the result-side synchronizer, which only ``trst_n``
   resets. An Update-DR in that window could even be taken and completed with the old
   response. The result side now takes an acknowledge only while the falling-edge copy
   of the request side is busy, and that copy also blocks a new access.
2. A core reset just after the serve left OK or ERROR. The acknowledge reaches the
   result side before ``sync_core_up`` shows the core reset. Both sides now hold the
   access PENDING for two more rising edges after the acknowledge falls, and a core
   reset seen during that hold turns OK or ERROR into CORE_RESET.
3. A TAP reset late in the handshake left NONE. The request side now raises an orphan
   flag for a TAP reset that meets its acknowledge or its hold, on the rising edge and,
   against a falling-edge copy, on the falling edge, and the TAP reads PENDING until the
   flag has been taken.

What is left out
----------------

* The sizes are small. The clock controller is proved for settle times up to 3 and
  passes of up to 3 shift cycles, and not at the default settle of 8 or the maximum of
  20. The quiesce unit is proved with one wrapper bit each way.
* Configuration changes are not modelled in the clock controller or the comparator. The
  register file locks them during a session, and the locking has its own tests.
* The latch-based clock gates are not in the proofs. The properties look at the gate
  enables, and the gate itself is covered by its own unit test.
* The comparator's majority, tie and mismatch logic, the drop counter, the first-fail
  registers and the interval vote are not proved. Only the push schedule is.
* The cross-unit invariants of the requirements (no capture pulse while scan enable is
  asserted or settling, and the bounded abort) are proved only for the clock controller
  and quiesce unit alone, not for the assembled core.
* The TAP crossing's synchronizers are plain flops. A value that changes in the step of
  a clock edge is taken as its old value, and metastability that resolves either way is
  covered only as far as a change one step earlier gives the other value. Reset
  recovery is modelled the same way.
* The TAP controller is not in the crossing proof, and the crossing's status snapshot
  for the STATUS register is not proved.
* The collar is proved at three small sizes, with two and three spares. Its addresses,
  spare count and widths grow only the comparisons, and the allocation and commit logic
  is the same at every size, but that is an argument, not a proof. Four spares are
  covered by the unit tests only.
* Test reads of a spare word never written are assumed away. A reset ends the session
  in the harness, so operations that go on after a power-on reset alone are covered
  only by the unit tests.
* The fetch unit is proved only in its drain stage and burst planner, at one small size.
  The buffer is a count there, and the unpacker, the header, record and CRC checks and
  the prefetch buffer's storage are left to simulation. The bus reset is the
  synchronized one, without ``wkl_reset_sync`` in front of it.
* Nothing else in the block is proved formally.

Simulation twins
----------------

A simulation cannot pick the word to follow after the fact, so the FIFO checker keeps a
shadow queue of every stored word instead of one tracked word. The shadow holds its head
in entry 0, shifts on each pop and applies the acceptance rules from its own count, so
it shares no pointer logic with the FIFO. ``shadow_count_a`` compares the two counts,
``head_matches_shadow_a`` compares ``pop_data`` with the shadow head whenever the FIFO
is not empty, and ``storage_matches_shadow_a`` compares every occupied storage slot,
counted from the read pointer, with the shadow entry at the same place. Every stored
word is compared in every cycle, which takes the place of the solver's free choice.

The comparator checker records the entries of each word as it enters stage 2 (its
failing clusters, or cluster 0 alone without a majority) and the clusters pushed since
then, as the proof harness does. ``left_over_dropped_a`` compares the drop increment at
the fourth slot (``slot_drops``) with the entries neither pushed earlier nor pushed in
that cycle.

We checked that each of these assertions can fail by running a copy of the RTL with one
planted fault against its Verilator unit test, one fault at a time. The runs are not
part of ``make test``.

=======================================================  ==============  ===============================
planted fault                                            unit test       assertion that caught it
=======================================================  ==============  ===============================
FIFO write inverts the data at a fill level of 3         unit_fifo_64x8  ``storage_matches_shadow_a``
``pop_data`` shows the newest word at a fill level of 2  unit_fifo_64x8  ``head_matches_shadow_a``
a push while full is accepted without a pop              unit_fifo_5x3   ``shadow_count_a`` and others
the drop increment also counts the cluster being pushed  unit_cmp        ``left_over_dropped_a``
a push also removes the next pending cluster unpushed    unit_cmp        ``pending_makes_word_a``
cluster 4 is pushed as cluster 5                         unit_cmp        ``push_new_entry_a`` and others
=======================================================  ==============  ===============================

The accepted push while full trips the count assertions as well, because any count
error does. Cluster 4 pushed as cluster 5 first passes ``push_new_entry_a`` when
cluster 5 also fails in that word, and is then caught by the duplicate push and the
pending check. It is caught by ``push_new_entry_a`` alone in the words where
cluster 5 passes.

The TAP crossing checker keeps a simulation model of the open access, as the proof
harness does, but it is driven by events instead of solver steps. Its own processes
count the falling edges of ``rst_core_n`` and ``trst_n`` that meet the access (with the
request or acknowledge high at that moment) or come after the handshake (a core reset
only while the TAP still reads PENDING), the serves on core edges, and the register
file's stalls. The TCK process takes, tracks and ends the access, and compares each
count with its value when the access was taken. The clocks of a simulation always run,
so ``access_progress_a`` only drops an access that the register file kept waiting two
cycles in a row. The model starts once at time zero and no reset clears it.

Running
-------

``make formal`` runs the twelve proofs ``FORMAL_JOBS`` at a time (2 by default, because
CI has two cores), longest first, so that the short ones fill the other slot at the end.
Each proof has a time limit of 600 seconds (``FORMAL_TIMEOUT``) and runs in
``build/formal/NAME`` with its log in ``build/formal/NAME.log``. The target prints
``PASS NAME`` or ``FAIL NAME`` with the proof's time as each one ends, and finishes with
``N passed, N failed``. Only a PASS in the proof's status file counts as a pass. A FAIL,
an ERROR, an UNKNOWN, a time-out, a missing ``.sby`` file, a missing ``sby`` or a proof
that never ran fails the proof and the target. The tools are SymbiYosys with Yosys and
its built-in slang front end, yices and ``yosys-abc``.
