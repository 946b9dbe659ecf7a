hps_llrbuf
==========

hps_llrbuf holds the channel LLRs of two slots. Bank s mod 2 is filled during
slot s, from the receive stream and from loopback, and is read during slot
s + 1 by rate recovery while the other bank fills. Each bank is 2,048 words of
four 6-bit LLRs, and it is kept as four identical replicas so that the four
read ports never contend. That gives eight single-port RAMs of 2,048 x 24 bits
behind ``hps_ram_sp``. Writes go to all four replicas of the fill bank at
once, and read port k reads replica k of the bank it names.

A valid bit per word, held in flops, records whether the word was written
since its bank was last cleared. A read of a word whose bit is clear returns
four zero LLRs, so RAM contents never need a reset and a bank never shows data
from two slots back.

Write port
----------

One write port serves the stream and loopback. A loopback write is decided
in the cycle it arrives and a stream beat in the cycle it is handled. Either
is written one cycle later, with the bank latched in the deciding cycle, so a
write decided just before a slot start still lands in the old slot's bank.

- A loopback write (``loop_wr.valid``) is always accepted (``loop_wr.ready``
  is tied high). It goes to the fill bank at ``loop_wr.addr``.
- A stream beat that meets a loopback write is held and handled in the next
  cycle without one.
- When a stream beat and a loopback write reach the same word in different
  cycles, the later write holds.

Receive stream
--------------

A beat carries four LLRs, LLR j in ``tdata`` bits 8j+5..8j, packed into a
word with LLR j in bits 6j+5..6j. ``tuser[15:0]`` holds the packet's slot and
``tuser[16]`` marks its first beat. The framing state is one open flag and a
12-bit word counter. Each beat is judged against the slot of the cycle in
which it is handled:

.. list-table::
   :header-rows: 1

   * - handled beat
     - outcome
   * - ``slot_loaded`` low
     - dropped
   * - slot before the current slot
     - dropped
   * - current slot, first beat
     - written at word 0, packet opened (closed at once if ``tlast``), counter
       set to 1
   * - current slot, packet open, counter below 2,048
     - written at the counter, which then increments
   * - current slot, no packet open, or counter at 2,048
     - dropped
   * - ``tlast`` on a current-slot beat
     - packet closed

A beat whose slot is after the current slot is held until that slot starts.
``slot_start`` closes any open packet, so the rest of a packet whose slot has
ended is dropped by its slot tag, and a beat of the new slot needs a first
beat before it is written. After reset no
packet is open, so beats are dropped until a first beat arrives in a loaded
slot. Every dropped beat gives one ``csr.llr_drop`` pulse in the following
cycle.

Held beat
---------

The port has a one-beat register behind it, and ``s_axis_llr_tready`` is a
flop that is cleared by reset and otherwise loads the next value of
``!held_q``. It carries no path from ``tvalid``, ``tuser`` or the reset. The
framing logic sees the
held beat when ``held_q`` is set and the port otherwise. It handles that beat
unless the beat's slot is after the current slot or ``loop_wr.valid`` is high,
and in those cases it loads or keeps the register. The register loads from
the port in every cycle in which it is empty, and ``held_q`` alone says
whether its contents count.

A held beat costs one cycle of ``tready`` after it is handled. A beat that
meets a loopback write transfers, waits one cycle and is handled, so each
loopback write costs a busy stream one cycle. A first beat of a later slot transfers, waits, and
is handled in the cycle of ``slot_start`` (the slot and fill bank have
already changed), so its word lands in the new fill bank after that bank's
clear. Reset clears ``held_q`` and discards the beat. ``tready`` is low in the
first cycle after reset and high from the second, which is R + 3 at the port.

The slot compare starts at the held register or at ``tuser`` (through a 2:1
multiplexer) and ends at ``held_q``, the framing state and the write
register, all inside the unit.

Valid bits
----------

The valid bits of both banks are 2 x 2,048 flops. They change on each edge in
this order, so a later rule overrides an earlier one:

1. A write landing in this cycle sets the bit of its word in its bank.
2. ``slot_start`` clears every bit of bank ``fill_bank`` (the new fill bank,
   since ``slot`` and ``fill_bank`` change in the cycle of ``slot_start``).
3. A range clear requested one cycle earlier clears the bits of words
   ``clear_first`` to ``clear_last`` of bank ``clear_bank``.

A range clear is pipelined over two stages. The first compares the range with
the 64 groups of 32 words (inside, first group, last group) and decodes the
word offsets within a group into two 32-bit masks. The second combines them
into the 2,048-bit mask and applies it. A clear requested in the same cycle
as a loopback write of the killed job therefore lands on the same edge as that
write and wins.

Reset clears both banks' valid bits, the framing state and the write and read
pipelines. RAM contents are not reset.

Read ports
----------

Each of ``rd0`` to ``rd3`` returns data ``LlrReadLatency`` (2) cycles after
``en``, with ``data_valid`` high in that cycle. The RAM and the valid bit are
read in the address cycle, the data is masked in the next and registered for
the port. The valid bit itself is returned on ``word_valid`` beside the
data, through two registers, so rate recovery can flag a UCI block that
reads a word nothing wrote (see hps_rr). A port reads the bank named by its ``bank`` bit. Rate recovery reads
only the search bank, which is never the bank being written, so a single-port
replica never sees a read and a write together. The checker asserts this,
and that a port's ``word_valid`` is the bit looked up in the address cycle
and its data are zero when that bit is clear.
Should it happen, the write wins and the read data is undefined.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - modport or direction
     - use
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - ``slot``, ``slot_loaded``, ``slot_start``, ``fill_bank``
   * - ``csr``
     - ``hps_csr_if.llrbuf``
     - ``llr_drop`` pulse per dropped beat
   * - ``s_axis_llr_*``
     - in, ``tready`` out
     - receive LLR stream
   * - ``loop_wr``
     - ``hps_llr_wr_if.sink``
     - loopback words and range clears from hps_chan
   * - ``rd0`` to ``rd3``
     - ``hps_llr_rd_if.slave``
     - read ports of rate recovery

Verification
------------

The unit testbench in ``dv/unit/llrbuf`` keeps a reference of both banks,
their valid bits and the held beat, applies each update on the edge given
above, and checks ``tready`` in every cycle, every ``llr_drop`` pulse and
every read on the four ports. It covers:

- beats before the slot is loaded, and a full packet with beats past word
  2,047
- future and past packets, and first beats of later slots under ``tvalid``
  gaps, held across the strobe that opens their window or across one strobe
  more
- loopback writes in the slot start cycle of a held beat and in runs of one
  to three cycles during a packet, and random collisions and range clears
  under traffic
- the remainder of a packet after the strobe followed by beats of the new
  slot without a first beat, and a first beat in mid-packet
- resets in mid-packet and with a beat of the next slot held, followed by a
  first beat, or a stale remainder, offered in reset and taken in the second
  cycle after it, with ``tready`` low in the first

Every read is checked for its data and for ``word_valid`` against the
reference's valid bit, and the run fails unless it has read both valid words
and words that are not valid.

The testbench counts held beats of each kind (later slot, loopback, handled
at a slot start, loopback after a hold, discarded by reset) and fails if any
count is zero.

Decisions
---------

- The slot test is made when the beat is handled, so a beat handled before
  the slot starts belongs to the old slot even if it is written after the
  start.
- A beat of the current slot with no open packet is dropped, which covers the
  beats after reset and after a slot start until the next first beat.
- A write decided just before a slot start lands in the start cycle. It
  reaches the bank being cleared only after a slot load that keeps the bank
  parity, and then it belongs to an older slot, so the clear wins.
- A range clear carries its own bank (``clear_bank``), because an overrun
  loopback job's words lie in the bank of the slot that has just ended.
