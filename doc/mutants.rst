Mutant testing
==============

We measure the unit tests by the bugs they catch. A mutant is a deliberate
test bug: one line of RTL changed in a copy of ``rtl/`` under
``build/mutants/<id>``, never in the product. Each mutant is run against the
unit test that must catch it, and a test that still passes has a gap unless
the change cannot be seen from outside.

The mutant table ``dv/mutants/table.tsv`` holds 30 rows, 15 in control logic
and 15 in the datapath, spread over the twelve units. Every row gives the
unit, the class, the file and line, the old and the new text of the line, the
test from the CI set and the result. The table was committed before any
mutant ran.

Drawing the sites
-----------------

``dv/mutants/draw.sh`` lists the candidate lines of the RTL, draws from them
with ``shuf`` and gives each drawn line a fault from a fixed list of
operators. It writes the rows to a file of its own (``make mutants-draw``
writes ``build/mutants/draw.tsv``) and never touches the table.

- A candidate is a one-line assignment (with or without ``assign``, case
  items included) or a one-line ``if`` condition in ``rtl/gen``, ``rtl/rx`` or
  ``rtl/ctl``. Declarations, loop headers, lines with a comment, the
  generated tables and lines that the table already holds are left out.
- A line is control logic when its file is in ``rtl/ctl`` or when it names
  valid, ready, state, phase, count, kill, status, flush, ptr, busy, done,
  start, req, grant, tag, addr, full, empty or rst. Every other line is
  datapath.
- Each class is shuffled with ``shuf --random-source=<(yes 20261220)``, so
  a draw repeats exactly on the same RTL.
- The draw takes one control and one datapath line in turn until each class
  holds half the rows (``draw.sh FILE ROWS``, 10 rows by default), with at
  most three rows in a unit. New ids follow the last id of the table.

Rows m01 to m30 were drawn by an earlier version of the script, which parsed
multi-line statements and checked that each fault builds. The present script
does not reproduce them, and the table remains their record. Rows m09, m13,
m16 and m26 left the table because the register file and the decoder core
were rewritten and their lines are gone. Rows m31 to m34 are the first four
rows of the next draw (two control, two datapath), which took their place.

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
of the unit, eight rows at a time. Every test first runs once on an unchanged
copy, and its rows cannot run unless it passes there.

- The old text must occur exactly once on the row's line, or the row cannot
  run. The script then prints where the text is now, and a line that has
  moved gets its new number in the table.
- The copy is built before the run. A build error is not a kill.
- A row is killed when its test fails by the rule of the test runner: a
  failed check, a bound assertion or the testbench's watchdog. A run that
  passes the 300 s wall-clock limit is not a kill either.
- The script prints one line per row and then ``N passed, M failed``. Passed
  counts killed rows. Failed counts survivors and rows that could not run,
  except survivors that the table lists as equivalent or waived, which are
  counted on a line of their own. A row listed as equivalent that is killed
  fails, because its entry is wrong. No more than two rows may be waived.

A full run takes about two minutes on eight cores. The decoder core test, at
about 30 s a row, is the longest.

Results
-------

26 rows are killed, 4 survive and are equivalent, and none is waived.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - test
     - rows
     - killed
     - equivalent
   * - cons
     - 3
     - 3
     - 0
   * - gen_front
     - 7
     - 6
     - 1 (m24)
   * - chan
     - 4
     - 3
     - 1 (m20)
   * - llrbuf
     - 2
     - 2
     - 0
   * - rr
     - 1
     - 1
     - 0
   * - scl
     - 3
     - 2
     - 1 (m02)
   * - sort
     - 2
     - 2
     - 0
   * - srch
     - 4
     - 4
     - 0
   * - regs
     - 1
     - 0
     - 1 (m27)
   * - slot
     - 3
     - 3
     - 0

The four survivors cannot be seen from outside their unit in any legal use.

- m02 (hps_scl_llr) sets the read row to all ones for steps below stage 5.
  The source stages of those steps hold one row and read it whatever the
  index. The channel is read only at stage n - 1, which is 5 or more because
  K >= 36 gives N >= 64. An N = 32 decode would show it, and no command
  carries one.
- m20 (hps_chan) captures the first LLR pair on every retire instead of on
  even symbols only. The pair is read only by the loopback write of the odd
  symbol that follows, and no other beat retires in between, because a job
  has an even number of symbols in a row and a beat without a symbol only
  closes a killed job, whose words are never written.
- m24 (hps_enc) widens a cast by one bit. The four bits kept of 1 << s are the
  same, and eqy proves the encoder equivalent with ``dv/mutants/m24.eqy``.
- m27 (hps_regs) ties ``abort_wait`` to zero. An abort request needs the
  register file's strobe hold to be idle, and the sequencer drives
  ``abort_ready`` from an identical hold counter on the same strobe and
  reset, so the wait is never needed. The ``abort_taken`` assertion checks
  this in the register file and sequencer tests.

The proof of m24 is run from the repository root after ``make mutants
ID=m24`` has made the copy::

   eqy -j 8 -f dv/mutants/m24.eqy -d build/mutants/eqy_m24

It proves every partition of ``hps_enc_ports``, a wrapper that opens the
encoder's interfaces into flat ports. It takes about 12 minutes on one core,
so it is not part of ``make mutants``.

Maintaining the table
---------------------

The table is the record of the draw and keeps every row. A later draw only
adds rows, with new ids, and they are committed before they run. A row
leaves the table only when its line is gone or its fault does not build. A
new survivor gets a directed test or check in the unit's testbench, or an
equivalence argument in its result column.
