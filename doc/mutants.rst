Mutant testing
==============

We measure the unit tests by the bugs they catch. A mutant is a deliberate
test bug: one line of RTL changed in a copy of ``rtl/`` under
``build/mutants/<id>``, never in the product. Each mutant is run against the
fastest test of the CI set that contains its file, and a test that still
passes has a gap unless the change cannot be seen from outside.

The mutant table ``dv/mutants/table.tsv`` holds 98 rows. Every RTL file with
logic holds at least two of them, with a control and a datapath row where the
file has lines of both classes. Interfaces, packages, the generated tables
and the tops of the decoder core (``hps_scl``) and the search controller
(``hps_srch``), which only connect their parts, hold none. The chip top
``hps_top`` holds rows, because it maps the streams onto the flat AXI ports
and no unit test reaches those lines. Every row gives the unit, the class,
the file and line, the old and the new text of the line, the test and the
result. Rows are committed before they run.

Drawing the sites
-----------------

``dv/mutants/draw.sh`` lists the candidate lines of the RTL, draws from them
with ``shuf`` and gives each drawn line a fault from a fixed list of
operators. It writes the rows to a file of its own (``make mutants-draw``
writes ``build/mutants/draw.tsv``) and never touches the table.

- A candidate is a one-line assignment (with or without ``assign``, case
  items included) or a one-line ``if`` condition in ``rtl/hps_top.sv``,
  ``rtl/common``, ``rtl/gen``, ``rtl/rx`` or ``rtl/ctl``. Declarations, loop
  headers, lines with a comment, lines inside ```ifdef`` (the RAM macros), the
  generated tables and lines that the table already holds are left out.
- A line is control logic when its file is in ``rtl/ctl`` or when it names
  valid, ready, state, phase, count, kill, status, flush, ptr, busy, done,
  start, req, grant, tag, addr, full, empty or rst. Every other line is
  datapath. The match is on substrings, so ``first`` and ``stage`` count as
  control.
- Each class is shuffled with ``shuf --random-source=<(yes 20261220)``, so
  a draw repeats exactly on the same RTL, table and arguments.
- With ``-f ROWS`` the draw tops up every file named on the command line to
  ROWS rows of the table, taking first the class that the file holds fewer
  rows of. A file that then still has no row of a class that it has lines
  of gets one. An argument ``FILE:FIRST-LAST`` makes a group of its own of
  those lines, and a row in the range counts for the range, not the file.
- ``-x REGEX`` leaves out the lines that match.
- Without ``-f`` the draw takes one control and one datapath line in turn
  until each class holds half the rows (``draw.sh FILE ROWS``, 10 rows by
  default), with at most three rows in a unit. New ids follow the last id of
  the table.

The test of a row is the unit test of its file. The single-port RAM wrapper
runs in the LLR buffer test and the two-port one in the slot sequencer test,
which are the fastest tests that hold them. ``hps_top`` and the reset stage
``hps_reset_stage`` have no unit test, so their rows run the top-level test
``regs`` (11 s, the fastest top-level line).

Rows m01 to m30 were drawn by an earlier version of the script, which parsed
multi-line statements and checked that each fault builds. Rows m09, m13,
m16 and m26 left the table because their lines are gone, and m31 to m34
took their place. The later rows were drawn per file.

- m35 to m77 were drawn with ``-f 2 -x rst_n`` from every file but the
  decoder core's glue (``hps_scl``, ``hps_scl_path``, ``hps_scl_pe``,
  ``hps_scl_ctrl``, ``hps_scl_result``, ``hps_scl_seq``, ``hps_scl_ps``) and
  the hit memory ``hps_srch_hits``, which were being reworked, and without
  lines that name ``rst_n``, whose reset distribution was changing.
- m78 and m79 gave the DCI preparation and the encoder their first control
  rows, after the rule of both classes was added.
- m49 left the table because its fault does not build (``'0`` for an enum
  value), and m80 was drawn for the job queue in its place.
- When the reset distribution, the hit-record search and the decoder core
  were reworked, nine rows moved to the new lines of their identical text. m02, m25, m28, m63 and m71 left the
  table, because their lines were rewritten.
- m81 to m103 were drawn with ``-f 2`` from every file with logic, with the full
  metrics and metric stop of ``hps_scl_path`` (lines 89 to 123) and its fork
  engine (lines 144 to 260) as groups of their own. They fill the files
  left out before, the new reset stage and the files that had lost a row.
- m92 left the table because its fault does not build (a cast to a negative
  width), and m104 was drawn for the path state in its place.
- m106 to m110 were drawn with ``-f 2`` from the lines of ``hps_srch_table``
  that changed when the head of the dispatch order was put in flops, in
  three groups, by the line numbers of the draw: the outputs of the held
  head (lines 213 to 220), the limit of the dispatch FIFO (line 249) and the
  loading of the head (lines 261 to 309). m15 and m31 of the same file moved
  to their new line numbers.

Fault operators
---------------

Row mN tries the operators from position (N - 1) mod 7 onwards, wrapping
round, and takes the first one that changes the line. An operator looks only
at the right-hand side of an assignment or the condition of an ``if``, and it
changes the first match there.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - operator
     - change
   * - eq
     - swap ``==`` and ``!=``
   * - rel
     - swap ``<`` and ``<=``, or ``>`` and ``>=``
   * - and
     - replace ``&&`` with ``||``
   * - not
     - invert the condition of an ``if`` with ``!``, or drop a ``!``
   * - add
     - replace a binary ``+`` with ``-``, or ``-`` with ``+``
   * - const
     - swap ``'0`` and ``'1``, or ``1'b0`` and ``1'b1``
   * - stuck
     - tie the right-hand side of an assignment to ``'0``, unless it is zero
       already or a single named constant (an enum value does not take
       ``'0``)

The first draw also had operators that bump a constant, swap the arms of
``?:`` and drop an ``||`` term, and its rows keep them.

Running the mutants
-------------------

``make mutants`` runs every row, and ``make mutants ID=m07`` runs one.
``dv/mutants/run.sh`` copies ``rtl/`` and ``dv/`` to ``build/mutants/<id>``,
applies the change and runs the row's test from ``dv/tests/ci.txt`` in the
team's simulator with the test's seed and plusargs, from a random start state
of the unit, ``JOBS`` rows at a time (eight by default). A test named
``top_NAME`` is the top-level line NAME of the list. Every test first runs
once on an unchanged copy, and its rows cannot run unless it passes there.

- The old text must occur exactly once on the row's line, or the row cannot
  run. The script then prints where the text is now, and a line that has
  moved gets its new number in the table.
- The copy is built before the run. A build error is not a kill.
- A row is killed when its test fails by the rule of the test runner: a
  failed check, a bound assertion or the testbench's watchdog. A run that
  passes the 300 s wall-clock limit is not a kill either.
- The script prints one line per row with the wall time of its run in the
  simulator, the sum of those times and then ``N passed, M failed``. Passed
  counts killed rows. Failed counts survivors and rows that could not run,
  except survivors that the table lists as equivalent or as a known gap,
  which are counted on lines of their own. A row listed as equivalent that
  is killed fails, because its entry is wrong. A known gap is a survivor
  that no test kills and no proof covers. Like a failing test it stays in
  the table and in the known issues, and it does not fail the run. No row
  is waived.

In the CI run of the release RTL (eight rows at a time, on a shared 8-core
machine with other jobs running) the table took 2,052 s of simulator time in
the rows and 107 s in the unchanged copies. The top-level line ``regs`` sets a
cycle watchdog of 200,000 cycles, so a unit held in reset by a mutant ends
the run in seconds.

.. list-table::
   :header-rows: 1

   * - test
     - rows
     - simulator time
     - slowest row
   * - chan
     - 9
     - 8 s
     - 2.1 s
   * - cons
     - 2
     - 2 s
     - 1.4 s
   * - gen_front
     - 9
     - 37 s
     - 7.7 s
   * - llrbuf
     - 6
     - 13 s
     - 6.0 s
   * - regs
     - 8
     - 4 s
     - 1.8 s
   * - rr
     - 4
     - 6 s
     - 1.8 s
   * - scl
     - 25
     - 854 s
     - 148.5 s
   * - slot
     - 9
     - 17 s
     - 5.1 s
   * - sort
     - 2
     - 6 s
     - 3.6 s
   * - srch
     - 14
     - 544 s
     - 78.8 s
   * - top_regs
     - 4
     - 619 s
     - 300 s (limit)

The decoder core and search tests take most of the time, at 20 to 40 s a
row. A killed row ends at its first failure, so a row can be shorter than its
unchanged copy. The table has not run at eight rows at a time, as CI runs it.

The table above is the CI run of the release RTL, before m106 to m110 were
drawn. Those five rows, and m15 and m31 on their new lines, were run one at a
time with ``make mutants ID=ROW`` on a loaded 8-core machine: all seven were
killed, m110 in 144 s (the unchanged copy took 50 s) and the others in 2 to
29 s. The inner checker's assertions on the dispatch order kill the new rows:
m106 and m108 by the model of the order (``a_order_head``), m107 by
``a_disp_current``, m109 by ``a_dispatch_epoch`` and m110 by
``a_order_full``.

Results
-------

Of the 98 rows, 88 are killed, five are proven equivalent and five survive
as known gaps, one of which (m20) rests on an equivalence argument without a
proof. The four rows of ``hps_top`` and ``hps_reset_stage`` first
could not run, because a core checker fired in the first cycle from the
random start state; with that checker fixed, ``make mutants ID=ROW`` kills
all four in the top-level test ``regs``, whose line now sets a cycle
watchdog of 200,000 cycles so that a unit held in reset ends the run.

.. list-table::
   :header-rows: 1

   * - test
     - rows
     - killed
     - proven equivalent
     - known gaps
   * - chan
     - 9
     - 7
     - 0
     - 2 (m20, m58)
   * - cons
     - 2
     - 2
     - 0
     - 0
   * - gen_front
     - 9
     - 8
     - 1 (m24)
     - 0
   * - llrbuf
     - 6
     - 6
     - 0
     - 0
   * - regs
     - 8
     - 6
     - 2 (m27, m40)
     - 0
   * - rr
     - 4
     - 4
     - 0
     - 0
   * - scl
     - 26
     - 23
     - 0
     - 3 (m72, m73, m74)
   * - slot
     - 9
     - 7
     - 2 (m48, m80)
     - 0
   * - sort
     - 2
     - 2
     - 0
     - 0
   * - srch
     - 19
     - 19
     - 0
     - 0
   * - top_regs
     - 4
     - 4
     - 0
     - 0

Two survivors got new tests, which now kill them.

- m54 (``hps_srch_jobs``) gives a job taken in the same cycle as a kill of
  its slot the kill's status only when the job already has a status of its
  own. The search unit test has a phase, kill at intake, that kills two jobs
  in the cycle they are taken, one with status OK and one marked late by the
  queue.
- m88 (``hps_scl_ctrl``) takes a command whose slot is killed in the same
  cycle. The decoder core test has a part, kill_intake, that kills a
  command's slot in the cycle the core takes it, checks that its buffer half
  stays free and checks the next decode.

Five rows have proofs. m24 widens a cast by one bit in ``hps_enc``, the four
bits kept of 1 << s are the same, and eqy proves the encoder equivalent with
``dv/mutants/m24.eqy``. The proof is run from the repository root after
``make mutants ID=m24`` has made the copy::

   eqy -j 8 -f dv/mutants/m24.eqy -d build/mutants/eqy_m24

It proves every partition of ``hps_enc_ports``, a wrapper that opens the
encoder's interfaces into flat ports. On the release RTL it passed with
``-j 2`` in 263 s of wall time and 467 s of process time, so it is not part
of ``make mutants``.

m48 and m80 change reset values of the job queue ``hps_slot_queue``, so
their equivalence holds only from reset. Each has a SymbiYosys miter,
``dv/mutants/m48.sby`` and ``dv/mutants/m80.sby``, over
``dv/mutants/hps_slot_queue_miter.sv``: the queue and the mutant's copy take
the same inputs from the same start state, with the reset asserted in the
first cycle, and their outputs must match in every later cycle. The miter
also asserts that every other register of the two copies matches, which
makes the proof a one-step induction (smtbmc with bitwuzla, depth 2, a
complete proof). Each file has a task for the generate queue and one for
the search queue, with their descriptor widths and lags. Both RAMs read one
free word (``hps_ram_tp_shared.sv``), which covers every content; the miter
asserts that the two RAMs see the same ports, and the queue only forwards
the word. The proofs of m27, m40, m48 and m80 are run from the repository root after
``make mutants ID=ROW`` has made the copy, and are not part of
``make mutants`` either::

   dv/mutants/prove.sh m48

.. list-table::
   :header-rows: 1
   :widths: 10 50 20 20

   * - row
     - what the miter relates
     - wall time (``-j 2``)
     - result
   * - m48
     - ``flag_open`` only after a compare; ``begin_apply`` is assumed only
       in the cycle after a ``begin_compare`` taken out of reset, as the
       begin pipeline of ``hps_slot`` drives both queues
     - 43 s
     - both tasks pass
   * - m80
     - ``entry_epoch`` only in valid entries; no assumption on the inputs
     - 53 s
     - both tasks pass

m40 lets the default arm of ``with_word`` in ``hps_regs_bank`` clear the
record, where the design keeps it. ``dv/mutants/m40.sby`` proves it in two
tasks (induction, smtbmc with bitwuzla, depth 2). The task bank is a miter
of the banks against the mutant's copy from reset, like the ones above, and
assumes that a shadow write has a word below ``UeWords``. The task decode
proves that assumption on ``hps_regs`` (``hps_regs_decode_check.sv``): the
area and the word of a request are copied from the same address in every
cycle of ``psel``, so for any inputs that keep the APB4 rule of a setup
cycle before the access, a shadow write never has words 5 to 7. Both tasks
passed in 12 s of wall time.

m27 ties ``abort_wait`` of ``hps_regs`` to zero. ``dv/mutants/m27.sby``
connects ``hps_regs`` and ``hps_slot`` as ``hps_top`` does, with one host
interface, the same strobe and one reset (both unit resets are copies of one
flop of ``hps_reset_stage``), asserts the reset in the first cycle and
proves that the two strobe hold counters stay equal and ``abort_wait`` stays
zero (``hps_regs_abort_check.sv``, induction, smtbmc with bitwuzla, depth
2, 12 s). A signal that is zero in every cycle can be tied to zero. A cover
of the same check reaches an abort that the sequencer takes, so the check is
not vacuous.

As a check that the miters can fail, we ran the m48 miter without its begin
assumption and the m80 miter against a copy whose read stage drops the
epoch. Neither proves, and a bounded check of eight cycles fails them in
cycles 2 and 3. The m40 bank miter without its assumption fails in cycle 3,
and the decode check fails at once without the APB4 rule.

m20 (``hps_chan``) rests on an argument, which its result column gives, and
is listed as a known gap because the argument is not a proof. The mutant
captures the first LLR pair on every retire. The pair is read only by the loopback
write of the odd symbol that follows, and no other beat retires in between.

The other four known gaps have no test that kills them and no proof. Each
looks equivalent, for the reason in its result column, and none is waived.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - row
     - file
     - why no test sees it
   * - m58
     - ``hps_chan_amp``
     - Done pulses in the first cycles after reset write amplitude entries
       that each job overwrites before it reads them.
   * - m72
     - ``hps_scl_crc``
     - A stray order-table write after a reset, flush or start is overwritten
       by the walk before a window reads it.
   * - m73
     - ``hps_scl_crc``
     - The window differs from the design's only in the cycle after a final
       step is read, and the first read of a node's window is two cycles
       later, at the output stage (leaf candidates). The decoder core test
       checks in every cycle that no read falls in the cycle after a load.
   * - m74
     - ``hps_scl_llr``
     - Operand b of a single-row source stage is never used, because the
       processing elements of stages below 5 take both halves from operand
       a.

These are sequential equivalences that hold only inside the channel unit or
the decoder core, and a miter of one module with an assumption that its
parent visibly keeps, as for the rows above, does not reach them.

Maintaining the table
---------------------

The table is the record of the draws and keeps every row. A later draw only
adds rows, with new ids, and they are committed before they run. A row
leaves the table only when its line is gone or its fault does not build.
When the RTL moves, a row whose identical line is found elsewhere in the same
file gets the new line number. A new survivor gets a directed test or check
in the unit's testbench, an equivalence proof, or a plain statement of the
gap in its result column.
