hps_scl
=======

hps_scl is one SC list decoder core. It decodes a candidate of N = 32 to 512
with eight paths, each with 32 min-sum f and g elements, following the
decoder rules of the Coding conventions note bit for bit. The tree is cut into
Rate-0 nodes and single bits. Every stage below the root has eight physical
LLR arrays and eight partial-sum arrays, and a path reaches its parent's data
through per-stage pointers, so a split copies pointer rows and never data.
The core keeps two halves of channel memory, decodes from one while rate
recovery fills the other, and latches every decode into a result register that
the search controller releases.

The core is split into these modules.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - module
     - job
   * - ``hps_scl``
     - wiring, the step pipeline registers, completion and result assembly
   * - ``hps_scl_ctrl``
     - command intake, buffer halves, flush, decode lifecycle, cycle count
   * - ``hps_scl_chmem``
     - channel memory, 2 x 512 x 8 bits in flops, four writes a cycle
   * - ``hps_scl_nodes``
     - node classifier and node list
   * - ``hps_scl_seq``
     - node sequencer, issues steps, leaves nodes, orders combines
   * - ``hps_scl_llr``
     - LLR arrays, read register and path crossbar
   * - ``hps_scl_pe``
     - 32 f and g elements of one path, lane routing, Rate-0 penalty
   * - ``hps_scl_ps``
     - partial-sum arrays and the combine network
   * - ``hps_scl_path``
     - metrics, base, pointer rows, decided bits, CRC accumulators,
       candidates and selection update
   * - ``hps_scl_crc``
     - CRC order of the information bits, syndrome columns, check constant
   * - ``hps_scl_result``
     - result register
   * - ``hps_sort``
     - 16-to-8 selection, see its own note

Internal types are in ``hps_scl_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 28 54

   * - port
     - interface and modport
     - use
   * - ``clk``, ``rst_n``
     -
     - clock and synchronous reset
   * - ``slot_bus``
     - ``hps_slot_if.sink``
     - only ``kill`` is used
   * - ``chbuf``
     - ``hps_chbuf_if.core``
     - ``spare_free`` out, up to four writes a cycle into the spare half
   * - ``cmd``
     - ``hps_dec_cmd_if.sink``
     - decode commands, one for each filled half
   * - ``result``
     - ``hps_core_result_if.source``
     - result register, released by ``ready``

While ``rst_n`` is low, ``spare_free``, ``cmd.ready`` and ``result.valid`` are
low. In the first cycle after reset the spare half is free and a command can
be taken.

Commands and buffer halves
--------------------------

Each half is free or busy. A spare pointer names the half that rate recovery
writes, and ``spare_free`` is high while that half is free. The pointer moves
to the other half whenever its own half turns busy and the other one is free.

- A command is taken when no command is pending and the spare half is free.
  Its half turns busy and becomes the pending decode's half.
- The pending decode starts when no decode is active, or in the cycle the
  active one hands its result over. Its half becomes the active half.
- The active half turns free when the decode completes, even if the result
  register is still full, so rate recovery can fill it while the core waits.
- A decode that completes while the result register is full waits at its end
  with its path state intact. It is latched in the cycle the register is
  released, and the pending decode starts in that cycle.

The channel memory has two rows of 32 LLRs as its read port, for the root
step, and four write ports with a mask. Ports are applied in order, so port 3
wins on a shared address.

The result register holds the command's entry and generation, per path the
failed flag, the full metric, the syndrome and the 164 decided bits in CRC
order (bit p is c_p, bits from K up are zero), and the decode cycle count.
The full metric is base plus path metric, saturated at 65535. The syndrome of
a path is its CRC accumulator XOR the check constant. The cycle count runs
from the cycle after the start to the cycle in which the result is complete,
both included, and does not count time spent waiting for the result register.
It saturates at 65535.

Node list
---------

At the start the information bitmap and n are latched. In the next cycle the
classifier builds one flag tree: rate0[s][j] is set when all 2^s leaves of
node j at stage s are frozen. From the following cycle the list generator
walks the leaves in order and pushes one node a cycle into a four-entry queue.
At leaf i the node is the largest Rate-0 subtree that starts at i (stage s at
most n, i a multiple of 2^s), otherwise a single bit. Each entry carries the
kind, the stage, the first leaf and a flag for the node that ends at leaf
N - 1. The first node is at the sequencer three cycles after the start.

The node kinds are an enumeration in ``hps_scl_pkg``. Rate-1, REP and SPC
nodes are added as further flag trees in the classifier, further kinds in the
enumeration, and further sinks for the final step of a node (see below). The
sequencer's descent, combine and selection paths do not change, because a node
of any kind is entered by the same descent and left by the same combine, which
takes the node's own partial sums as its input.

Datapath steps
--------------

A step computes one row of 32 outputs of one stage for all eight paths. Stage
s has max(1, 2^s / 32) rows, so a stage of 2^s outputs takes
ceil(2^s / 32) steps. The sequencer issues at most one step a cycle, and a
step moves through five stages.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - read
     - the row or rows of the source stage s + 1 are read from all eight
       arrays (or from the active channel half when s + 1 = n) and registered
   * - cross
     - each path takes the array that its pointer for stage s + 1 names, and
       a g step also reads the path's own partial sums of stage s, both
       registered
   * - compute
     - lane routing, f or g, written to the path's own array at stage s, the
       pointer for stage s set to the path itself, and the result registered
   * - output
     - the result register feeds the next step's bypass, the leaf LLR to the
       candidates, and the Rate-0 penalty sum of the row, which is registered
   * - penalty
     - the row's penalty is added to each live path's metric, saturating at
       1023

Stages of 32 outputs and more read rows r and r + rows(s) of the source.
Smaller stages find both halves of their parent in one row, a_j in lane j and
b_j in lane j + 2^s. A step that follows a one-row step of the same descent
takes that row from its own result register instead of the crossbar, so a
descent through stages 5 to 0 issues one step a cycle. A step after a stage
of several rows reads its own array and waits two cycles for the last row to
be written. Stage 0 is never a source and is not stored.

f is ``sign(a) sign(b) min(|a|, |b|)`` with sign(0) = +1, and g is
``b + (1 - 2u) a`` clamped to -127..+127, as in the Coding conventions note.

Node schedule
-------------

The descent of a node at leaf i > 0 starts with g at stage ctz(i), the right
child below the common ancestor with the previous leaf, and continues with f
down to the node's stage. The first node starts with f from the root. Its
final step has the node's sink.

- Rate-0 node. The final step's rows add their penalty, the sum of -alpha
  over the node's inputs with alpha < 0, to every live path. The next node
  issues two cycles after the node's last row, so that the last penalty
  reaches the metrics before any later split reads them.
- Single bit. The leaf LLR is in the result register three cycles after the
  leaf step issues. In that cycle the candidates go to hps_sort, whose
  selection comes out three cycles later. The next node issues in that same
  cycle, six cycles after the leaf step.

A node ends with a combine from its stage up to the next left child, at stage
t = ctz(i + 2^s) (no combine after the last node). For every path,
beta_t[j] is R[j mod 2^s] XOR the sum, over the stages s' from s to t - 1
with bit s' of j clear, of L_s'[j mod 2^s'], where L_s' is the partial sum of
the left child at stage s', read through the path's pointer, and R is the
node's own partial sum (zero for Rate-0, the selected bit for a single bit).
beta_t is written to the path's own array at stage t and the pointer set to
the path. A Rate-0 node's combine is in the cycle the next node issues. A
single bit's combine is in the cycle after its selection, because it needs the
new pointer rows, and the next node's g, which crosses in that same cycle,
takes its partial sums from the combine network instead of the array.

The g step of a node always reads its partial sums from the path's own array,
because the combine of its left sibling has just written them there.

Lazy copy
---------

Each path l has a pointer row for the LLR arrays and one for the partial-sum
arrays, one 3-bit pointer per stage. A step always writes array l and points
l at it. A selection copies each survivor's parent's two rows. This is safe
because every path works on the same node: a step reads stage s + 1 and
writes stage s, and a combine reads stages below t and writes stage t, so no
array is written while another path can still need its old contents.

Path state and selection
------------------------

At the start path 0 is live with metric 0 and the base is 0, and paths 1 to 7
are failed. At a single bit, live path l offers candidate 2l with metric m_l
and 2l + 1 with ``m_l + |alpha|`` when bit 1 differs from the hard decision, and
the other way round otherwise. The penalized metric saturates at 1023. At an
unmasked CRC bit p_i the candidate that differs from the path's own check
value is not live.

When the selection comes out, survivor r takes its parent's pointer rows,
decided bits and CRC accumulator, writes its bit at the CRC order position
of the information bit, and takes the selected metric less the metric of
rank 0. The base adds the metric of rank 0 and saturates at 65535. Ranks
without a live candidate are marked failed. When no rank is live the
sequencer stops and the decode completes with every path failed.

CRC
---

The decided bits are kept in CRC order, and each path keeps a 24-bit CRC
accumulator beside them. A payload bit a_k that is one adds the column
S^(A-1-k)(poly) to the accumulator, S being one register shift with a zero
input, and a CRC bit p_i that is one adds bit 23 - i. The syndrome is the
accumulator XOR the constant S^A applied to the register after the 24 leading
ones. The check value of p_i (i < 8) is bit 23 - i of the same sum. The CRC
interleaver puts every CRC bit after the payload bits it covers, and p_i
touches no other bit 23 - i', so that bit of the accumulator is final when
p_i is decided.

At the start ``hps_scl_crc`` registers the 164 flags pattern[m] >= 164 - K of
the interleaver ROM, then walks the columns eight a cycle into a table of
140 x 24 bits together with the constant, in ceil(A/8) cycles. An iterator
then finds the next kept pattern entry, maps it to the position
pattern[m] - (164 - K) and looks up its column, one stage each, into a
two-entry queue. A selection pops one entry. The sequencer starts a single bit
only when the queue holds an entry beyond the one an outstanding selection
still uses, which also holds the first split until the table is complete.

Flush and reset
---------------

A kill with ``srch_en`` whose ``srch_slot`` is the slot of the pending or the
active command drops that command and frees its half. For the active decode
the sequencer, node list, CRC walk, sorter and step pipeline return to idle in
that cycle, and no result is produced. A command taken in the kill cycle with
that slot is dropped at once. The result register is not touched, since a
result already latched is matched to its entry by the generation bit.

Reset clears the lifecycle, the halves, the spare pointer, every valid flag
and the path state flags. Memory contents are not reset. A decode writes
every array row before it reads it, and rate recovery writes every channel
position below N.

Memories
--------

All storage is in flops. No array is over 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 36 28 36

   * - storage
     - size
     - arrays
   * - channel memory
     - 2 x 512 x 8 bits
     - two halves of 4,096 bits
   * - LLR arrays, stages 1 to 8
     - 8 x 510 x 8 bits
     - 64, one per path and stage, at most 2,048 bits
   * - partial-sum arrays, stages 0 to 8
     - 8 x 511 bits
     - 72, at most 256 bits
   * - pointer rows
     - 2 x 8 x 9 x 3 bits
     -
   * - decided bits and CRC accumulators
     - 8 x (164 + 24) bits
     -
   * - syndrome columns
     - 140 x 24 bits
     - 3,360 bits
   * - node flag tree
     - 1,023 bits
     -
   * - step registers (read, cross, result)
     - 8 x (512 + 512 + 256) + 512 bits
     -
   * - result register
     - 1,664 bits
     -

Decode cycles
-------------

The first node reaches the sequencer three cycles after the start and its
first step issues in the next cycle. A first node that is a single bit also
waits for the column table. Measured by ``make -C dv/scl cycles`` with
codewords at N = 512:

.. list-table::
   :header-rows: 1

   * - K
     - AL 4 (puncturing)
     - AL 8 and 16 (repetition)
   * - 36
     - 410
     - 410
   * - 81
     - 796
     - 796
   * - 164
     - 1,373
     - 1,400

A single bit costs six cycles from its leaf step to the next node, plus one
cycle for each step of its descent. Rate-0 nodes and single bits alone do not
meet the 1,000 cycles of the decode latency target for large K. Rate-1 and SPC
nodes remove most descents and let a node make its splits on consecutive
cycles, since the sorter takes a set every cycle.

Decisions
---------

We settled these points where the contract left them open.

- The syndrome is accumulated bit by bit, so the 24 parity trees over 164
  bits per path are not needed. The accumulator gives the check value of
  every unmasked CRC bit and the final syndrome from one 24-bit XOR per
  decided bit.
- The node list is a four-entry queue filled one node a cycle from the flag
  tree, not a full list, because the sequencer never needs more than the next
  node and a full list of up to 512 entries would cost more flops than the
  flag tree.
- A flushed decode produces no result. The search controller frees the entry
  on the same kill.
- A decode's half is freed when the decode completes, not when its result is
  latched.
- Early termination is built but cannot occur in this build. A single bit
  keeps at least as many live paths as before the split, and an unmasked CRC
  bit keeps exactly as many, so the list never empties without the metric
  stop.
- N = 32 cannot carry K >= 36 bits, so the smallest code a decode meets is
  N = 64. The datapath handles n = 5 like any other n.

Verification
------------

The testbench in ``dv/scl`` acts as rate recovery and as the search
controller. It fills the spare half with random gaps and write masks, offers
the command, releases results with random backpressure and checks every
result against ``hps_m_scl_decode``: every path's failed flag, and for live
paths the full metric, the syndrome and all 164 bits. Decodes cover N = 64 to
512 and A = 12 to 140 with uniform random LLRs, small LLRs (many ties),
extreme LLRs (zeros and +-127) and encoded codewords with noise, under every
rate-matching mode. Directed parts hold the result register across three
decodes and flush the waiting one, flush the active and the pending decode,
reset in mid-decode with a buffer write in the first cycle after it, and
measure the cycles above. The bound checker ``hps_scl_chk`` asserts the
handshakes, the buffer half rules, flush to idle, the step and combine ranges,
that a selection never meets another path state update, and that full metrics
never decrease across a selection or a Rate-0 penalty.
