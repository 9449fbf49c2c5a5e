Mutation testing
================

Mutation testing measures whether the unit tests notice a real fault in the
RTL. A mutant is a deliberate one-line fault, such as ``==`` turned into
``!=``. Every row of the mutant table is such a deliberate test bug. It is
applied to a copy of ``rtl/`` in the build folder and is never a switch in
the product sources. Each mutant is run against one test, which should fail.
A mutant that the test does not notice is a survivor, and points at a gap in
the tests.

The mutants are kept in ``dv/mutants/mutants.tsv``. ``dv/mutants/draw.py``
writes the rows and ``dv/mutants/run.py`` runs them. The first draw made 30
rows across the units, half of them in control logic and half in the
datapath. Rows m001, m005, m011, m012, m016 and m027 have left the table because
their lines are gone. A second draw added m036 to m050 over the files that
had changed since the first, so the table holds 44 rows, 22 in control logic
and 22 in the datapath.

Drawing the table
-----------------

The draw reads the unit files of ``rtl/bsr_200g.f``. The library files in
``rtl/lib`` are left out unless you pass ``--include-lib``. Comments, port and
parameter declarations, ``for`` headers and code inside ``ifdef`` blocks are
never mutated.

A line is a candidate when at least one operator of the list below applies to
it. Every place where an operator applies is classed as control or data. It
is control when it lies in the condition of an ``if`` or ``case``, in the
condition of a ternary, or in an assignment to a control signal. Control
signals are found by name (state, valid, ready, enable, write enable, counters,
pointers, credits, grants, full and empty flags and the like). Every other
place is data.

The candidate lines are sorted and shuffled once by ``shuf`` with
``--random-source`` set to a SHAKE-256 stream of the seed (``bsr-mutants-1``
unless you pass ``--seed``), so the same sources and seed always give the same
table. The draw then walks the shuffled lines and takes each line for control
while fewer than 15 control rows are in the table, and for data otherwise,
until both halves are full. The operator of a row is picked among those that
apply to the line in its class, by a hash of the seed, the file and the line
text. The leftmost place of that operator is mutated.

=================  ================================================
Operator           Fault
=================  ================================================
eq_to_ne           ``==`` becomes ``!=``
ne_to_eq           ``!=`` becomes ``==``
lt_to_le           ``<`` becomes ``<=``
le_to_lt           ``<=`` inside parentheses becomes ``<``
gt_to_ge           ``>`` becomes ``>=``
ge_to_gt           ``>=`` becomes ``>``
and_to_or          ``&&`` becomes ``||``
or_to_and          ``||`` becomes ``&&``
inc_to_two         ``+ 1`` becomes ``+ 2`` (also ``1'b1`` and ``N'd1``)
dec_to_two         ``- 1`` becomes ``- 2`` (also ``1'b1`` and ``N'd1``)
drop_not           a unary ``!`` or ``~`` is removed
flip_bit           ``1'b1`` and ``1'b0`` are swapped in an assignment
index_off          a constant bit index ``[N]`` becomes ``[N-1]``
                   (``[0]`` becomes ``[1]``)
bitand_to_bitor    a binary ``&`` becomes ``|``
bitor_to_bitand    a binary ``|`` becomes ``&``
=================  ================================================

Each row names the test that should catch it. The test is picked by unit from
the map ``UNIT_TESTS`` in ``draw.py``, which gives a pattern on the names of
``dv/tests.list``. The first matching row is used. A unit without a matching
test stops the draw.

To draw the table, run this from the top of the repository::

    python3 dv/mutants/draw.py

``--total`` sets the size that the two halves fill up to, and ``--skip``
leaves named files out. The second draw was made with::

    python3 dv/mutants/draw.py --total 44 --skip rtl/bsr_resp_rd.v,rtl/bsr_resp_rx.v,rtl/bsr_qpc.v,rtl/bsr_req_comp.v,rtl/bsr_req_comp_out.v

The skipped files were being changed on other branches at the time, and a
row on them would soon have lost its line.

The table must be committed before any mutant is run. When the table already
exists, a draw only appends rows with new ids until both halves are full
again. It skips lines whose text is already in the table and never changes a
row.

The table
---------

The table is tab-separated, with a comment header that marks every row as a
deliberate test bug.

=========  ================================================================
Column     Meaning
=========  ================================================================
id         Row name (``m001``), numbered on from the highest id in the table
unit       Unit the file belongs to (``dma``, ``resp_rx``)
file       RTL file, relative to the top of the repository
line       Line number in the file
kind       ``control`` or ``data``
operator   Operator from the list above
old        Whole original line
new        Whole mutated line
test       Row name in ``dv/tests.list`` that should catch the mutant
status     ``not run``, ``killed``, ``survived``, ``equivalent`` or ``waived``
note       Reason for ``equivalent`` or ``waived``, otherwise empty
=========  ================================================================

A row is taken out of the table only when its mutant does not build or its
line is gone. You then run the draw again to add a replacement.

Running the mutants
-------------------

Only the rows of enabled units are run. The units are listed in
``dv/mutants/units.list``, and a unit is added there in the change where its
own tests first pass. To run them::

    make mutants

or, with a table or unit list of your own::

    python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --jobs 8
    python3 dv/mutants/run.py --units dma,csr --ids m004,m017

The runner first runs every needed test on an unchanged copy of ``rtl/``. If
one of them fails, no mutant is run and the run fails. The passing times set
each test's wall-clock limit for its mutants, which is 20 times the baseline
time, at least 60 s and at most the test's own ``timeout=``.

Each mutant is run in ``build/mutants/run/<id>``. The runner copies ``rtl/``
there, checks that the line still reads exactly as the ``old`` column and
replaces it by ``new``. It then writes a file list that names the copy in
place of ``rtl/`` and runs the test through ``tools/sim.sh`` with the seed,
plusargs and random start values of its row in ``dv/tests.list``. The mutants
run in parallel, on as many jobs as there are processors unless you pass
``--jobs``. One line is printed for each mutant as it finishes, followed by a
summary and a closing ``N passed, N failed`` line.

=============  ===============================================================
Verdict        Condition
=============  ===============================================================
killed         The test failed with an ``ERROR`` or ``FATAL`` line or a
               ``TEST FAILED`` line. This covers checks, assertions and the
               testbench's own cycle watchdog.
survived       The test passed.
time-out       The wall-clock limit was reached.
no build       The simulator reported a compile or elaboration error.
line gone      The line no longer matches the ``old`` column.
error          The test failed without any of the lines above, for example
               when the simulator crashed.
=============  ===============================================================

A row whose line has moved within its file, with its text unchanged, keeps
its mutant. ``python3 dv/mutants/draw.py --relocate`` renumbers such rows and
names every row whose text is gone from its file or stands on more than one
line. A row whose text is gone is taken out, and a later draw adds its
replacement. A row whose text stands on several lines has not lost its line,
so you place it by hand, by comparing the file with the version it was drawn
from. m007 and m013 were placed this way. They stand at lines 476 and 474
of ``bsr_qpc_decide.v``, on ``local_push = 1'b1;`` and ``local_done = 1'b1;``
of the branch taken when the owner queue has room (``local_owner_room``),
which is where the first draw put them in the wait file before the split.

Only ``killed`` counts as a catch. A build error, a wall-clock time-out and a
simulator crash are never a kill. The run fails when any enabled row ends in
anything other than ``killed``, ``equivalent`` or ``waived``. It also fails
when more than two rows are waived, when a waived or equivalent row has no
note, or when a row names a test that is not in ``dv/tests.list``.

``--update`` writes ``killed`` and ``survived`` back into the status column.
Rows marked ``equivalent`` or ``waived`` are left as they are.

Handling survivors
------------------

A survivor must be dealt with in one of three ways:

* Add or extend a test that fails on the mutant, and change the row's
  ``test`` column to it. Never make the design weaker so that a fault gets
  caught.
* Show that the mutant is equivalent to the original. Set the status to
  ``equivalent`` and explain in the note why the change cannot be seen. Every
  run proves such a row again with eqy, with the module of the row's file as
  top, the original ``rtl/`` as gold and the mutated copy as gate. A proof
  that fails or does not finish within 30 minutes fails the run.
* Waive it, with the reason in the note. At most two rows can be waived.

Until one of these is done, a survivor stays in the table with the status
``survived`` and a note, and the same row is listed in the known issues. The
runner reports such a row as a known survivor, which does not fail the run,
while any row recorded as ``killed`` that survives does.

A time-out usually means that the test has no cycle watchdog for the hang
that the mutant causes. Add the watchdog to the testbench so that the mutant
is killed.

Note that an eqy proof reads the whole build and can take several minutes,
even for a small module.

Results
-------

The whole table was last run with ``/usr/bin/time -v make mutants JOBS=2``
on commit 37274ec, while other jobs held the machine at a load of 60 to 70.
All 44 rows belong to enabled units. 42 were run and killed, and the 2
waived rows (m009 and m039) were not run. No row survived, timed out, failed
to build or lost its line. The run took 18 min 59 s of wall time and 964 s
of CPU time. The baselines took the first 7 min 49 s, most of it the
top-level row ``top_rec_cq_hold_200g`` (402 s), and the 42 mutants the other
11 min 10 s, of which m020 on the same row took 607 s. The same run on
commits 72d158a and 609a6cb gave the same result in 10 min 13 s and
18 min 46 s, at loads near 40 and 70.

Every row whose line moved in the last renumbering (m007, m008, m010, m013,
m015, m020, m024, m030, m032, m034 and m035) was checked against the file.
Each old text stands on exactly one line of its file, except for m007 and
m013, which were placed by hand as described above.

The rows below needed more than their unit's default test.

=====  ===========================  ====================================================
Row    Test                         Handling
=====  ===========================  ====================================================
m020   ``top_rec_cq_hold_200g``     New top-level test. The requester's completion
                                    requests fill the completion engine's input queue
                                    while the responder's stays empty.
m023   ``qpc_stall_match_net``      New unit case. Its old test no longer stalls the
                                    lookup lane, because the local lane now sends
                                    items back instead.
m038   ``req_tx_rewind_prefetch``   Existing row that rewinds into a prefetched
                                    payload.
m043   ``resp_random``              New assertion in ``bsr_resp_rx_park_checker``:
                                    a wait is offered only for a context that holds
                                    items.
m044   ``req_comp_read_pair``       Existing row with Reads of several responses.
m045   ``resp_access``              Existing row with invalid requests on Sends.
m047   ``req_tx_mixed_400g``        The branch is taken only with the 400G data width.
m050   ``cc_pace_s1``               The pacing bench now fails when a session end
                                    that the unit took never leaves it.
m009   none                         Waived. The proof ``resp_rx_srq`` shows that the
                                    forced SRQ write stores the word already held.
m039   none                         Waived after reading the code. The changed default
                                    applies only when no request is issued.
=====  ===========================  ====================================================

The notes of the two waived rows give the full reasons, and both are listed
in the known issues.
