hps_cons
========

hps_cons builds the polar code for one (K, E) request at a time. It derives N
and the rate-matching mode with integer compares, then walks the reliability
sequence eight positions a cycle from the most reliable end and sets the first
K positions that rate matching leaves usable in an information bitmap. It
serves two clients, hps_dci for generate jobs and hps_srch for decode
entries, and both clients send requests of both kinds.

A UCI request differs from a PDCCH one in three ways. N may reach 1,024
(n_max = 10), K may reach 1,023 and E 8,192, and for K of 18 to 25 (A of 12
to 19 with CRC6) the response also marks three parity-check positions in a
second bitmap.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - port
     - modport
     - use
   * - ``gen_port``
     - ``hps_gen_cons_if.server``
     - generate client (hps_dci)
   * - ``srch_port``
     - ``hps_cons_if.server``
     - search client (hps_srch)

Both ports carry ``cons_req_t`` (``kind``, ``k``, ``e``) and ``cons_rsp_t``.
The response holds ``n_log2``, ``mode`` (repetition, puncturing or
shortening), ``info`` with bit u set for an information position u and
``pc`` with bit u set for a parity-check position, both 1,024 bits wide. A
PDCCH response has ``pc`` clear and ``info`` clear above bit 511. The
response is driven on both ports, and ``rsp_valid`` is raised only on the
port of the client that owns the request. The engine does not know which
port a request came from, so a request gives the same response with the
same cycle count on either port.

Arbitration
-----------

A request is accepted only when the engine is idle, so one request is in
progress at a time and the response must be taken before the next is
accepted. When both clients ask in the same idle cycle, the one that was not
served last wins. A client's request is never accepted in a cycle where that
client asserts ``flush``.

The kind of a request plays no part in the arbitration. A UCI request that
meets a request of either kind from the other client, and loses, waits for
the whole construction of the other request (up to 138 cycles, plus the time
the other client takes to accept its response) and then wins the next idle
cycle. With both clients busy the engine alternates between them.

Normal operation
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - state
     - cycles
     - work
   * - size, log
     - 1
     - ceil(log2 E), ceil(log2 8K) = 3 + ceil(log2 K), 16K < 9E
   * - size, N
     - 1
     - n1 from 8E <= 9 2^(ceil(log2 E) - 1), n = max(min(n1, n2, n_max), 5),
       with n_max 9 for PDCCH and 10 for UCI
   * - size, mode
     - 1
     - mode, bounds of the excluded ranges, walk start
   * - walk
     - up to N/8
     - one row of eight positions a cycle
   * - drain
     - 3 to 5
     - the walk pipeline empties
   * - parity move
     - 0 or 1
     - UCI with n_PC^wm = 1 only, see Parity-check positions
   * - respond
     - 1 or more
     - response offered until taken

From acceptance to ``rsp_valid`` takes at most N/8 + 8 cycles for PDCCH, 12
for N = 32 and 72 for N = 512, and at most N/8 + 10 for UCI, 138 for
N = 1,024. The walk stops once all positions are picked, so repetition at
N = 512 answers within 31 cycles. The bound checked by verification is
N/8 + 16.

Reliability rows
~~~~~~~~~~~~~~~~

The 1,024-entry reliability sequence of ``hps_rom_pkg`` is reordered at
elaboration into one table per N, holding only positions below N, most
reliable first, eight to a row (N/8 rows for each N, 252 rows in all). A walk
reads one row a cycle and never meets a position at or above N, which is why
N = 32 also takes only four rows.

Exclusion test
~~~~~~~~~~~~~~

Each position u of a row is tested on its own, with no search. With
B = N/32, the inverse of the sub-block interleaver is
J^-1(u) = Q(u div B) B + (u mod B), where Q is the inverse of the 32-entry
pattern, also built at elaboration. Position u is excluded when:

- puncturing and J^-1(u) < N - E (punctured)
- puncturing and u < T, with T = ceil(3N/4 - E/2) when 4E >= 3N and
  T = ceil(9N/16 - E/4) otherwise
- shortening and J^-1(u) >= E (shortened)

Repetition excludes nothing.

Walk pipeline
~~~~~~~~~~~~~

The walk is four stages: row read, exclusion test, pick and bitmap write. The
pick stage keeps a count of positions still wanted and picks a kept lane when
the number of kept lanes ahead of it in the row is below that count, so the
K-th pick is exact even within a row. Rows issued after the count reaches
zero pick nothing.

Parity-check positions
~~~~~~~~~~~~~~~~~~~~~~

With n_PC = 3 the walk picks K + 3 positions, and the picks come in
reliability order, so each pick has a rank. We keep two more counts beside
the one of positions still wanted, and compare the lanes against them in the
same way:

- a pick of rank below K + n_PC^wm goes to ``info``, the others to ``pc``,
  so without the weighted bit the three least reliable picks are
  parity-check positions and with it the two least reliable are
- a pick of rank below K is a candidate for the weighted bit

With n_PC^wm = 1 (E - K + 3 > 192) a fifth stage takes the candidates of
each row, one row behind the bitmap write, and keeps the one of least row
weight seen so far. The row weight of position u is 2^w(u) with w(u) the
number of ones in u, so we compare w(u). Lanes are in reliability order and
the kept candidate is replaced only by a strictly lighter one, so ties go to
the more reliable position. In the parity move cycle that position leaves
``info`` and enters ``pc``, which leaves K positions in ``info``.

A PDCCH request never sets ``pc``, never enables the fifth stage and never
visits the parity move, which keeps its cycle count unchanged.

Special cases
-------------

Flush
~~~~~

``flush`` from the client that owns the request in progress returns the
engine to idle at the next edge, from any state including respond, and the
response is never offered. A flush from the other client only blocks that
client's own request in that cycle. A client must hold ``req_valid`` and
``rsp_ready`` low while it flushes and may drop ``req_valid`` without a
handshake only in a flush cycle.

Requests
~~~~~~~~

PDCCH requests must have 1 <= K <= E and E <= 1,728, and UCI requests
K + n_PC <= E and E <= 8,192. hps_srch never sends K > E, and hps_dci sends
only checked descriptors. Should a walk run out of usable positions before
its last pick, the response carries the positions found. No request of the
verification sweep, which holds every PDCCH pair, does so.

Reset
~~~~~

``rsp_valid`` comes from the state register and is low from the first reset
edge. ``req_ready`` follows the request inputs in the idle state and may be
high in reset, which is harmless because both clients are reset in the same
cycles. A request in progress at reset is lost.

Verification
------------

The testbench under ``dv/unit/cons`` drives both ports, each with its own
client model, against ``hps_m_cons`` and ``hps_m_uci_cons`` of the C
reference model over DPI. The PDCCH requests are every K from 36 to 164
against E of 108, 216, 432, 864 and 1,728 (K <= E), split between the two
ports, and every K from 4 to 31 against every E from K to 80 on the search
port, which covers N = 32 and 64 in all three modes. The generate port then
sends UCI requests, and the search port sends the same set with its own
random pairs, spread evenly through its small PDCCH sizes:

- K of 18 to 25 with E - K + 3 of 192 and 193, the two sides of the weighted
  parity-check bit, and with E of K + 3, 64 and 8,192
- the puncturing and shortening boundary at N = 1,024 (K = floor(7E/16) and
  one more, E of 600, 700, 767, 768, 1,000 and 1,023)
- K of 1,023 with E of 1,023, 1,024 and 8,192, and K of 864 with E of 4,096
- 400 random pairs on the generate port and 300 on the search port, 30
  percent of them with K of 18 to 25

The clients add random gaps, response backpressure, flushes both before and
after acceptance, and two resets in mid-traffic with the request held over
the reset. Both ports are busy together for most of the run. A flushed or
reset request is sent again, so every request is checked once. The test
fails unless each port has at least 10 UCI requests accepted after waiting
on a UCI construction of the other port.

The bound checker ``hps_cons_chk`` holds:

- valid outputs low from the first reset edge
- K > 0 and K <= E on every request, E <= 1,728 and K <= 164 for PDCCH,
  and E <= 8,192 for UCI, on both ports
- one grant at a time, no grant while a request is in progress, no grant in a
  flush cycle
- requests held until accepted or flushed, responses held until taken
- a response only on the owner's port, none after its owner's flush
- a client quiet during its flush
- on both ports, n in 5 to 9 (10 for UCI), no position at or above N,
  exactly K positions in ``info``, ``pc`` apart from ``info`` with three
  positions for UCI K of 18 to 25 and none otherwise
- the response within N/8 + 16 cycles of acceptance
