hps_scl
=======

hps_scl is one SC list decoder core. It decodes a PDCCH candidate of N = 32
to 512, a PBCH hypothesis or a UCI code block of N = 32 to 1,024 with eight paths, each with 32 min-sum f and g elements, following the
decoder rules of the Coding conventions note bit for bit. The tree is cut into
Rate-0, REP, Rate-1 and SPC nodes and single bits. Every stage below the root has eight physical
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
     - instances and their connections, no logic of its own
   * - ``hps_scl_ctrl``
     - command intake, buffer halves, flush, decode lifecycle, completion
       and early end, cycle count
   * - ``hps_scl_chmem``
     - channel memory, 2 x 1,024 x 8 bits in banked flop arrays, the clear
       and four plain or accumulate writes a cycle, and the register of its
       read port
   * - ``hps_scl_nodes``
     - node classifier and node list
   * - ``hps_scl_seq``
     - node sequencer, issues steps, leaves nodes, orders combines, step
       pipeline registers
   * - ``hps_scl_llr``
     - LLR arrays, read register and path crossbar
   * - ``hps_scl_pe``
     - 32 f and g elements of one path, lane routing, row sums
   * - ``hps_scl_ps``
     - partial-sum arrays, node beta select, the combine network and the
       read of one path's left children
   * - ``hps_scl_path``
     - metrics, base, pointer rows, node bits, decided bits, UCI parity and
       CRC registers, candidates, fork engine, checkpoints and selection
       update
   * - ``hps_scl_order``
     - least reliable lanes of one path's node inputs
   * - ``hps_scl_crc``
     - information order table, node windows, syndrome trees
   * - ``hps_scl_result``
     - UCI winner and payload walk, result formatting and result register
   * - ``hps_sort``
     - 16-to-8 selection, see its own note

Internal types are in ``hps_scl_pkg``. Each unit registers the command
fields that it reads in the start cycle (n in the sequencer, A in the CRC
unit and the result unit, the checkpoints in the path state). Signals between
the units leave a flop or keep to a shared timing budget, see the Timing note,
Decoder core.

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
     - ``spare_free`` out, the clear and up to four plain or accumulate
       writes a cycle into the spare half
   * - ``cmd``
     - ``hps_dec_cmd_if.sink``
     - decode commands, one for each filled half
   * - ``result``
     - ``hps_core_result_if.source``
     - result register, released by ``ready``

The core, rate recovery and the search controller are in reset in the same
cycles, so the core's handshakes are not gated by ``rst_n``. ``result.valid``
comes from a flop that the reset clears, and ``spare_free`` and
``cmd.ready`` follow the cleared halves and pending flag, so they are high
from the second reset cycle on. In the first cycle after reset the spare half
is free and a command can be taken.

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

The result register holds the command's entry and generation, per path the
failed flag, the full metric, the syndrome and the 164 decided bits in CRC
order (bit p is c_p, bits from K up are zero), and the decode cycle count.
The full metric is base plus path metric, saturated at 65535. The syndrome of
a path comes from its decided bit store (see CRC). The cycle count runs
from the cycle after the start to the cycle in which the result is complete,
both included, and does not count time spent waiting for the result register.
It saturates at 65535.

Channel memory
--------------

Each half holds 1,024 LLRs of 8 bits as two banks of 512 positions (rows 0 to
15 and rows 16 to 31 of 32 lanes), so no flop array is over 4,096 bits. The
root step reads rows r and r + rows(n - 1) of the active half, and both rows
are registered in the memory unit. Row r always lies in the lower bank. The
second row lies in the upper bank only when n = 10.

Rate recovery writes the spare half with the contract of ``hps_chbuf_if``:

- ``clear`` sets every position of the half to zero.
- A plain write (``wr_accumulate`` low) puts ``wr_data[p]`` at
  ``wr_addr[p]`` for every port p in ``wr_mask``. The PDCCH mode uses only
  this. If two ports name one position, the higher port wins.
- An accumulate write adds ``wr_data[p]`` to the position and saturates to
  -127..+127, in cycle order and then in port order, so a port that names
  the same position as a lower port of its cycle adds to that port's result.

A write is the map x -> clamp(x + shift, low, high) of the old value x.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - port
     - shift
     - low
     - high
   * - accumulate of d
     - d
     - -127
     - 127
   * - plain write of d
     - 0
     - d
     - d
   * - not in the group
     - 0
     - -128
     - 127

Applying (s1, l1, h1) and then (s2, l2, h2) is again such a map,
(s1 + s2, clamp(l1 + s2, l2, h2), clamp(h1 + s2, l2, h2)), and it does not
depend on x. The ports of a cycle that name one position therefore fold into
one map before the memory is read, and only the highest of them writes.

A plain write gives a map with low equal to high, and so does every fold
that holds one. Such a map carries a flag through the fold, and its write
takes low without reading the old value. The clamp would give the same
number, but a position that was never written would keep its unknown value
in a four-state run.

The write pipeline has these stages.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - input
     - the clear, the ports and the spare half are registered
   * - fold
     - address compares between the ports, maps of ports 0 and 1 and of
       ports 2 and 3 of each group folded, registered
   * - read
     - the two folds of each port joined, the four positions read from the
       spare half, registered
   * - apply
     - the map applied to the value read and the result written
       into the half

A position read in the read stage may be written by the apply stage in the
same cycle. The apply stage then takes the value that the previous write put
there, or zero if that write was a clear of the half. No other forwarding is
needed, because every earlier write has reached the array.

A write or clear that arrives in cycle t is in the array at the end of cycle
t + 3, and a root read in cycle t + 4 or later returns it. The writer offers
a command no earlier than the cycle of its last write, the decode starts at
least one cycle after the command is taken, and its first root read is in
cycle S + 4. The pipeline has therefore drained at least one cycle before
the first root read of a decode.

Node list
---------

At the start the information bitmap and n are latched. In the next cycle the
classifier builds four flag trees over the stages: rate0[s][j] when all 2^s
leaves of node j are frozen, rate1 when all are information, rep when all but
the last are frozen and spc when all but the first are information. The last
three are built up to stage 5 only. From the following cycle the list
generator walks the leaves in order and pushes one node a cycle into a
four-entry queue. At leaf i the node is the largest subtree that starts at i
of an allowed kind and size, as in the Coding conventions note, otherwise a
single bit. Each entry carries the kind, the stage, the first leaf, a flag for
the node that ends at leaf N - 1, the information index of its first
information leaf and its number of information bits (0, 1, 2^s or 2^s - 1).
The first node is at the sequencer three cycles after the start.

Datapath steps
--------------

A step computes one row of 32 outputs of one stage for all eight paths. Stage
s has max(1, 2^s / 32) rows. The sequencer issues at most one step a cycle,
and a step moves through these stages.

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
     - the result register feeds the next step's bypass and the node sinks,
       and the row sums over the node's lanes, one adder tree each, are
       registered
   * - sum
     - a Rate-0 row adds its row sums to the running sums of the paths,
       which are registered
   * - penalty
     - a Rate-0 row adds its sum to each live path's metric, saturating at
       1023, and a REP node offers its candidates

The row sums are the sum of -alpha over alpha < 0 (the Rate-0 penalty and the
all-zero REP candidate) and the sum of alpha over alpha > 0 (the all-one REP
candidate), over the node's own lanes.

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
down to the node's stage. The first node starts with f from the root. The
final step (every row of a Rate-0 node) has the node's sink, and its output
cycle is called O below.

A node can be the whole tree only at N = 32 (a Rate-1 or SPC node of a UCI
block). It has no descent. Its single step at stage n reads channel row 0
and passes it through the processing elements unchanged (source ``SrcRoot``),
so the node's first step is also its final step.

- Rate-0. Each row adds its penalty in the penalty stage. The next node
  issues three cycles after the last row, so that the last penalty reaches
  the metrics before any later node offers candidates.
- Single bit. The leaf LLR is in lane 0 in cycle O, and the candidates go to
  hps_sort in that cycle. The selection comes out three cycles later. The
  next node issues one cycle before it.
- REP. The candidates go to the sorter from the penalty stage, two cycles
  after O. The next node issues one cycle before the selection.
- Rate-1 and SPC. The fork engine runs the node, see below. The next node
  issues in the cycle of the last selection.

A node ends with a combine from its stage up to the next left child, at stage
t = ctz(i + 2^s) (no combine after the last node). For every path,
beta_t[j] is R[j mod 2^s] XOR the sum, over the stages s' from s to t - 1
with bit s' of j clear, of L_s'[j mod 2^s'], where L_s' is the partial sum of
the left child at stage s', read through the path's pointer, and R is the
node's own partial sum: zero for Rate-0 and the path's 32 node bits
otherwise. beta_t is written to the path's own array at stage t and the
pointer set to the path. The combine of a Rate-0, Rate-1 or SPC node is in
the cycle after the next node issues. The combine of a single bit or a REP
node is in the cycle after its selection, because it needs the new pointer
rows, and the next node's g, which crosses in that same cycle, takes its
partial sums from the combine network instead of the array.

Forks
-----

A Rate-1 or SPC node starts the fork engine in cycle O. Each path's 32 lanes
go to its own ``hps_scl_order``, which ranks the lanes by (\|alpha|, lane),
lanes outside the node last. It compares every pair of lanes, counts each
lane's rank and picks the lanes of ranks 0 to 7 with their magnitudes, one
registered stage each. In cycle O + 3 each path loads its node bits (the hard
decisions), the eight positions and magnitudes and the penalty of its first
fork. For SPC the parity of the hard decisions is known there, and an odd
parity flips bit r_0 and adds \|alpha_(r_0)| to the metric.

Fork f offers its candidates in cycle O + 4 + 4 f and takes its selection
three cycles later. Candidate 2l + 1 adds the path's fork penalty, which is
registered per path: \|alpha_(r_f)| for Rate-1, and for SPC the magnitude of
r_(f+1) plus or minus that of r_0, as bit r_0 matches its hard decision or
not. A survivor takes its parent's node bits, flipped at the fork's positions
when it chose 2l + 1, its parent's order and magnitudes, and the penalty of
the next fork computed from them.

In the cycle after the last selection the node bits are transformed to the
node's information bits, u = beta G over 32 lanes, and written into the
decided bit store (SPC drops u_0). Two cycles later the CRC check of the node
fails every live path with a nonzero syndrome bit at an unmasked CRC bit of
the node.

Lazy copy
---------

Each path l has a pointer row for the LLR arrays and one for the partial-sum
arrays, one 3-bit pointer per stage. A step always writes array l and points
l at it. A selection copies each survivor's parent's two rows. This is safe
because every path works on the same node: a step reads stage s + 1 and
writes stage s, and a combine reads stages below t and writes stage t, so no
array is written while another path can still need its old contents.

The partial-sum unit also has a read port for the result. ``pick_path``
names a path, and ``pick_left`` returns, from a register one cycle later,
the left-child partial sums of every stage of that path read through its own
pointers.

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - port
     - width
     - content
   * - ``pick_path``
     - 3 bits
     - path to read
   * - ``pick_left``
     - 1,023 bits
     - stage s (2^s bits) at bits 2^(s+1) - 2 down to 2^s - 1, valid one
       cycle after ``pick_path``

At the end of a decode the stages from the last node's stage up to n - 1 hold
the left siblings along the right spine of the tree, so the path's u bits are
the polar transforms of these segments followed by the last node's own bits.
The stages below the last node's stage hold older sums and are not used.

Path state and selection
------------------------

At the start path 0 is live with metric 0 and the base is 0, and paths 1 to 7
are failed. Candidates of a single bit, a REP node and a fork are formed as in
the Coding conventions note, every penalized metric saturating at 1023. At an
unmasked CRC bit of a single bit or a REP node the candidate that differs from
the path's check value is not live. The sorter holds at most one set, so
selections are at least four cycles apart. Besides the saturated candidate
metrics, the sorter receives each path's metric and each candidate's penalty
and compares those, so the candidate adders and their saturation are not on
the path into its compare register.

When the selection comes out, survivor r takes its parent's pointer rows,
decided bits and fork state, takes the selected metric less the metric of
rank 0, and for a single bit or a REP node writes its bit into the store and
sets its node bits to the chosen bit. The base adds the metric of rank 0 and
saturates at 65535. Ranks without a live candidate are marked failed.

When every path has failed, the decode ends in the cycle this is seen: the
sequencer stops, the step pipeline, the sorter, the fork engine, the node list
and the CRC walk are dropped, and the result is complete with every path
failed.

CRC
---

Each path keeps its decided bits in a 164-bit store. Payload bit a_p is held
at A - 1 - p and CRC bit p_i at 140 + i. With this order the syndrome column
of every store bit is a constant, S^z(poly) for z < 140 (S being one register
shift with a zero input) and bit 23 - i for CRC bit p_i. Each syndrome bit is a
fixed XOR tree over the store, registered after groups of 28 bits. It is
XORed with the constant S^A applied to the register after the 24 leading ones,
which a constant table gives by A, or with zero in PBCH mode. The syndrome is valid two cycles after a
store change. The result register takes the store reversed and shifted into
CRC order.

At the start ``hps_scl_crc`` walks the 164 entries of the interleaver pattern,
eight a cycle. Kept entry j (pattern value at or above 164 - K) is
information bit j, and its CRC position maps to a store bit, so the order
table holds j at that store bit. The walk takes cycles S + 1 to S + 21 and
the last writes land at the end of cycle S + 22, so the first node with
information bits can issue in cycle S + 23.

In the cycle after a node's final step issues, its window is registered: every
store bit whose table entry falls in the node's information range is marked
with its offset in the range, and the unmasked CRC bits of the node are
listed. A single bit or a REP node writes its chosen bit at the marked bit at
its selection, and a Rate-1 or SPC node writes u at the marked bits after its
last fork. The check value of p_i at a single bit or a REP node is bit 23 - i
of the path's syndrome, which is final because every payload bit it covers
was decided earlier.

Metric stop
-----------

The command's three checkpoints are latched at the start. In cycle O of
every node with information bits, checkpoint c fires when j_c lies in the
node's information range. Every live path whose full metric exceeds a firing
threshold fails in that cycle, and a single bit's candidates in that cycle
already leave it out. All earlier penalties, selections and CRC checks have
landed by cycle O. A threshold of 0xFFFF never fires, since a full metric
saturates at 65535.

UCI mode
--------

A command of kind UCI decodes one code block. The core takes ``cons.info``,
``cons.pc``, ``cons.n_log2`` and ``uci.long_crc`` from it and ignores the
PDCCH fields. The tree, the node kinds, the list and the sorter are those of
the PDCCH mode, with these differences.

- Information bit j is c_j, so the decode order is the payload order. The CRC
  unit raises ``table_ready`` in the cycle after the start and no node waits
  for the order table.
- No bit is written into the decided bit store, no CRC bit is checked on the
  way and the metric stop is off. A UCI decode therefore never loses a path.
- The node list takes the parity-check mask. A parity-check leaf is a node of
  its own (``NodePc``), and the flag trees count it as neither frozen nor
  information, so no Rate-0, REP or SPC node spans one. The sequencer steps
  it as a Rate-0 leaf. The filler bit is an ordinary information bit.
- Each path keeps a parity register and a CRC register, which a selection
  copies with the path.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - register
     - bits
     - contents
   * - ``parity``
     - 5
     - entry r is the XOR of the path's information bits u_m with
       m mod 5 = r
   * - ``crc``
     - 11
     - CRC6 (bits 5:0) or CRC11 register over the path's information bits in
       decode order, zero at the start

The cyclic register of TS 38.212 turns at every leaf and is fed by the
information bits only. We keep its contents by residue instead, so that a
parity-check bit at leaf n is entry n mod 5 and frozen leaves change
nothing. Each node of the list carries its first and last leaf mod 5, which
the list generator keeps with a mod-5 adder.

- A single bit or a REP node adds its bit at the selection, to parity entry
  (last leaf mod 5) and as one CRC step.
- A Rate-1 or SPC node registers its u bits (SPC without u_0) in the fork
  write cycle. In the next cycle the parity entries take the XOR of the bits
  by leaf mod 5, and the CRC register becomes T^m R XOR the sum of constant
  columns of the bits right-aligned in a 32-bit window, where T is one CRC
  step with a zero input and m is the node's count of information bits (2,
  3, 4, 7, 8, 15, 16, 31 or 32).
- A parity-check leaf reads p = parity[n mod 5] of every path in the compute
  cycle of its step, sets the path's node bits to p and keeps p. Its row sum
  adds the all-one sum when p = 1 and the all-zero sum otherwise, which is
  the frozen-bit penalty of p, and is normalised like a Rate-0 row. Every
  earlier bit has reached the registers by that cycle.

Winner and payload
~~~~~~~~~~~~~~~~~~

In the first cycle in which a PDCCH decode would be complete, the result unit
registers the winner. It is the live path of least path metric among those
whose CRC register is zero, or among all live paths when none is, the lower
path on a tie. ``uci_pass`` tells which case it was, and ``uci_metric`` is
the winner's base plus path metric, saturated at 65535. Path metrics are
compared rather than full metrics, which order live paths the same way
because the base is common to all of them.

No path carries its information bits. On the right spine of the tree the
left child at stage s covers leaves N - 2^(s+1) to N - 2^s - 1, and its
partial sums, transformed by G_(2^s), are the u bits of those leaves. The
last node's leaves take the winner's node bits. The partial-sum unit reads
the winner's left children through its pointers (``pick_path`` in,
``pick_left`` out, stage s at bits 2^(s+1) - 2 to 2^s - 1, registered one
cycle after ``pick_path``). The walk then takes 32 positions a cycle from the
top of the codeword in three stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - A
     - The top chunk puts the left children of stages 0 to 4 and the last
       node side by side. Chunk c of a stage s >= 5 is the XOR of the chunks
       c' of that stage that contain c as a bit set, which is the part of the
       transform across chunks. The chunk's information mask and each lane's
       rank among its information lanes are registered with it.
   * - B
     - G_32, where in the top chunk a butterfly joins only lanes of one
       piece, and the information bits are packed by rank.
   * - C
     - The payload register shifts left by the chunk's count of information
       bits and takes the packed bits at the bottom.

The last chunk walked holds c_0, which so ends at bit 0, and bits from K_r
up stay zero. ``pick_done`` is high from the cycle after the last shift,
4 + N / 32 cycles after the winner cycle, and the decode is complete then.
Because the walk reads the node list's information mask and the path state,
it must finish before the next decode starts, which the lifecycle
guarantees.

A UCI result holds ``uci_pass``, ``uci_metric``, ``uci_bits``, the entry, the
generation and the cycle count. Its ``failed``, ``metric``, ``syndrome`` and
``bits`` are zero. A PDCCH result has its UCI fields zero. The result carries
no kind, because the search controller knows the kind of every entry it
dispatched.
Every unit registers the kind at the start, so decodes of different kinds
can follow each other back to back.

PBCH mode
---------

A command of kind PBCH carries one hypothesis of a PBCH decode job. It is a
PDCCH command of A 32 at AL 8 (K 56, N 512 with repetition), with the CRC
interleaving of K 56 and the stop field that the search controller fills
from the AL 8 row of the table for K bin 0. The core decodes it as a PDCCH
candidate, with one difference. The PBCH CRC starts from a zero register
and has no leading ones, so ``hps_scl_crc`` registers a zero constant at the
start in place of the table entry for A. A path's syndrome is then the
CRC24C of its decided bits alone, and it is zero exactly when they form a
codeword.

- The eight unmasked CRC bits are checked during the decode as for PDCCH,
  with the same hard decision rule at a single bit or a REP node and the
  same split rule inside a Rate-1 or SPC node.
- The other sixteen are reported in the syndrome. The search controller
  takes them as a PDCCH check with RNTI 0, so a hypothesis checks when a
  path that has not failed has a zero syndrome.
- The result is a PDCCH result. The node list, the schedule and the cycle
  count do not depend on the constant.

The zero is selected in front of the constant's start register, behind the
table lookup, so the syndrome trees still read a flop and their timing does
not change.

Note that the all-zero word checks in this mode. Every path of a decode of
zero LLRs keeps metric 0, and the all-zero path passes, so a hypothesis read
from words that are not valid must be refused before it reaches the core's
verdict (see the Broadcast channel part of the interface specification).

Flush and reset
---------------

A kill with ``srch_en`` whose ``srch_slot`` is the slot of the pending or the
active command drops that command and frees its half. For the active decode
the sequencer, node list, CRC walk, sorter, fork engine and step pipeline
return to idle in that cycle, and no result is produced. A command taken in the kill cycle with
that slot is dropped at once. The result register is not touched, since a
result already latched is matched to its entry by the generation bit.

Reset clears the lifecycle, the halves, the spare pointer, every valid flag
and the path state flags. Memory contents are not reset. A decode writes
every array row before it reads it, and rate recovery writes or clears every
channel position below N.

Memories
--------

The LLR arrays are in macros behind the two-port RAM wrapper. All other
storage is in flops, and no flop array is over 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 36 28 36

   * - storage
     - size
     - arrays
   * - channel memory
     - 2 x 1,024 x 8 bits
     - four banks of 4,096 bits
   * - channel write pipeline
     - 638 bits
     -
   * - LLR arrays, stages 1 to 9
     - 8 x 2 x 64 x 256 bits
     - two RAMs of 64 x 256 bits per path, each four ``fakeregfile_64x64``
   * - partial-sum arrays, stages 0 to 9
     - 8 x 1,023 bits
     - 80, at most 512 bits
   * - partial sums for the result
     - 1,023 bits
     -
   * - pointer rows
     - 2 x 8 x 10 x 3 bits
     -
   * - decided bit stores
     - 8 x 164 bits
     -
   * - information order table and window
     - 164 x 8 + 164 x 6 + 8 bits
     -
   * - node flag trees
     - 1,023 + 3 x 63 bits
     -
   * - node list masks (information, parity check)
     - 2 x 1,024 bits
     -
   * - step registers (read, cross, result, row sums)
     - 8 x (512 + 512 + 256 + 88) + 512 bits
     -
   * - lane order (compare, rank, select)
     - 8 x (496 + 7 x 32 + 5 x 32 + 8 x 12) bits
     -
   * - fork state and node bits
     - 8 x (32 + 8 x 12 + 9) bits
     -
   * - syndrome trees
     - 8 x 6 x 24 bits
     -
   * - UCI parity and CRC registers, node feed
     - 8 x (5 + 11 + 32) + 16 bits
     -
   * - UCI payload walk (stage registers, payload)
     - 32 + 32 + 160 + 32 + 12 + 1,023 bits
     -
   * - result register
     - 2,697 bits
     -

The channel memory must stay in flops, because rate recovery makes four
scattered read-modify-writes a cycle while the root reads 64 LLRs a cycle.

The LLR arrays went to macros because they are less than half the area of
flops and far from the clock. Each path keeps its stages in two RAMs of
64 x 256 bits through the two-port RAM wrapper, the first half of every stage
in one and the second half in the other at the same addresses, so that rows
r and r + rows(s) of a step are read from one address. The registered read
of the macros takes the place of the read register, so the decode cycles do
not change. A decode writes every row before it reads it, so the RAMs need
no reset. The synthesis estimates of ``hps_scl_llr`` at N = 1,024 were:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15

   * - LLR arrays
     - cells
     - area (um^2)
     - slack (ps)
   * - flops, 72 arrays (``make synth-hps_scl_llr``)
     - 294,439
     - 44,068
     - 6.8
   * - 64 macros ``fakeregfile_64x64`` (14,677 um^2) and the crossbar, used
     - 26,232
     - 18,569
     - 332.4

The worst path of the flop arrays was the selection of a stage-9 row into
the read register. With the macros the stage is part of the RAM address, and
the worst path is the crossbar select from ``step_cross`` into the operand
registers. The macro figures were taken before the pass-through step of a
whole-tree node was added, which changes one select of the crossbar.

Decode cycles
-------------

Cycle S is the cycle in which ``start`` is high. The reported count is
C - S, C being the cycle in which the result is complete. Every figure below
is fixed by the node list, so a model can predict the count exactly.

A node is entered by its descent and left when the next node issues its first
step. Let I0 be the cycle of the node's first step and I the cycle of its
final step (its last row, for a Rate-0 node of several rows).

- The first node issues its first step in cycle S + 3. A node that holds
  information bits never issues its first step before cycle S + 23, when the
  information order table is complete.
- The descent starts at stage n - 1 for the first node and at stage ctz(i)
  for a node at leaf i > 0, and ends at the node's own stage s. Stage t takes
  rows(t) = max(1, 2^t / 32) cycles, and a stage above s with more than one
  row is followed by two idle cycles. Thus

  I = I0 + sum over t = s + 1 .. start stage of (rows(t) + 2 [rows(t) > 1])
      + rows(s) - 1.

- The next node issues its first step in cycle I + X, or later by the table
  rule above, and the last node's result is complete in cycle I + Y.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - node
     - X
     - Y
     - forks T
   * - Rate-0
     - 3
     - 7
     - 0
   * - single bit
     - 6
     - 9
     - 0
   * - REP
     - 8
     - 11
     - 0
   * - Rate-1
     - 4 T + 7
     - 4 T + 11
     - min(7, 2^s)
   * - SPC
     - 4 T + 7
     - 4 T + 11
     - min(8, 2^s) - 1

A decode ends early in the cycle after the last live path fails. A checkpoint
fails paths in cycle I + 4 of its node, so an early end there is complete in
cycle I + 5. The CRC check of a Rate-1 or SPC node fails paths in cycle
I + 4 T + 10, so an early end there is complete in cycle I + 4 T + 11, as if
the node were the last.

The worst counts over every A from 12 to 140 at N = 512 with K <= E, measured
by ``make cycles``, are below. The decode latency target is 1,000 cycles.

.. list-table::
   :header-rows: 1

   * - AL
     - worst count
     - at A
   * - 4
     - 798
     - 140
   * - 8
     - 813
     - 140
   * - 16
     - 813
     - 140

A UCI decode follows the same rules with three changes. No node waits for
the information order table. A parity-check leaf is timed as a Rate-0 node
of one row (X = 3, Y = 7). The result is complete 4 + N / 32 cycles after the
cycle in which the last node's result would be complete, which is the winner
register and the payload walk (see UCI mode). Over a grid of 25,588 valid
(A, E) pairs the worst count of one block is 2,119 cycles (A 1,552, E 2,042,
two blocks of K_r 787 at N = 1,024 with shortening).

A PBCH hypothesis has the node list of A 32 at AL 8, so it takes the count of
that PDCCH code, 398 cycles when it runs to the end, and fewer when every
path fails first. ``make cycles`` measured 398 cycles at most over 60 clean,
noisy (-7.99 dB) and wrong-nu hypotheses at L_max 8.

Decisions
---------

We settled these points where the contract left them open.

- The decided bits are kept payload-reversed, so the syndrome is a set of
  constant XOR trees over the store rather than an accumulator. A node
  decides up to 32 bits at once, and an accumulator would need the column of
  every one of them in the same cycle.
- A node's information bits are placed through an order table indexed by
  store bit, built once per decode, instead of a table indexed by
  information index. Writing a node then needs one comparison per store bit
  and no wide read port.
- Each kind of node has a fixed schedule, and every check lands before the
  next node can offer candidates. The cycle count is therefore a function of
  the node list alone.
- The node list is a four-entry queue filled one node a cycle from the flag
  trees, not a full list, because the sequencer never needs more than the next
  node.
- A flushed decode produces no result. The search controller frees the entry
  on the same kill.
- A decode's half is freed when the decode completes, not when its result is
  latched.
- The ports of one cycle that accumulate into one position are folded into
  a single clamp map before the memory is read, instead of chaining four
  saturating adders after it. The write then needs one add and one clamp
  after the read, and the only forwarding is from the write of the cycle
  before.
- N = 32 cannot carry K >= 36 bits, so the smallest PDCCH code a decode
  meets is N = 64. The datapath handles n = 5 like any other n, and UCI
  decodes use it.
- The UCI parity register is kept by leaf residue rather than as the turning
  register of TS 38.212, so frozen leaves and Rate-0 nodes of any size leave
  it alone and a parity-check leaf reads one entry.
- The UCI payload is walked 32 positions a cycle after the winner is known,
  which costs 4 + N / 32 cycles. A transform of 1,023 partial sums and a
  compaction of 1,024 positions in one cycle do not fit the clock, and a
  payload store per path would cost 8 x 1,023 flops.

Verification
------------

The testbench in ``dv/scl`` acts as rate recovery and as the search
controller. It fills the spare half with random gaps and write masks, offers
the command, releases results with random backpressure and checks every result
against ``hps_m_scl_decode``: every path's failed flag, and for live paths the
full metric, the syndrome and all 164 bits. Decodes cover N = 64 to 512 and
A = 12 to 140 with uniform random LLRs, small LLRs (many ties), extreme LLRs
(zeros and +-127) and encoded codewords with noise, under every rate-matching
mode. Directed parts hold the result register across three decodes and flush
the waiting one, flush the active and the pending decode, reset in mid-decode
with a buffer write in the first cycle after it, and measure the cycles above.
The bound checkers ``hps_scl_port_chk`` and ``hps_scl_inner_chk`` assert the
handshakes, the buffer half rules, flush to idle, the step and combine ranges,
that a selection never meets another path state update, that selections are at
least four cycles apart, that no selection names a failed parent or keeps more
survivors than twice the live parents, that a decode with every path failed is
complete, and that full metrics never decrease across a selection, a penalty
or a parity correction. For a UCI decode they also assert that a
parity-check node is a single leaf, that no path is lost, that the path
state stays settled during the payload walk, and that the walk takes
4 + N / 32 cycles.

The PBCH part (``+test=pbch``) draws jobs of random cell, L_max (4, 8 and 64),
SSB index, SFN bits, half-frame bit, k_SSB bit and MIB through the model's
generate side (``hps_m_encode_bch``), adds noise at the accuracy point of
-7.99 dB, near it (-10 to -6 dB) or at higher SNR, or sends the range clean
or as zero LLRs, and rate recovers one hypothesis with the true or a wrong
nu (``hps_m_bch_rate_recover``). Most decodes take the stop table and some
run without it. Each result is checked path by path against
``hps_m_scl_decode_bch``, and the hypothesis verdict taken from the result
(the least-metric live path with a zero syndrome) against the model's job
decode ``hps_m_bch_decode`` with that one nu in the mask. A clean true
hypothesis must give the scrambled payload that was sent. PDCCH and UCI
decodes are mixed in, so the kind changes between decodes in every
direction. The checker asserts that a PBCH command is A 32 at N = 512, that
in PBCH mode a path of all-zero decided bits has a zero syndrome, and that
in PDCCH mode it never has.
