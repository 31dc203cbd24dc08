Wakatipu-LBIST formal proofs
============================

We use SymbiYosys for the few properties that random simulation is least likely to
break: the fail FIFO keeping its words in order, the quiesce handshake and the order of
the functional resets, the settle window and pulse pair of the clock controller with
its exit bound, and the comparator's push schedule. Each proof has a small harness in
``formal/`` that instantiates one unit, drives its inputs from free values under the
assumptions listed below, and states the properties as immediate assertions. The
harness reads internal registers by hierarchical name where a property or an inductive
invariant needs them. ``make formal`` runs every proof and ``make formal-NAME`` runs
one.

Every harness holds reset in its first cycle and leaves ``rst_n`` free after that, so
a reset can fall in any cycle of any operation. The asynchronous resets are modelled by
the usual ``async2sync`` step of SymbiYosys, which treats them as synchronous to
``clk``.

Results
-------

Every proof below is unbounded. The ``abc pdr`` proofs find their own inductive
invariant, and the ``smtbmc yices`` proofs close by k-induction at the stated depth,
helped by invariants on the pointers and the storage that the harness asserts as well.
The times are from one ``make formal`` run on a machine shared with other jobs, which
took 1 minute and 35 seconds in all and ended with ``6 passed, 0 failed``. The occ time is from a
later ``make formal-occ`` run, after compressed sessions joined the harness.

==========  =========================================  ====================  =======  ======
proof       unit and size                              engine                result   time
==========  =========================================  ====================  =======  ======
fifo4       ``wkl_fifo``, DEPTH 4, WIDTH 4             abc pdr               PASS     1 s
fifo5       ``wkl_fifo``, DEPTH 5, WIDTH 3             smtbmc yices, k = 2   PASS     under 1 s
fifo64      ``wkl_fifo``, DEPTH 64, WIDTH 45           smtbmc yices, k = 2   PASS     1 s
quiesce     ``wkl_quiesce``, one wrapper bit each way  abc pdr               PASS     under 1 s
occ         ``wkl_occ``, settle 1 to 3, L up to 3,     abc pdr               PASS     36 s
            LBIST and compressed sessions
cmp_push    ``wkl_cmp`` without the interval vote      abc pdr               PASS     8 s
==========  =========================================  ====================  =======  ======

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
make, including every abort. QUIESCE goes to HOLD only once ``acked`` is high, HOLD to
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
next pass's first shift pulse. The properties are checked at the gate enables and scan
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

Running
-------

``make formal`` runs the six proofs one after another, each with a time limit of 240
seconds, in ``build/formal/NAME`` with its log in ``build/formal/NAME.log``. It prints
``PASS NAME`` or ``FAIL NAME`` per proof and ends with ``N passed, N failed``. Only a
PASS in the proof's status file counts as a pass. A FAIL, an ERROR, an UNKNOWN, a time-out,
a missing ``.sby`` file or a missing ``sby`` fails the proof and the target. The tools
are SymbiYosys with Yosys and its built-in slang front end, yices and ``yosys-abc``.
