Mutant testing
==============

We measure the unit tests by the bugs they catch. A mutant is a deliberate
test bug: one line of RTL changed in a copy of ``rtl/`` under
``build/mutants/<id>``, never in the product. Each mutant is run against the
fastest test of the CI set that contains its file, and a test that still
passes has a gap unless the change cannot be seen from outside.

The mutant table ``dv/mutants/table.tsv`` holds 232 rows. Every RTL file with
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
- m120 to m132 were drawn with ``-f 2`` from the UCI lines of ``hps_regs``,
  ``hps_regs_stage``, ``hps_regs_bank`` and ``hps_slot``, each new block of
  lines a group of its own. Eight rows of those files moved to the new lines
  of their identical text.
- m140 to m147 were drawn with ``-f 2`` from the UCI lines of ``hps_dci``
  and ``hps_cons``, and m160 to m171 from those of ``hps_enc``, ``hps_rm``,
  ``hps_chan`` and ``hps_chan_amp``. The rows of ``hps_dci`` now name the
  ``dci`` unit test, the fastest test that holds the file.
- m74 left the table because its line is gone: operand b of a source stage
  of one row in ``hps_scl_llr`` was never read (the processing elements of
  stages below 5 take both halves from operand a), and that logic was
  removed from the RTL. m105 was drawn with ``-f 2`` for ``hps_scl_llr`` in
  its place.
- When the UCI decode direction was added, 51 rows moved to the new lines of
  their identical text (four of them, m12, m75, m85 and m100, to the one of
  two identical lines that holds their original place). m70 (channel memory
  write), m90 (channel source select of the LLR arrays), m120 and m121 (the
  refusal of a UCI decode push) left the table because their lines are gone,
  and so did m105 when the LLR arrays of the decoder core went to macros.
  m188 left with its line, a lint sink in ``hps_top`` for the kind bit of
  the core results, when that bit, which only the testbench read, was
  removed from the result. m187 left because its fault does not build (``'0``
  for an enum value), and m213 was drawn with ``-f 2`` from the same lines of
  ``hps_cons`` in its place. m212 (``hps_scl_seq``) left for the same
  reason, and m214 was drawn with ``-f 3`` from its group in its place.
- m172 to m212 were drawn with ``-f 1`` from the changed lines of every file
  the UCI decode direction touched, the largest one or two changed blocks of
  each file a group of its own. The rows of the decoder core name the
  ``scl_uci`` line of the core test, which decodes both kinds.
- When the per-job noise factors of ``hps_chan`` were read a stage ahead,
  the noise generators were run a step ahead of their output sums and the
  key compare of the decode table's commit bypass moved a stage early, 18
  rows of those files moved to the new lines of their identical text, and
  m21, m60 and m62 moved again when the output sums of the noise source were
  split into halves. m61 (``hps_chan_xoshiro``) left the table because its
  line is gone.
- m235 to m251 were drawn with ``-f 1`` from the changed lines of
  ``hps_chan``, ``hps_chan_amp``, ``hps_chan_noise``, ``hps_chan_xoshiro``
  and ``hps_srch_table``, each changed block a group of its own (the noise
  factors, the noise-off and gain reads, the first loopback word, the PBCH
  fields and report beat, the word range of the amplitude unit, the split
  output sums of the noise source, and the two commit lines of the table).
  Two rows of that draw left the table before this numbering: one because
  its fault does not build (``'0`` for an enum value), with m249 drawn with
  ``-f 2`` from its group in its place, and one when the formatter rewrote
  its line, with m250 and m251 drawn from the reworked generator lines in
  its place.
- m215 and m216 bring back the two rows that had survived when their lines
  left the table, m02 and m74 of ``hps_scl_llr``, each with its original
  fault on the line that now does the same job. m215 sets the read address
  offset of a source stage of one row to all ones, as m02 set its read row,
  and m216 loads operand b of such a stage as zero, as m74 did. No row was
  redrawn and no fault was rewritten. Only the result texts of the rows
  that survive changed, from an argument or a waiver to the proof that now
  settles them.
- m217 to m230 were drawn when the PBCH generate path was added. m217 to
  m220 were drawn with ``-f 2`` from ``hps_bch`` and from the largest
  changed block of ``hps_dci`` (lines 162 to 223, the PBCH payload and the
  mask port), and m221 to m230 with ``-f 1`` from the other changed lines of
  ``hps_dci``, each changed block a group of its own. The script gained the
  unit bch for them, whose rows name the ``bch`` unit test. The nine older
  rows of ``hps_dci`` moved to the new lines of their identical text.
- m231 to m234 were drawn with ``-f 2`` from the lines of
  ``hps_scl_chmem`` that changed when a plain write began to take its value
  without the old word (lines 67, 105, 229 and 230, each block a group of
  its own). Lines 69 and 70 changed only in their spacing and were left
  out. m232 and m233 name ``scl_uci``. m231 and m234, which clear the flag
  of a plain write, name ``scl_unknown``, the PDCCH line of the core test
  that starts the whole core from unknown values, because in two states
  the clamp gives the same value without the flag. The four rows were run
  one at a time with ``make mutants ID=ROW`` and were killed in 1 to 2 s
  each.
- m252 to m262 were drawn with ``-f 1`` from the lines that the PBCH
  generate direction changed in ``hps_regs`` (the kind refusal, lines 158,
  198 and 294), ``hps_regs_stage`` (the PBCH forms, lines 101 to 110 and
  138 to 143), ``hps_slot`` (the field checks, lines 31 to 45, and the push
  flags, lines 305 to 315), ``hps_slot_queue`` (the dispatch register, lines
  239 to 260) and ``hps_rm`` (the PBCH Gold tables, lines 83 to 133, the
  accept, lines 209 to 216, and the prepare cycle, lines 268 to 301), each
  block a group of its own, by the line numbers of the draw. 21 rows of
  those files moved to the new lines of their identical text, three of them
  (m29, m132 and m168) to the one of several identical lines that holds
  their original place. The miter of m48 and m80 gained the two flag ports
  of the job queue.
- m263 to m268 were drawn with ``-f 1`` from the lines of the LLRs-missing
  flag, each changed block a group of its own: the valid-bit register of
  the read ports of ``hps_llrbuf`` (line 227) and their outputs (lines 237
  to 240), the running flag and its hand-off in ``hps_rr`` (lines 639 to
  674), and the flag array of ``hps_srch_walk`` (lines 123 to 137) and its
  read (line 350). The two changed lines of ``hps_srch_rpt`` are fields of
  a structure literal, which the script does not take as candidates, so
  that group got no row.
- m400 was drawn with ``-f 2`` from the one line of ``hps_scl_crc`` that the
  PBCH mode of the decoder core changed (line 48, where the CRC constant is
  registered at the start). The line is the only candidate of its group, so
  the draw gave one row. It names ``scl_pbch``, the PBCH line of the core
  test. It was run with ``make mutants ID=m400`` and was killed in 1 s by
  the checker's assertion that the all-zero word checks in PBCH mode. The
  older rows of the file (m72, m73) were not run again on this RTL.
- m450 to m452 were drawn with ``-f 2`` from the lines that the PBCH decode
  direction changed in ``hps_rr`` (the first bank word of a command, lines
  69 to 77, and the PBCH ports of the Gold unit, lines 384 and 385) and
  ``hps_rr_gold`` (the PBCH start offsets, lines 93 to 101, and the PBCH
  start of each generator, lines 138 to 174), each block a group of its
  own. The port connections and the offset function hold no candidate
  line, and the last group already held m193. Their ids start at m450
  because the draw ran on a copy of the table whose last id was m449. The
  eleven older rows of the two files moved to the new lines of their
  identical text. Six of them (m12, m67 and m189 to m192) had been one line
  above their text since the LLRs-missing flag was added.
- m508 was drawn with ``-f 2`` from the restamp condition of the job queue
  ``hps_slot_queue`` (line 146), which restamps a queued entry at the strobe
  only while its status is OK. The line is the only candidate of its group,
  so the draw gave one row, which inverts the condition.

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

``make mutants`` runs every row and the equivalence proofs (below), which
start once the rows listed as equivalent have run; ``make mutants ID=m07``
runs one row, and its proof if it has one.
``dv/mutants/run.sh`` copies ``rtl/`` and ``dv/`` to ``build/mutants/<id>``,
applies the change and runs the row's test from ``dv/tests/ci.txt`` in the
team's simulator with the test's seed and plusargs, from a random start state
of the unit, ``JOBS`` rows at a time (eight by default). A test named
``top_NAME`` is the top-level line NAME of the list. Every test first runs
once on an unchanged copy, and its rows cannot run unless it passes there.
When ``make test`` runs the whole CI list in both simulators, the result of
the unchanged copy is the list's own run of that line in the same simulator,
with the same sources, seed, plusargs, start state and wall-clock limit
(``TIMEOUT``, which the mutant run uses too), and the mutant run waits for
it.

- The old text must occur exactly once on the row's line, or the row cannot
  run. The script then prints where the text is now, and a line that has
  moved gets its new number in the table.
- The copy is built before the run. A build error is not a kill.
- A row is killed when its test fails by the rule of the test runner: a
  failed check, a bound assertion or the testbench's watchdog. A run that
  passes the wall-clock limit (``TIMEOUT``, 1,800 s) is not a kill either.
- The script prints one line per row with the wall time of its run in the
  simulator, the sum of those times, the survivors listed as equivalent,
  the waived survivors and then ``N passed, M failed``. Passed counts killed
  rows. Failed counts every other survivor and every row that could not
  run. A survivor listed as equivalent (its proof runs below) or waived is
  counted on its own line and does not fail the run; it is neither a kill
  nor a pass. A row listed as equivalent or waived that is killed fails,
  because its entry is wrong.
- A waived row's result column reads ``waived:`` and a reason. The table
  may waive at most two rows; a third, or a waiver without a reason, fails
  the run.

``make mutant-proofs`` (``dv/mutants/prove.sh``) runs the proof of every row
listed as equivalent, or of the row ``ID``: ``dv/mutants/ID.sby`` with
SymbiYosys, ``dv/mutants/ID.ys`` with Yosys or ``dv/mutants/ID.eqy`` with
eqy, from the repository root. The
script applies the row's change itself, writing the mutant's file to
``build/mutants/ID/`` and a copy with its module renamed to ``NAME_gate``
to ``build/mutants/ID/gate.sv`` for the miters. A row listed as equivalent
without a proof file, or whose proof does not pass, fails it. It prints one
line per proof and ``proofs: N proved, M failed``.

The run of the final table below was made on a shared 8-core machine that
other jobs kept at a load average of 25 to 45, four rows at a time
(``JOBS=4``) and with a wall-clock limit of 900 s per run. CI keeps the limit
of 1,800 s (``TIMEOUT``). The rows took 3,651 s of simulator time and the
unchanged copies 468 s. A killed row ends at its first failure, so a row can
be shorter than its unchanged copy. The decoder core and search tests take
most of the time.

.. list-table::
   :header-rows: 1

   * - test
     - rows
     - simulator time
     - slowest row
   * - chan
     - 9
     - 16 s
     - 4.0 s (m58)
   * - cons
     - 2
     - 4 s
     - 2.5 s (m85)
   * - gen_front
     - 9
     - 72 s
     - 12.7 s (m10)
   * - llrbuf
     - 6
     - 14 s
     - 5.2 s (m23)
   * - regs
     - 8
     - 8 s
     - 2.4 s (m27)
   * - rr
     - 4
     - 10 s
     - 3.0 s (m12)
   * - scl
     - 26
     - 2,046 s
     - 288.9 s (m76)
   * - slot
     - 9
     - 41 s
     - 17.5 s (m03)
   * - sort
     - 2
     - 10 s
     - 7.5 s (m11)
   * - srch
     - 14
     - 1,255 s
     - 235.9 s (m05)
   * - top_regs
     - 4
     - 172 s
     - 68.3 s (m82)

The table above is the CI run of the release RTL, before m106 to m110 were
drawn. Those five rows, and m15 and m31 on their new lines, were run one at a
time with ``make mutants ID=ROW`` on a loaded 8-core machine: all seven were
killed, m110 in 144 s (the unchanged copy took 50 s) and the others in 2 to
29 s. m263 to m268 were run the same way and killed, the rows of ``llrbuf``
and ``rr`` in under 2 s and those of ``srch`` in 40 s (m264) and 68 s
(m263). m450 to m452 and the eleven moved rows of ``rr`` were run the same
way and killed in 1 to 9 s each: m450 and m451 by the checker's read window
(``a_read_window``), m452 by the testbench's compare of a PBCH channel
memory with the model. The inner checker's assertions on the dispatch order kill the new rows:
m106 and m108 by the model of the order (``a_order_head``), m107 by
``a_disp_current``, m109 by ``a_dispatch_epoch`` and m110 by
``a_order_full``.

m217 to m230 and the nine older rows of ``hps_dci`` were run one at a time
with ``make mutants ID=ROW`` on the RTL with the PBCH generate path, on a
loaded 8-core machine. All 23 were killed, each in 0.8 to 3.3 s. The other
rows were not run again, because their files did not change.

m235 to m251, and the rows of the same files that moved, were run with
``make mutants`` on a copy of the table that held only those rows
(``MUTANT_TABLE``), two at a time on a loaded machine. The channel rows took
0.1 to 1.5 s each and the search rows 2 to 61 s. m235 survived and its
proof passed, and every other row was killed.

- m500 to m507 were drawn with ``-f 1`` from the lines that the PBCH
  decode direction changed, each changed block a group of its own: the kind
  refusal of ``hps_regs`` (line 159), the construction fields of
  ``hps_srch_disp`` (lines 106 to 110), the PBCH checks of
  ``hps_srch_enum`` (lines 157 to 170), its intake and state changes (lines
  179 to 255) and candidate stage (lines 271 to 296), the winner compare
  and updates of ``hps_srch_jobs`` (lines 114 to 188) and its head outputs
  (lines 235 to 266), the mask request of ``hps_srch_rpt`` (lines 215 to
  276) and its states (lines 318 to 422), and the PBCH check of
  ``hps_srch_walk`` (lines 236 to 255) and its states (lines 323 to 508).
  Groups that already held a row got none. Some drawn lines sit between
  the changed ones (m504, m505), and m502 is a UCI line that the change
  rewrote. 25 older rows of the changed files moved to the new lines of
  their identical text, m179 to the one of eight identical lines that
  holds its original place.

Results
-------

Of the 232 rows, 218 are killed, 14 are proven equivalent and none is waived.

.. list-table::
   :header-rows: 1

   * - test
     - rows
     - killed
     - proven equivalent
     - waived
   * - bch
     - 2
     - 2
     - 0
     - 0
   * - chan
     - 29
     - 28
     - 1 (m20)
     - 0
   * - cons
     - 7
     - 6
     - 1 (m142)
     - 0
   * - dci
     - 21
     - 21
     - 0
     - 0
   * - gen_front
     - 14
     - 13
     - 1 (m24)
     - 0
   * - llrbuf
     - 8
     - 8
     - 0
     - 0
   * - regs
     - 23
     - 21
     - 2 (m27, m40)
     - 0
   * - rr
     - 14
     - 14
     - 0
     - 0
   * - scl
     - 25
     - 24
     - 1 (m72)
     - 0
   * - scl_pbch
     - 1
     - 1
     - 0
     - 0
   * - scl_uci
     - 21
     - 18
     - 3 (m199, m205, m216)
     - 0
   * - scl_unknown
     - 2
     - 2
     - 0
     - 0
   * - slot
     - 17
     - 14
     - 3 (m48, m80, m131)
     - 0
   * - sort
     - 2
     - 2
     - 0
     - 0
   * - srch
     - 42
     - 40
     - 2 (m180, m235)
     - 0
   * - top_regs
     - 4
     - 4
     - 0
     - 0

With the PBCH generate direction, the rows of the files it changed in the
register file, the slot sequencer and the rate matcher were run again on
their own (``make mutants`` with a table of those rows, one or two rows at a
time, in the team's simulator from a random start state of the unit). The
11 new rows m252 to m262 are all killed (5 by ``regs``, 3 by ``slot`` and 3
by ``gen_front``). Of the 24 older rows of those files, 20 are killed again
and m27, m48, m80 and m131 survive as before and are proved equivalent again
by their proofs (``make mutant-proofs``), m48 and m80 with the miter that
carries the new flag ports of the job queue. The rows of the other files and
the table counts above were not rerun.

With the PBCH decode direction, the eight new rows m500 to m507 were run on
their own (``make mutants`` with a table of those rows, two at a time). All
are killed: m500 by ``regs`` and the others by ``srch``, m506 by the
testbench's report time-out, because the mask is never asked for and the
first PBCH report never leaves. The older rows of the changed files were not
rerun. When the changed files were formatted, m506 first stayed on its old
line number, which then held the reset of the same flag, and survived the
CI run there; it was put back on the idle-cycle clear it was drawn on.

With the restamp rule of the job queue, m508 and the three older rows of
``hps_slot_queue`` were run one at a time with ``make mutants ID=ROW``. m508
and m259 are killed in under 1 s by the slot test's compare of the first
dispatched job with its model. m48 and m80 survive as before, and their proofs
(``m48.sby``, ``m80.sby``) pass again on the changed queue, both tasks each.
The mutant run of the final CI run then ran every row of the table on this
RTL: 218 killed, and the 14 proofs passed.

Killed by checks added for them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- m227 (``hps_dci``) writes the scrambled PBCH payload into the job's
  payload field whenever a mask arrives, also after a kill has ended the
  job's work. The job then leaves with a changed field if the output
  register holds it. The DCI test now checks the payload field of every
  PBCH beat, and kills half of the PBCH jobs that meet a full output
  register in the cycle their mask request goes out, holding the output.

- m54 (``hps_srch_jobs``) gives a job taken in the same cycle as a kill of
  its slot the kill's status only when the job already has a status of its
  own. The search unit test's phase kill at intake kills two jobs in the
  cycle they are taken, one with status OK and one marked late.
- m88 (``hps_scl_ctrl``) takes a command whose slot is killed in the same
  cycle. The decoder core test's part kill_intake kills a command's slot in
  the cycle the core takes it and checks the buffer half and the next
  decode.
- m58 (``hps_chan_amp``) resets the amplitude unit's stage valids to ones,
  so the unit gives seven dones without a start after every reset. Their
  writes land before any job's own amplitude and change no output of the
  channel, but they break the unit's contract of one done per start.
  ``hps_chan_chk`` now asserts it: a done must find its tag waiting for an
  amplitude (set by the job's allocation, cleared by its done), and no job
  may take a tag that still waits. The channel test fails at the first done
  after its first reset.
- m177 (``hps_srch_enum``) counts the parity-check bits in the rate rule of
  a UCI job with the 11-bit CRC (A of 20 or more). The search unit test's
  phase UCI INVALID now holds valid jobs with E_r at K_r and at K_r + 2
  (A 20 and 21 with E 32 and 34, and a job of two blocks with A 1013 and E
  1036), which the mutant marks invalid.
- m195 (``hps_scl_chmem``) resets the valid of the channel memory's input
  stage to one, so a stale write enters the write pipeline after every
  reset. The inner checker of the core now asserts that the stage holds a
  write exactly when the port had one in the cycle before, out of reset
  (``a_write_stage``). The row runs the ``scl`` line, whose part reset
  resets the core in mid-decode.
- m73 (``hps_scl_crc``) loads the CRC window in every cycle without a final
  step and holds it in a load cycle, which no read of the window sees. It
  was waived until the inner checker of the core asserted the unit's
  window timing, a load in the cycle after a final step is read and no
  change in any other cycle (``a_window_hold``).
- m263 (``hps_srch_walk``) writes the LLRs-missing flag array in every
  cycle without a flag instead of with one. Rate recovery holds the entry
  and flag of its last hand-off, so the array only took each flag a cycle
  late, and the search test's stand-in held them too. The stand-in now
  drives a random entry and flag while valid is low, as the interface
  allows, and the test fails on the corrupted flags.
- m198 (``hps_scl_ctrl``) takes a kill without valid, or one of generate
  jobs only, as a kill of the core's slot. The core test's part kill_other
  sends both during a decode of the killed slot and checks that the decode
  still runs and matches the model. The row runs the ``scl`` line.
- m231 and m234 (``hps_scl_chmem``) clear the flag that lets a plain write
  take its value without the old word, in the fold and at the input stage.
  The line ``scl_unknown`` runs the core test with every register and
  memory word of the core unknown at the start, and the inner checker's
  check of the channel rows (``a_channel_rows``) fails at the first root
  read of a half written by plain writes.

Proofs
~~~~~~

``make mutant-proofs`` (part of ``make mutants``) runs the proof of every row
listed as equivalent.

.. list-table:: Proofs of ``make mutant-proofs``, wall time with ``PROOF_JOBS=2`` in the CI run
   :header-rows: 1
   :widths: 8 22 50 12

   * - row
     - proof
     - engine and depth
     - wall time
   * - m20
     - ``m20.sby``
     - one task, induction, smtbmc with bitwuzla
     - 11 s
   * - m24
     - ``m24.ys``
     - Yosys, one SAT proof of the next-state miter, no unrolling
     - 20 s
   * - m27
     - ``m27.sby``
     - one task, induction, smtbmc with bitwuzla, depth 2
     - 28 s
   * - m40
     - ``m40.sby``
     - tasks bank and decode, induction, depth 2
     - 31 s
   * - m48
     - ``m48.sby``
     - tasks gen and srch, one-step induction, depth 2
     - 126 s
   * - m72
     - ``m72.sby``
     - tasks crc (depth 1), walk (depth 2) and seq (depth 3), induction
     - 257 s
   * - m80
     - ``m80.sby``
     - tasks gen and srch, one-step induction, depth 2
     - 128 s
   * - m131
     - ``m131.sby``
     - induction, smtbmc with bitwuzla, depth 2, and a cover task
     - 38 s
   * - m142
     - ``m142.ys``
     - Yosys, one SAT proof of the next-state miter, no unrolling
     - 40 s
   * - m180
     - ``m180.sby``
     - one-step induction, depth 2
     - 2 s
   * - m235
     - ``m235.sby``
     - tasks enum (depth 4) and table (one-step induction, depth 2), smtbmc
       with bitwuzla
     - 4 s
   * - m199
     - ``m199.sby``
     - tasks llr and pe (depth 1) and seq (depth 3), induction
     - 106 s
   * - m205
     - ``m205.ys``
     - Yosys equivalence of ``hps_scl_pe``
     - 15 s
   * - m216
     - ``m216.sby``
     - the tasks of m199 on the m216 copy
     - 126 s

m24 widens a cast by one bit in ``hps_enc``, and the bits kept of 1 << s
are the same. m142 turns the clamp of n to n_max in ``hps_cons`` from > into
>=, which sets an n equal to n_max to the value it already holds. Both
faults are combinational, so one script form proves both
(``m24.ys``, ``m142.ys``). Yosys reads the unit and its mutant copy flat,
each inside a wrapper that opens its interfaces into flat ports
(``hps_enc_ports.sv``, ``hps_cons_ports.sv``), and reads every x of the
source as 0 in both copies before any optimization. Every register becomes
a free input for its value and an output for its next value, and the script
stops if a register, memory or latch is left. One SAT call then shows every
output and every next value equal from any common state, which gives equal
behaviour from reset. Each takes under a minute on one core. Earlier
versions, an eqy proof of m24 and an equiv_simple proof of m142, ran over
40 minutes and 21 minutes on the UCI units and were kept out of the mutant
run. The encoder's wrapper then left the UCI block fields undriven, so the
m24 proof of that time did not cover the UCI mode; it drives them now.

m48 and m80 change reset values of the job queue ``hps_slot_queue``. Each has
a miter (``dv/mutants/hps_slot_queue_miter.sv``): the queue and the mutant's
copy take the same inputs from the same start state, with the reset asserted
in the first cycle, their outputs must match in every later cycle, and every
other register of the two copies must match, which makes the proof a
one-step induction. Each file has a task for the generate queue and one for
the search queue. Both RAMs read one free word (``hps_ram_tp_shared.sv``),
which covers every content; the miter asserts that the two RAMs see the same
ports, and the queue only forwards the word. m48 assumes ``begin_apply`` only
in the cycle after a ``begin_compare`` taken out of reset, as the begin
pipeline of ``hps_slot`` drives both queues; m80 relates ``entry_epoch`` only
in valid entries and assumes nothing of the inputs.

m40 lets the default arm of ``with_word`` in ``hps_regs_bank`` clear the
record. Task bank is a miter of the banks against the mutant's copy from
reset that assumes a shadow write has a word below ``UeWords``; task decode
proves that assumption on ``hps_regs`` (``hps_regs_decode_check.sv``) for any
inputs that keep the APB4 rule of a setup cycle before the access.

m27 ties ``abort_wait`` of ``hps_regs`` to zero. ``dv/mutants/m27.sby``
connects ``hps_regs`` and ``hps_slot`` as ``hps_top`` does, with one host
interface, strobe and reset, and proves that the two strobe hold counters
stay equal and ``abort_wait`` stays zero (``hps_regs_abort_check.sv``). A
cover of the same check reaches an abort that the sequencer takes.

m131 makes the lowest free payload entry of ``hps_slot`` default to 7
instead of 0 when all eight entries are held. The entry is used only by a
UCI push, and ``hps_regs`` refuses a UCI push while ``pay_free`` is low.
``dv/mutants/m131.sby`` connects the two units in the same way
(``hps_slot_entry_check.sv``) and proves that ``pay_free`` is high exactly
when an entry is free and that no UCI push meets eight held entries
(induction, smtbmc with bitwuzla, depth 2). Its cover task reaches a UCI
push, so the check is not vacuous.

m180 clears the upper mask of a UCI payload beat in ``hps_srch_rpt`` only
for ``mask_to`` below zero, not at zero. At zero the mutant takes the
partial arm, and ``high_mask & ~('1 << 0)`` is zero too. The miter
``dv/mutants/hps_srch_rpt_miter.sv`` holds the unit and its mutant copy
with the same inputs and the same, otherwise free, start state. It asserts
that every register and every output of the two copies match, which is a
one-step induction (smtbmc with bitwuzla, depth 2). Since the report unit
gained the PBCH mask request the miter also drives its mask port from free
inputs shared by both copies, and its state match takes the request flag,
which may differ only in the idle state.

m235 never takes the commit bypass of ``hps_srch_table``. The bypass serves
a lookup one cycle behind the allocation of its own key, and the
enumerator never issues such a pair for a PDCCH key, the only kind the
commit stage appends to. Two lookups in consecutive cycles are the two
sizes of one CCE start, which differ in A or else the second is dropped as a
repeat, or the last size of one start and the first of the next, which
differ in A, CCE or AL, and jobs are at least two cycles apart.
``dv/mutants/m235.sby`` has two tasks.

- enum: on ``hps_srch_enum`` with every input free
  (``hps_srch_enum_look_check.sv``), a PDCCH lookup never carries the key
  of a lookup in the cycle before (induction, depth 4).
- table: a miter of ``hps_srch_table`` against the mutant at 2 jobs and 4
  entries (``hps_srch_table_miter.sv``), reset in the first cycle and the
  same start state in both copies, assuming that a valid PDCCH lookup never
  repeats the key of a valid stage 1, which the enum task implies. Every
  register must match, the link write address only in a cycle with a link
  write, and every output from the second cycle on. Two lemmas close the
  induction in one step: stage 2 never holds the PDCCH key of a valid
  stage 1, and stage 2 with a PDCCH key never repeats the key of the
  allocation made at the last edge. The start state must satisfy both,
  because the reset clears no key, head or tail and the commit of the reset
  cycle writes them.

Without the assumption of the table task its state relation fails at the
first edge, and with the enum check turned around a bounded run finds two
consecutive PDCCH lookups at step 5, so neither task is vacuous.

m72 sets ``write_valid`` of ``hps_scl_crc`` at a reset, flush or start, so
the mutant writes its order table once, one cycle after, from lane
registers of the cycle before. ``dv/mutants/m72.sby`` has three tasks.

A UCI start makes the table ready at once while the walk still runs, and
the unit clears every hit and unmasked flag of a window it loads in a UCI
decode. We therefore prove the PDCCH claims under a PDCCH start and, for a
UCI start, that the table is never read. In every task the kind of a start
is free, because the core takes it from the command. A of a PDCCH start lies
in 12 to 140, which ``hps_srch_enum`` enforces and the core's port checker
asserts on every command, and A of a UCI start is zero, which the same
checker asserts.

- crc: a miter of ``hps_scl_crc`` against the mutant's copy from reset
  (``hps_scl_crc_miter.sv``). Its checks hold from the first cycle, where
  both copies start in the same state, so the induction hypothesis equates
  the registers of the two copies and the task closes in one step. Every register but ``write_valid``, the order
  table and the window offsets must match. The mutant writes exactly in the
  cycle after a clear, and a window offset must match where its hit flag is
  set, the only place ``hps_scl_path`` reads it. In a PDCCH decode every
  store bit that the design's walk has written since the clear
  (``hps_scl_crc_written.sv``) must match in the two tables. In a UCI decode
  every window loaded after the start must have its hit and unmasked flags
  clear. The miter assumes that a window of a node with information bits is
  loaded only while the table is ready (task seq), and that every store bit
  a PDCCH decode uses is written once its table is ready (task walk).
- walk: on ``hps_scl_crc`` alone (``hps_scl_crc_walk_check.sv``), every
  store bit that a PDCCH decode uses is written before ``table_ready``
  rises. Store bit z is written by the pattern entry whose value is 139 - z
  (payload bits) or z (CRC bits), so the walk writes it in a fixed cycle and
  lane whatever A is, and the check names, for every cycle of a walk, the
  store bits already written and those in the write registers. The timing
  invariants of the walk hold for both kinds, and a UCI table stays ready
  for as long as its walk runs.
- seq: ``hps_scl_seq`` and ``hps_scl_crc`` connected as ``hps_scl``
  connects them, all other inputs free (``hps_scl_seq_table_check.sv``): the
  sequencer issues a step of a node with information bits, and the window of
  such a node is loaded, only while the table is ready.

m199 loads the operand registers of ``hps_scl_llr`` also in cycles without
a valid step and in bypass steps, and m216 (m74 of old) loads operand b of a
source stage of one row as zero. One harness proves both, in three tasks,
each by induction with bitwuzla:

- llr: a miter of ``hps_scl_llr`` against the mutant's copy, whose 16 RAMs
  are replaced by free read data tied to the matching RAM of the other copy
  (``hps_ram_tp_free.sv``), with the RAM ports of the copies asserted equal.
  The operands of the copies match wherever a step reads them
  (``hps_scl_llr_miter.sv``).
- pe: two copies of ``hps_scl_pe`` whose operands match only where the step
  reads them give equal results and registered outputs
  (``hps_scl_pe_miter.sv``). Operand a is read only in a valid step that is
  not a bypass, and operand b only in such a step of stage 5 or above.
- seq: ``hps_scl_seq`` with free inputs issues its steps and runs its step
  pipeline as the other two tasks assume: each stage copies the one before,
  with valid cleared on reset, flush or a dead decode, every step has a
  stage of 10 or less, and a bypass step a stage below 5
  (``hps_scl_seq_step_check.sv``). It assumes only N of 32 to 1,024 and
  nodes aligned to their own size, as the node list gives them.

The tasks chain by hand, not in the tool: the operands of a cycle come from
registers, so they depend on write data of earlier cycles only, and the
results of llr and pe combine by induction over the cycles.

m20 captures the loopback LLR pair of ``hps_chan`` on every retire. The
miter ``hps_chan_miter.sv`` holds the unit and its mutant copy from any
common state, with free stand-ins for the noise source and the amplitude
unit tied between the copies (``hps_chan_free.sv``), and asserts equal
outputs and registers. It assumes that a beat without a symbol is the last
of its job, which ``hps_rm_chk`` asserts in simulation (``a_closing_is_last``).

The miters were shown able to fail. The m48 miter without its begin
assumption and the m80 miter against a copy whose read stage drops the
epoch do not prove, and a bounded check of eight cycles fails them in
cycles 2 and 3. With the restamp of OK entries only, the m80 miter fails the
same bounded check in step 4 against a copy that also restamps the entries
that have ended. The m40 bank miter without its assumption fails in cycle 3,
and the decode check fails at once without the APB4 rule. For m72, bounded
checks (SymbiYosys ``mode bmc``, the m72 files with one change each) fail
every task on a broken copy: the crc miter against a mutant copy whose
order table drops the writes of lane 7 (a written store bit differs in
cycle 3) and, without its window assumption, against m72 itself (the stray
entry reaches a window offset under its hit flag in cycle 3), both from an
all-zero start state; the walk task on a copy whose walk stops one count
early (a walk invariant fails in cycle 21, and without the invariants the
table is ready with unwritten store bits in cycle 22); and the seq task on
a sequencer that starts a node with information bits without
``table_ready`` (cycle 3).
On the RTL before the PBCH decode direction, the m180 miter failed a
bounded check of eight cycles in its first step against a copy that clears
the mask for ``mask_to`` up to one, and against one whose ``mask_to`` steps
down by 63 instead of 64 per beat. With the mask port, it fails against a
copy whose report valid stays low after a header, and against one that sets
the request flag in every idle cycle.
m24 and m142 fail against copies with ``(ChunkIdxW + 1)'(2) <<`` and
``n_pick >= n_limit - 1``, with the counterexample printed (for m142 a PDCCH
job with e_log 8 and k8_log 13). For m199 and m216, an LLR copy that zeroes
operand b at stage 5 fails the llr task, a processing element that reads
operand b at stage 4 fails the pe task, and a sequencer that issues a bypass
after a stage-6 step fails the seq task. The m20 miter fails against a copy
that captures the pair at odd symbols, and without its assumption on the
symbol stream.

Waived rows
~~~~~~~~~~~

No row is waived. m20 and m199, waived before on an argument, are proved
equivalent by the miters above.

Maintaining the table
---------------------

The table is the record of the draws and keeps every row. A later draw only
adds rows, with new ids, and they are committed before they run. A row
leaves the table only when its line is gone or its fault does not build.
When the RTL moves, a row whose identical line is found elsewhere in the same
file gets the new line number. A new survivor gets a directed test or check
in the unit's testbench or an equivalence proof run by ``make
mutant-proofs``. A survivor that has neither fails the run unless it is
waived with its reason, and the table waives at most two rows; the waived
rows are listed in the known issues.
