Mutants
=======

A mutant is a deliberate one-line bug in the RTL. We keep 30 of them over the units of
the in-system build, 8 more over the units that only the hybrid build has, and further
rows for each later addition (memory BIST and stored-pattern sessions), to check that
the tests catch real faults. They are test bugs and nothing more: each one is applied
only to a copy of the repository in the build folder, and the RTL has no switch for
them. ``dv/mutants.tsv`` holds every row with its file and line, the old and new text,
its class, the operator and the test that must catch it.

Drawing
-------

``scripts/draw_mutants.py`` picks the lines from every file in ``rtl/`` except the two
packages and the three tops (``wkl_lbist``, ``wkl_lbist_insys`` and
``wkl_lbist_hybrid``), so the wrappers are included. A line is a candidate when at least one operator below applies to it. Module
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

The hybrid build added four units, and rows M32 to M39 were drawn from them alone with
``--files``, which restricts the candidates to the named files of ``rtl/``::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-3 --first-id 32 \
     --control 4 --datapath 4 \
     --files wkl_decomp.sv wkl_tester_io.sv wkl_tap.sv wkl_tap_cdc.sv >> dv/mutants.tsv

The four files held 54 control and 56 datapath candidates, 110 of the 734 in ``rtl/``
at the time. Their share of 30 rows would be about five, so we drew the minimum of
eight, half of each class. The draw took four lines of ``wkl_decomp``, three of
``wkl_tap_cdc``, one of ``wkl_tap`` and none of ``wkl_tester_io``.

The memory BIST controller added four files, and rows M41 to M48 were drawn from them
alone, once its unit test passed::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-4 --first-id 41 \
     --control 4 --datapath 4 \
     --files wkl_mbist.sv wkl_mbist_march.sv wkl_mbist_log.sv wkl_mbist_chain.sv >> dv/mutants.tsv

The four files held 72 control and 109 datapath candidates, and we drew the same
minimum of eight, half of each class. The draw took three lines of ``wkl_mbist``, three
of ``wkl_mbist_log``, two of ``wkl_mbist_march`` and none of ``wkl_mbist_chain``. Every
row names ``unit_mbist``, the controller's unit test at two register stages.

The memory collar added one file, and rows M49 to M52 were drawn from it alone, once
its unit test passed::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-5 --first-id 49 \
     --control 4 --datapath 4 --files wkl_mbist_collar.sv >> dv/mutants.tsv

The file held 31 control and 52 datapath candidates. The script takes at most two lines
of one file per class, so the draw gave four rows, two of each class. Every row names
``unit_collar``, the collar's unit test with two spares.

Stored-pattern sessions added the fetch unit in four files, and rows M53 to M60 were
drawn from them alone, once its unit test passed::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-6 --first-id 53 \
     --control 4 --datapath 4 \
     --files wkl_fetch.sv wkl_fetch_drain.sv wkl_fetch_issue.sv wkl_fetch_check.sv >> dv/mutants.tsv

The four files held 127 control and 144 datapath candidates. The draw took three lines
of ``wkl_fetch_check``, three of ``wkl_fetch_drain``, one of ``wkl_fetch_issue`` and none
of ``wkl_fetch``. Every row names ``unit_fetch``, the unit's own test at the default
address width.

The same change touched the sequencer, the clock controller and the decompressor.
Rows M61 to M64 were drawn from only the lines of those files that are new or changed
since the commit before the change, which ``--changed-since`` selects from ``git
diff``::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-7 --first-id 61 \
     --control 2 --datapath 2 --per-file 3 --changed-since 1e0352f \
     --files wkl_seq.sv wkl_occ.sv wkl_decomp.sv >> dv/mutants.tsv

Those lines held 51 control and 31 datapath candidates. The existing rows already
fill the share of two lines per file and class in ``wkl_occ`` and ``wkl_decomp`` for
control, so the limit was raised to three for this draw. The draw took two lines of
``wkl_seq`` (one of each class), a control line of ``wkl_occ`` and a datapath line of
``wkl_decomp``. The script names the unit tests of these files, which drive
the stored-pattern inputs from their own models, so each row was given a stored-pattern
top-level test instead before the table was committed. The test was chosen from the
line's effect on a session: ``stored_smoke`` for M61 and M63, ``stored_error_response``
for M62, whose line decides the aborted result, and ``stored_latency_4000`` for M64,
whose line gates the word-available signal that a starved buffer clears.

Every unit that was drawn has a unit test, so every row up to M60 names one. ``wkl_decomp`` is
tested by ``unit_decomp``, and ``wkl_tap`` and ``wkl_tap_cdc`` by ``unit_tap_cdc``.
``wkl_tester_io`` has no unit test of its own, so the script names the hybrid top-level
test ``comp_patterns`` for it, which compares every channel word of five
configurations. The runner would run it the same way as a unit test, through
``make test-NAME``, which builds the hybrid harness first. No row names it yet, so that
path has not been run.

Running
-------

``scripts/run_mutants.py`` copies the tracked files of the repository into a folder of
its own for each mutant, replaces the one line whose text equals the row's old text,
and runs ``make test-NAME`` in the copy with the copy's own build folder and a
wall-clock limit of 300 s. The copy takes the working-tree contents of tracked files
only, so a new file that the Makefile includes or a test builds must be committed
first, or every run of the copy fails to build. Before the mutants it runs every named test once on an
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
``-O0``, and ``TB_CXX_OPT`` and ``TB_CXX_OPT_SLOW`` for a row whose test runs on the
top-level harness), which takes the ``unit_regs`` build from about 70 s to about 25 s.
The simulations take seconds either way, and the tests and their options are unchanged.

Every copy compiles through ccache when the machine has it, with the cache in the build
folder of the make run that started the runner. The copies sit side by side in the
work folder, and the runner sets ccache's base directory to that folder, so a source
file has the same relative path in every copy and a hit in one serves the others. The
unmutated copy of a test compiles the Verilator runtime and every generated file once,
and each mutant of that test then recompiles only the few generated files that its
changed line alters. In a trial on ``unit_regs`` a mutant's build went from about 120 s
to about 19 s of wall time on two cores of a loaded machine.

``make mutants`` runs every row, and ``make test-mutants`` every row except M22 and
M40 (``MUTANT_EQUIVALENT`` in the Makefile). Both survive and are waived as equivalent
on the written arguments below, which are the two waivers allowed, because no
equivalence checker has been run on them. ``make test`` runs the same rows split by the
test they name, as one test ``mutants_NAME`` for each (``mutants_unit_regs`` runs the
eight ``unit_regs`` rows), with its own unmutated run and its own work folder in
``build/mutants/ci/``. The split keeps each test well inside the 900 s limit that
``make test`` sets for one test, which all the rows together overran on two cores.
Within ``make test`` each ``mutants_NAME`` runs its copies one at a time, so that the
unmutated copy fills the compiler cache before the first mutant builds. ``make mutants``
and ``make test-mutants`` still run two at a time.

Results
-------

Of the 30 rows of the in-system units, all 15 control rows are killed. Of the datapath
rows, 14 are killed, M22 survives and is waived as equivalent, and M17 left the table
because it does not build. Of the rows of the hybrid units, M33 to M39 are killed, M32
left the table because it does not build, and M40, drawn in its place, survives and is
waived as equivalent. The rows of the memory BIST controller and collar are all
killed, and so are the twelve rows of stored-pattern sessions, M56 and M63 by tests that
were added after they survived. The line column gives each row's line in the
RTL of the last run, where the runner found it by its text.

====  ========================  ========  ========================  ============================  ===============
id    line                      class     operator                  test                          result
====  ========================  ========  ========================  ============================  ===============
M01   wkl_regs.sv:320           control   swap && and ||            unit_regs                     killed
M02   wkl_occ.sv:238            control   swap != and ==            unit_occ                      killed
M03   wkl_seq.sv:545            control   swap == and !=            unit_seq                      killed
M04   wkl_fifo.sv:48            control   invert if condition       unit_fifo_64x8                killed
M05   wkl_cmp_vote.sv:146       control   replace 1'b0 with 1'b1    unit_cmp                      killed
M06   wkl_occ.sv:630            control   swap == and !=            unit_occ                      killed
M07   wkl_cmp_vote.sv:130       control   replace 1'b1 with 1'b0    unit_cmp                      killed
M08   wkl_cmp.sv:183            control   invert if condition       unit_cmp                      killed
M09   wkl_quiesce.sv:248        control   swap == and !=            unit_quiesce                  killed
M10   wkl_cmp.sv:105            control   swap == and !=            unit_cmp                      killed
M11   wkl_fifo.sv:43            control   swap && and ||            unit_fifo_64x8                killed
M12   wkl_regs.sv:322           control   swap == and !=            unit_regs                     killed
M13   wkl_seq_history.sv:135    control   swap + and -              unit_seq                      killed
M14   wkl_report.sv:218         control   remove !                  unit_regs                     killed
M15   wkl_seq_history.sv:88     control   swap && and ||            unit_seq                      killed
M16   wkl_regs.sv:509           datapath  swap - and +              unit_regs                     killed
M17   wkl_regs.sv:352           datapath  index + 1                 unit_regs                     does not build
M18   wkl_quiesce.sv:244        datapath  replace 1'b0 with 1'b1    unit_quiesce                  killed
M19   wkl_apb.sv:100            datapath  swap && and ||            unit_regs                     killed
M20   wkl_cmp.sv:108            datapath  swap || and &&            unit_cmp                      killed
M21   wkl_pkg.sv:435            datapath  index + 1                 unit_cmp_directed_icarus      killed
M22   wkl_cmp_vote.sv:155       datapath  replace 1'b0 with 1'b1    unit_cmp                      equivalent
M23   wkl_report.sv:183         datapath  swap != and ==            unit_regs                     killed
M24   wkl_report.sv:184         datapath  swap == and !=            unit_regs                     killed
M25   wkl_pkg.sv:438            datapath  swap + and -              unit_cmp                      killed
M26   wkl_reset_sync.sv:17      datapath  invert if condition       unit_sync                     killed
M27   wkl_seq.sv:317            datapath  index + 1                 unit_seq                      killed
M28   wkl_quiesce.sv:98         datapath  replace 1'b0 with 1'b1    unit_quiesce                  killed
M29   wkl_seq_check.sv:131      datapath  replace 1'b1 with 1'b0    unit_seq                      killed
M30   wkl_compactor.sv:43       datapath  index + 1                 unit_datapath                 killed
M31   wkl_regs_config.sv:422    datapath  index + 1                 unit_regs                     killed
M32   wkl_decomp.sv:169         control   index + 1                 unit_decomp                   does not build
M33   wkl_tap_cdc.sv:113        control   replace 1'b1 with 1'b0    unit_tap_cdc                  killed
M34   wkl_decomp.sv:235         control   swap && and ||            unit_decomp                   killed
M35   wkl_tap_cdc.sv:161        control   replace 1'b1 with 1'b0    unit_tap_cdc_ack_reset        killed
M36   wkl_decomp.sv:156         datapath  swap && and ||            unit_decomp                   killed
M37   wkl_decomp.sv:146         datapath  invert if condition       unit_decomp                   killed
M38   wkl_tap_cdc.sv:282        datapath  invert if condition       unit_tap_cdc                  killed
M39   wkl_tap.sv:123            datapath  invert if condition       unit_tap_cdc                  killed
M40   wkl_decomp.sv:78          control   swap && and ||            unit_decomp                   equivalent
M41   wkl_mbist_log.sv:294      control   swap + and -              unit_mbist                    killed
M42   wkl_mbist_march.sv:178    control   invert if condition       unit_mbist                    killed
M43   wkl_mbist.sv:148          control   invert if condition       unit_mbist                    killed
M44   wkl_mbist_log.sv:370      control   replace 1'b0 with 1'b1    unit_mbist                    killed
M45   wkl_mbist.sv:142          datapath  replace 1'b0 with 1'b1    unit_mbist                    killed
M46   wkl_mbist.sv:356          datapath  swap == and !=            unit_mbist                    killed
M47   wkl_mbist_march.sv:158    datapath  invert if condition       unit_mbist                    killed
M48   wkl_mbist_log.sv:269      datapath  index + 1                 unit_mbist                    killed
M49   wkl_mbist_collar.sv:469   control   replace 1'b0 with 1'b1    unit_collar                   killed
M50   wkl_mbist_collar.sv:156   control   replace 1'b0 with 1'b1    unit_collar                   killed
M51   wkl_mbist_collar.sv:280   datapath  replace 1'b0 with 1'b1    unit_collar_icarus            killed
M52   wkl_mbist_collar.sv:561   datapath  index + 1                 unit_collar                   killed
M53   wkl_fetch_issue.sv:205    control   swap + and -              unit_fetch                    killed
M54   wkl_fetch_check.sv:530    control   drop an XOR term          unit_fetch                    killed
M55   wkl_fetch_drain.sv:195    control   replace 1'b0 with 1'b1    unit_fetch                    killed
M56   wkl_fetch_check.sv:558    control   replace 1'b0 with 1'b1    unit_fetch                    killed
M57   wkl_fetch_drain.sv:165    datapath  swap && and ||            unit_fetch                    killed
M58   wkl_fetch_check.sv:435    datapath  index + 1                 unit_fetch                    killed
M59   wkl_fetch_check.sv:483    datapath  swap != and ==            unit_fetch                    killed
M60   wkl_fetch_drain.sv:166    datapath  swap + and -              unit_fetch                    killed
M61   wkl_occ.sv:567            control   swap == and !=            stored_smoke                  killed
M62   wkl_seq.sv:650            control   swap || and &&            stored_error_response         killed
M63   wkl_seq.sv:485            datapath  invert if condition       stored_fill_phase_full        killed
M64   wkl_decomp.sv:126         datapath  swap && and ||            stored_latency_4000           killed
====  ========================  ========  ========================  ============================  ===============

M51 sets the reset value of the collar's registered spare match, which selects the
spare word for the functional read data one cycle after a read. It survived
``unit_collar``, the test it was drawn with, because that test only reads data in the
cycle after a read. ``unit_collar_icarus`` starts the collar from unknown values and
checks that every output is known after reset, and it catches M51 (the read data is
unknown in the third cycle), so the row names that test.
Rows M49 to M52 were run with ``scripts/run_mutants.py M49 M50 M51 M52``.

The results of the in-system rows come from these runs on the committed table::

   scripts/run_mutants.py --work build/mutants/full
   scripts/run_mutants.py M21 M22 M31 --work build/mutants/full
   make test-mutants

The first run covered M01 to M30 as first drawn and ended with ``27 passed, 3 failed``
in 458 s: M17 did not build, and M21 and M22 survived. The second ran M21 on its new
test, M22 again and the new M31 (``2 passed, 1 failed``, M22 surviving). The last is the
CI run of every row but M22.

After the hybrid build changed most of the units, every one of these rows still found
its old text exactly once, so none left the table, and a run of the 30 live rows from
M01 to M31 on the RTL of the hybrid build ended with ``29 passed, 1 failed`` in 238 s, M22 surviving as
before.

When the APB slave gained its wait state, the error gate that M19 mutates moved from
the pin, ``assign apb_pslverr = apb_access && regs_apb_rsp.error;``, into the response
flop, ``apb_pslverr_q <= apb_serve_q && regs_apb_rsp.error;``. The row follows the line
with the same fault (``&&`` to ``||``) and its new text, and it is killed by
``unit_regs`` in 20 s::

   scripts/run_mutants.py --jobs 1 --timeout 300 --work build/mutants/m19 M19

The register unit test changed with it, and ``make test-mutants_unit_regs`` then killed
all eight rows that name ``unit_regs`` (``8 passed, 0 failed`` in 244 s).

The hybrid rows were run on a clone of the commit that added them::

   scripts/run_mutants.py M32 M33 M34 M35 M36 M37 M38 M39 --work build/mutants/new
   scripts/run_mutants.py M33 M35 --work build/mutants/rerun

The first run ended with ``5 passed, 3 failed`` in 313 s. M32 did not build, M35
survived, and M33 hit the wall-clock limit, which is no kill. The testbench of
``unit_tap_cdc`` checks every access and fails at its end, and its watchdog stopped a
hung run only at 100 ms of simulated time, which the unoptimized copy does not reach
in 300 s. A passing run ends by 6 ms, so the watchdog now stops at 20 ms. In the
second run, with that change, M33 is killed in 76 s by the testbench's failed checks
and its watchdog, and M35 survives again (``1 passed, 1 failed``).

The controller's rows were run on the commit that added them::

   scripts/run_mutants.py --jobs 1 --timeout 300 --work build/mutants/mbist M41 M42 M43 M44 M45 M46 M47 M48
   scripts/run_mutants.py --jobs 1 --timeout 300 --work build/mutants/m45 M45

The first run ended with ``7 passed, 1 failed`` in 291 s, M45 surviving. M45 changes the
reset value of the controller's aborted flag from 0 to 1. Every start writes the flag
before the outcome reads it, so no output of the unit differs, but the flag then claims
an abort that never happened. The controller's bound checker now asserts that the flag
is set exactly when a discard of the current session was sent, and the second run killed
M45 through that assertion.
A last run of all eight on the final controller and unit test, with ``--work
build/mutants/final2``, ended with ``8 passed, 0 failed`` in 201 s, and the table gives
the lines of that run.

The rows of stored-pattern sessions were run on the commit that added them, then M56
and M63 each on its new test, and then all twelve on the final table::

   scripts/run_mutants.py --jobs 1 --timeout 600 --work build/mutants/fetch M53 M54 M55 M56 M57 M58 M59 M60 M61 M62 M63 M64
   scripts/run_mutants.py --jobs 1 --timeout 600 --work build/mutants/m56 M56
   scripts/run_mutants.py --jobs 1 --timeout 600 --work build/mutants/m63 M63
   scripts/run_mutants.py --jobs 1 --timeout 600 --work build/mutants/final M53 M54 M55 M56 M57 M58 M59 M60 M61 M62 M63 M64

The first run ended with ``10 passed, 2 failed`` in 681 s, M56 surviving ``unit_fetch``
and M63 surviving ``stored_smoke``. Every kill of ``unit_fetch`` was a failed check of
the test or an assertion of the fetch unit's checker, and none was a watchdog or a
time-out. M61 was caught by an assertion of the decompressor's checker, M62 by one of
the sequencer's checker, and M64 by a wrong session result. The second and third runs
killed M56 (17 s) and M63 (88 s). The last run, with both new tests in place, ended
with ``12 passed, 0 failed`` in 875 s, and the table gives the lines of that run.
The runs used a wall-clock limit of 600 s instead of the 300 s of ``make test``, and the
longest copy took 109 s.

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

M32 changed ``entry_q[entry]`` to ``entry_q[entry + 1]`` in the mask-entry loop of
``wkl_decomp`` (line 169). Verilator stops on SELRANGE because the last entry's index
leaves the four-entry array, so the row never built. It stays behind a ``#`` like M17,
and M40 was drawn in its place::

   scripts/draw_mutants.py --table dv/mutants.tsv --seed wakatipu-4 --first-id 40 \
     --control 1 --datapath 0 \
     --files wkl_decomp.sv wkl_tester_io.sv wkl_tap.sv wkl_tap_cdc.sv >> dv/mutants.tsv

M35 changes ``orphan_ack_q <= 1'b1`` to ``orphan_ack_q <= 1'b0`` in ``wkl_tap_cdc``
(line 129). It survived ``unit_tap_cdc``, whose testbench never holds ``trst_n`` low
while the acknowledge arrives. The top-level test ``tap_trst_long_after_update`` does
that, and it killed M35 in 47 s::

   scripts/run_mutants.py M35 M40

A later change to the crossing added falling-edge orphan flags, which cover a TAP reset
in the high phase of ``tck``. ``tap_trst_long_after_update`` holds ``trst_n`` low
across whole phases, so both flags see it, and M35 survived that test (239 s). It
still changes the outcome of a ``trst_n`` that falls in the low phase just before the
acknowledge is taken, which ``unit_tap_cdc_ack_reset`` sweeps, and that test is the
row's test now. It killed M35 in 45 s::

   scripts/run_mutants.py --work build/mutants/m35 M35

M40 changes ``sync_seen_q && !active`` to ``sync_seen_q || !active`` in the enable of
the start-word flag in ``wkl_decomp`` (line 78), and it is equivalent in the block. The
two designs differ only on an edge where the flag is set, the session is active and no
start word matches. There the mutant clears the flag, which blocks a second match, one
session early. The flag is read only by the match, and the match needs the SYNC phase.
The sequencer leaves SYNC on the very edge that ends the ``decomp_synced`` pulse (to
SHIFT, or to RESTORE on an abort, as the sequencer's bound checker asserts), and a
session enters SYNC once, so no match is looked for while the mutant's flag differs.
Between sessions both designs clear the flag. The unit test drives the phase from its
own model of the sequencer, which follows the same rule, so no test can tell the two
apart. This is a written argument, and we ran neither eqy nor mcy on it.

M56 changes the reset value of the fetch unit's trailer-done flag from 0 to 1. Every
stored-pattern start clears the flag, and both readers in the sequencer's golden check
qualify it with the sequencer's stored-pattern flag, which the same start sets on the
same edge. So no session of the block sees the difference, and no test of the unit's
sessions did. The unit's port
list gives ``fetch_seq_trailer_done`` as a level that says the trailer CRC has been
compared, which can't be true after a reset. The new unit test
``fetch_levels_after_reset`` checks every session level of the unit for eight cycles
after the power-on reset and after a core reset that follows a complete session, and it
kills M56 through the trailer-done level.

M63 inverts the condition that ends FILL, so a session leaves FILL for SHIFT on the
first edge without the first period's begin. The clock controller still starts pass 0 on
the fill level, so every word, signature and result is unchanged and ``stored_smoke``
passes. Only ``STATUS.PHASE`` differs, since it shows SHIFT while the buffer fills. The
new top-level test ``stored_fill_phase_full`` reads ``STATUS.PHASE`` through APB during
a session at a memory latency of 1,024 and fails when SHIFT shows before 113 image words
have come back (section "Phases of a stored-pattern session" of the interface
specification). M63 showed SHIFT with 16 of 410 words returned, and the row now names
that test. ``stored_fill_phase_image_end`` checks the other end of FILL, with an image
smaller than the buffer.

CI
--

``make test`` runs every live row but M22 and M40, 60 rows, as the twenty tests
``mutants_NAME``, each with its own unmutated run. The rows of stored-pattern sessions
add ``mutants_unit_fetch`` and four tests that build the in-system harness
(``mutants_stored_smoke``, ``mutants_stored_error_response``,
``mutants_stored_latency_4000`` and ``mutants_stored_fill_phase_full``). In the runs
above each unmutated top-level copy took 68 s to 92 s and each mutant copy 67 s to
101 s, so every one of them stays inside the 300 s limit of a copy in ``make test``,
but they have not yet run inside ``make test``. The figures below are from the run
before the controller's eight rows joined as ``mutants_unit_mbist``, whose unmutated run
and eight copies took 201 s on one core in the last run above. In the run of ``.ci/run`` on two
cores of a loaded eight-core machine that the README gives, all twelve passed and took
1,414 s together, two tests at a time among the other tests. The longest were
``mutants_tap_trst_long_after_update`` (282 s), whose two copies build the hybrid
harness, ``mutants_unit_cmp`` (248 s) and ``mutants_unit_tap_cdc`` (222 s). On the
same two cores the single test ``mutants`` that came before the split ran into the 900 s
limit of ``make test``, both without the compiler cache and with it. With the cache its
unmutated runs alone took about nine minutes.
