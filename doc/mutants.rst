Mutants
=======

A mutant is a deliberate one-line bug in the RTL. We keep 30 of them to check that the
unit tests catch real faults. They are test bugs and nothing more: each one is applied
only to a copy of the repository in the build folder, and the RTL has no switch for
them. ``dv/mutants.tsv`` holds every row with its file and line, the old and new text,
its class, the operator and the test that must catch it.

Drawing
-------

``scripts/draw_mutants.py`` picks the lines from every file in ``rtl/`` except the two
packages and the two tops (``wkl_lbist`` and ``wkl_lbist_insys``), so the wrappers are
included. A line is a candidate when at least one operator below applies to it. Module
headers, declarations, loop headers, case labels, generate conditions and elaboration
checks are never candidates, and neither is the ASAP7 branch of a wrapper, because no
simulation compiles it. A line whose text appears twice in its file is skipped too,
because the runner finds a line by its text.

A line is control logic when one of its identifiers has a control word as an
underscore-separated part. The words are state, phase, valid, enable, count, request,
acknowledge, start, abort, busy, pointer, timeout, pulse and the few others listed in
the script. Every other line is datapath. The RTL of the first draw had 341 control and
189 datapath candidates.

Each class is shuffled by ``shuf`` with a fixed random source (``yes wakatipu-control``
and ``yes wakatipu-datapath``). We take lines in the shuffled order until the class has
15, with at most two lines of one file per class so that the draw spreads over the
units. For each drawn line a Python generator seeded with ``wakatipu`` picks one of the
operators that apply, and then one place on the line.

========================  =======================================================
operator                  change
========================  =======================================================
swap == and !=            either way
swap && and ||            either way
swap & and |              either way, binary operators only
swap < and <=             either way, and the same for > and >=, never on a
                          nonblocking assignment
swap + and -              either way, outside an index or range
replace 1'b1 with 1'b0    either way
remove ! or ~             ``!valid`` becomes ``valid``
invert if condition       ``if (c) begin`` becomes ``if (!(c)) begin``
index + 1                 ``[i]`` becomes ``[i + 1]``
drop an XOR term          ``a ^ b`` becomes ``a``, and ``^=`` becomes ``=``
========================  =======================================================

The first draw was ``scripts/draw_mutants.py > dv/mutants.tsv`` on the RTL of that
commit, and the table was committed before any mutant was run. A later draw reads the table, skips every line it
already holds (including retired rows), counts the existing rows toward each file's
share and only appends. M31 was drawn that way::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-2 --first-id 31 \
     --control 0 --datapath 1 >> dv/mutants.tsv

Every unit that was drawn has a unit test, so every row names one and no row needs a
top-level test.

Running
-------

``scripts/run_mutants.py`` copies the tracked files of the repository into a folder of
its own for each mutant, replaces the one line whose text equals the row's old text,
and runs ``make test-NAME`` in the copy with the copy's own build folder and a
wall-clock limit of 300 s. Before the mutants it runs every named test once on an
unmutated copy, because a kill only means something when that test passes. Two runs go
at a time.

==========  ==============================================================================
outcome     meaning
==========  ==============================================================================
killed      the build finished and the test failed (a FAIL line, no PASS line, a non-zero
            exit, an assertion or the testbench's cycle watchdog)
survived    the test passed
not-run     the build failed, the old text was missing or not unique, the wall-clock limit
            was hit, or the unmutated test failed
==========  ==============================================================================

The runner prints one line per mutant, PASS for a kill and FAIL for anything else, and
ends with ``N passed, N failed``, so a not-run is never counted as a kill. The copies are
compiled without C++ optimization (``OPT_FAST``, ``OPT_SLOW`` and ``OPT_GLOBAL`` set to
``-O0``), which takes the ``unit_regs`` build from about 70 s to about 25 s. The
simulations take seconds either way, and the tests and their options are unchanged.

``make mutants`` runs every row. ``make test`` runs the test ``mutants``, which takes
every row except M22 (``MUTANT_EQUIVALENT`` in the Makefile). M22 survives and is waived
as equivalent on the written argument below, which is one of the two waivers allowed,
because no equivalence checker has been run on it.

Results
-------

All 15 control mutants are killed. Of the datapath rows, 14 are killed, M22 survives
and is waived as equivalent, and M17 left the table because it does not build.

====  ========================  ========  ========================  ========================  ==============
id    line                      class     operator                  test                      result
====  ========================  ========  ========================  ========================  ==============
M01   wkl_regs.sv:428           control   swap && and ||            unit_regs                 killed
M02   wkl_occ.sv:159            control   swap != and ==            unit_occ                  killed
M03   wkl_seq.sv:400            control   swap == and !=            unit_seq                  killed
M04   wkl_fifo.sv:48            control   invert if condition       unit_fifo_64x8            killed
M05   wkl_cmp_vote.sv:162       control   replace 1'b0 with 1'b1    unit_cmp                  killed
M06   wkl_occ.sv:355            control   swap == and !=            unit_occ                  killed
M07   wkl_cmp_vote.sv:146       control   replace 1'b1 with 1'b0    unit_cmp                  killed
M08   wkl_cmp.sv:195            control   invert if condition       unit_cmp                  killed
M09   wkl_quiesce.sv:179        control   swap == and !=            unit_quiesce              killed
M10   wkl_cmp.sv:117            control   swap == and !=            unit_cmp                  killed
M11   wkl_fifo.sv:43            control   swap && and ||            unit_fifo_64x8            killed
M12   wkl_regs.sv:430           control   swap == and !=            unit_regs                 killed
M13   wkl_seq_history.sv:133    control   swap + and -              unit_seq                  killed
M14   wkl_report.sv:141         control   remove !                  unit_regs                 killed
M15   wkl_seq_history.sv:86     control   swap && and ||            unit_seq                  killed
M16   wkl_regs.sv:526           datapath  swap - and +              unit_regs                 killed
M17   wkl_regs.sv:352           datapath  index + 1                 unit_regs                 does not build
M18   wkl_quiesce.sv:175        datapath  replace 1'b0 with 1'b1    unit_quiesce              killed
M19   wkl_apb.sv:84             datapath  swap && and ||            unit_regs                 killed
M20   wkl_cmp.sv:120            datapath  swap || and &&            unit_cmp                  killed
M21   wkl_pkg.sv:289            datapath  index + 1                 unit_cmp_directed_icarus  killed
M22   wkl_cmp_vote.sv:171       datapath  replace 1'b0 with 1'b1    unit_cmp                  equivalent
M23   wkl_report.sv:118         datapath  swap != and ==            unit_regs                 killed
M24   wkl_report.sv:119         datapath  swap == and !=            unit_regs                 killed
M25   wkl_pkg.sv:292            datapath  swap + and -              unit_cmp                  killed
M26   wkl_reset_sync.sv:17      datapath  invert if condition       unit_sync                 killed
M27   wkl_seq.sv:203            datapath  index + 1                 unit_seq                  killed
M28   wkl_quiesce.sv:85         datapath  replace 1'b0 with 1'b1    unit_quiesce              killed
M29   wkl_seq.sv:311            datapath  replace 1'b1 with 1'b0    unit_seq                  killed
M30   wkl_compactor.sv:43       datapath  index + 1                 unit_datapath             killed
M31   wkl_regs.sv:395           datapath  index + 1                 unit_regs                 killed
====  ========================  ========  ========================  ========================  ==============

The results come from these runs on the committed table::

   scripts/run_mutants.py --work build/mutants/full
   scripts/run_mutants.py M21 M22 M31 --work build/mutants/full
   make test-mutants

The first run covered M01 to M30 as first drawn and ended with ``27 passed, 3 failed``
in 458 s: M17 did not build, and M21 and M22 survived. The second ran M21 on its new
test, M22 again and the new M31 (``2 passed, 1 failed``, M22 surviving). The last is the
CI run of every row but M22, on a tree in which two lines of ``wkl_seq`` had moved down
by one (M03 and M29 were found by their text).

Retired rows and survivors
--------------------------

M17 changed ``protected_word_q[index]`` to ``protected_word_q[index + 1]`` in the reset
branch of the protected-word loop of ``wkl_regs`` (line 352). Verilator stops on
SELRANGE because the last word's index leaves the array, so the row never built. It
left the table, stays there behind a ``#`` so that no later draw takes the line again,
and M31 was drawn in its place.

M21 changes ``pairs[index]`` to ``pairs[index + 1]`` in the ``popcount16`` function of
the comparator. It survived ``unit_cmp`` and ``unit_cmp_directed``, because Verilator
wraps the out-of-range write to ``pairs[8]`` round to ``pairs[0]`` of this eight-entry
array, so the count comes out right. In the language, and after synthesis, that write
is lost and ``pairs[0]`` is never written, so clusters 14 and 15 drop out of every
count and an unknown value enters it. The four-state Icarus run of the directed
comparator test fails at once on an unknown output and wrong counts, so the row now
names ``unit_cmp_directed_icarus``. Note that a two-state Verilator test can't see an
index that runs off the end of a power-of-two array, so an ``index + 1`` mutant of that
kind needs a four-state test.

The comparator and its vote each had a copy of ``popcount16``, and the function has
since moved into the package. M21 and M25 keep their text and now name its lines there.
Both were run again after the move and are killed.

M22 changes the reset value of ``cmp_seq_vote.no_majority`` from 0 to 1, and it is
equivalent. The field has four readers: the comparator's vote-fail record and its
no-majority status, the history entry and no-majority bit in the sequencer, and the
comparator's bound checker. All of them qualify it with ``cmp_seq_vote.valid`` (the
history through ``vote_recorded``). ``valid`` resets to 0 and is set only on the edge
after ``state_q`` was ``VOTE_DECIDE``, and that same edge writes ``no_majority`` from
the vote. So no reader looks at the field between reset and its first write, and after
that both designs hold the same value in every cycle. This is a written argument, and
we ran neither eqy nor mcy on it.

CI
--

The test ``mutants`` in ``make test`` runs 29 rows and the nine unmutated baselines,
two at a time. It ended with ``29 passed, 0 failed`` in 506 s of wall time on a shared
eight-core machine, which is over the four minutes we aim for. The time goes into the C++ builds, about 10 s for a
small unit and 25 s to 45 s for the register file, sequencer, comparator and datapath.
