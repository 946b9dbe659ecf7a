hps_rm
======

hps_rm turns a codeword into the job's E rate-matched, scrambled bits and
hands them to hps_chan as QPSK bit pairs, one pair a cycle. It holds one job
at a time, with its codeword in a 512-bit buffer, and takes the next job from
hps_enc once the last beat of the current one has been taken.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - port
     - modport
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - only ``kill`` is used
   * - ``codeword``
     - ``hps_cw_if.sink``
     - job, construction record and codeword from hps_enc
   * - ``sym``
     - ``hps_sym_if.source``
     - one beat a cycle to hps_chan

Beats
-----

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 56

   * - beat
     - has_symbol
     - last
     - content
   * - pair i of an OK job
     - 1
     - i = E/2 - 1
     - ``bits`` = {f_2i, f_2i+1}, status OK
   * - token
     - 0
     - 1
     - ``bits`` zero, the job's status
   * - closing beat of a killed job
     - 0
     - 1
     - ``bits`` zero, the kill status

An OK job sends exactly E/2 beats (54 for AL 1, 864 for AL 16). Every beat
carries the whole job. The job fields stay the same over all beats of a job
and the status is the one the job had when the beat was formed, so a beat
waiting on ``sym.ready`` never changes.

Normal operation
----------------

After a job is accepted, one prepare cycle loads the Gold registers and the y
index, and pairs then issue one a cycle into a four-stage pipeline:

- y positions n and n + 1 of the two bits, and their Gold bits
- codeword positions J(n) and J(n + 1)
- the 64-bit codeword chunk that holds each position
- the bit itself, XORed with its Gold bit, into the output register

The whole pipeline advances when the output register is empty or its beat is
taken, so backpressure stops it without a skid buffer. The y index starts at
N - E for puncturing and 0 otherwise and steps by two. With repetition it
wraps from N - 2 to 0, and E and N are both even, so the two bits of a pair
never straddle the wrap.

The sub-block interleaver is computed per position: with shift = n - 5,
J(y) = P(y >> shift) << shift | (y mod 2^shift), P from ``hps_rom_pkg``.

Gold sequence
~~~~~~~~~~~~~

x1 and x2 are 31-bit registers with x(k) at bit 0. The state of x1 after 1,600
steps from its fixed start is a constant. The state of x2 after 1,600 steps is
M c_init, with M the 31 x 31 matrix over GF(2) whose column j is the state
reached from unit state j, and both constants are built at elaboration. The
prepare cycle applies M to c_init = (n_RNTI 2^16 + n_ID) mod 2^31 from the
job's UE snapshot. Each pair then takes c(2i) from bit 0 and c(2i + 1) from
bit 1 of x1 XOR x2, and both registers step twice.

Throughput
~~~~~~~~~~

A job occupies hps_rm for E/2 + 6 cycles with ``sym.ready`` high: one to
accept, one to prepare, E/2 issue cycles and four pipeline cycles, and its
last beat must be taken before the next job is accepted. hps_dci, hps_cons and
hps_enc work on the following jobs meanwhile, so the generate front sends a
slot of jobs at one pair a cycle with 6 cycles between jobs. The testbench
measures this gap on every job of its sweep.

Special cases
-------------

Tokens
~~~~~~

A job whose status is not OK when it reaches the issue step sends one beat
with ``has_symbol`` and ``bits`` clear and ``last`` set, carrying its status.

Kill
~~~~

A kill that names the slot of the OK job in hps_rm, or of a job accepted in
the kill cycle, sets the kill status at the next edge. The pairs already in
the pipeline behind the output register are dropped, and a beat that is in the
output register stays there until taken. The next beat is then the closing
beat, and no more pairs of the job follow.

We decided one exception. When the beat in the output register at the kill is
the job's last pair, that beat ends the job and no closing beat follows,
because the packet is already complete. hps_chan sees the same kill and
decides itself what the job reports.

Reset
~~~~~

``sym.valid`` is low from the first reset edge, and ``codeword.ready`` is high
in the idle state, reset included. A job in hps_rm at reset is lost with its
partial packet.

Verification
------------

The testbench under ``dv/unit/dci`` connects hps_dci, hps_cons, hps_enc and
hps_rm as in hps_top, and drives the second port of hps_cons with the client
model of the hps_cons testbench. Expected values come from
``hps_m_encode_dci`` of the C reference model over DPI. It checks c' and the
construction at ``cbits``, d at ``codeword`` and every beat at ``sym``
against f, plus the job fields, the status and the framing of every job.

- Sweep: every A from 12 to 140 at every AL with K <= E, back to back with a
  ready sink, which is where the gap between jobs is measured. The test fails
  if a gap reaches 100 cycles.
- Random phase: 400 jobs with random A, AL, CCE, n_ID and n_RNTI, bad
  descriptors of each kind (A out of range, AL code 5 to 7, CCE + AL of 76
  and above), tokens of every status, gaps, 25% backpressure, two resets in
  mid-traffic with the job held on ``job_in`` over the reset, and kills. Kills
  land at random cycles, at scheduled times up to 150 cycles after a job's
  dispatch (so that they meet it in hps_dci, hps_cons and hps_enc), and on
  the cycle where a last pair waits in the output register.
- For a job killed in flight the testbench requires that at most one pair is
  taken after the kill, and only if it was waiting in the output register at
  the kill, that the job then ends with a closing beat carrying the kill
  status, and that no closing beat follows a last pair that was waiting. An
  invalid job killed before its check may report either INVALID or the kill
  status.

The bound checker ``hps_rm_chk`` holds:

- valid outputs low from the first reset edge
- ``sym`` held while stalled
- pairs only with status OK, exactly E/2 of them per OK job with ``last`` on
  the final one
- a beat without a pair has ``last`` set, a status other than OK and zero
  ``bits``
- the job fields unchanged between beats of one job
