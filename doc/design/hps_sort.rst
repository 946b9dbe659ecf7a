hps_sort
========

hps_sort picks the eight survivors of a path split. It takes sixteen
candidates, each a live flag and a 10-bit metric, and returns the live ones
ranked by metric and then by candidate index, smallest first. Candidate
2l + b is the extension of path l with bit b, so the index carries the parent
and the bit. Its metric is the metric of path l plus the candidate's penalty,
saturated at 1023. One set is taken every cycle and its selection comes out
three cycles later. Each decoder core has its own sorter.

The sorter takes each candidate metric twice: summed and saturated
(``in_metric``), which it passes to the output, and as the parent's metric
and the penalty (``in_base``, ``in_penalty``), which it compares. The caller
must keep the two consistent. This keeps the candidate adders of the path
state off the compare path.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - port
     - width
     - use
   * - ``clk``, ``rst_n``
     - 1
     - clock and synchronous reset of the valid pipeline
   * - ``flush``
     - 1
     - drops every set in flight, including one offered in the same cycle
   * - ``in_valid``
     - 1
     - a set is offered
   * - ``in_live``
     - 16
     - bit i set when candidate i may be selected
   * - ``in_metric``
     - 16 x 10
     - metric of candidate i, ``in_base`` of its parent plus ``in_penalty``,
       saturated at 1023
   * - ``in_base``
     - 8 x 10
     - metric of path l, the parent of candidates 2l and 2l + 1
   * - ``in_penalty``
     - 16 x 12
     - penalty of candidate i
   * - ``out_valid``
     - 1
     - the selection of the set offered three cycles earlier
   * - ``out_live``
     - 8
     - bit r set when rank r holds a candidate
   * - ``out_index``
     - 8 x 4
     - candidate index at rank r
   * - ``out_metric``
     - 8 x 10
     - its metric

Pipeline
--------

The selection is a rank count, so no stage holds a comparator chain.

- Compare. For every ordered pair (i, j) the flag ahead[i][j] is set when
  candidate i is live and has a smaller metric than j, or an equal metric and
  a smaller index. The 120 comparisons are registered. Each one takes the
  sign of a four-operand sum (the parent metric and penalty of j less those
  of i, 14 bits), and the pairs of one parent compare the penalties alone.
  The saturation is applied afterwards with one flag per candidate, set when
  its unsaturated sum is 1023 or more. For i < j, i goes first when its sum
  is at most that of j or j is saturated, and otherwise j goes first.
- Count. The rank of candidate j is the number of candidates ahead of it, a
  sum of 15 flags. Live candidates get distinct ranks 0 to L - 1, L being the
  number of live candidates.
- Select. Rank r takes the live candidate whose rank is r, through a one-hot
  OR of the sixteen. Ranks from L to 7 come out with ``out_live`` low and
  index and metric zero.

A failed candidate is never ahead of another and never selected. Two live
candidates with one metric are ordered by index, so a tie goes to the lower
path and, within a path, to bit 0.

Only the valid flags are reset. ``flush`` clears them in all three stages, so
a selection of an abandoned decode never reaches the path state.

Verification
------------

``dv/scl/hps_sort_tb.sv`` drives a new set in four cycles out of five. Parent
metrics and penalties are drawn from a narrow range (many ties), the full
range, near the 1023 ceiling and up to the largest penalty (many saturated
sums), with one penalty of a pair at zero in half the sets as after a single
bit, and live masks run from none to all sixteen. The testbench saturates each
sum into ``in_metric`` and compares every rank with the model's reference
selection ``hps_m_sort16``. It also flushes at random points. The bound
checker ``hps_sort_chk`` asserts the latency of three for every set whose
offer cycle and the two cycles after it are free of ``flush``, that no
selection appears without a set, that the number of live ranks is min(8, L),
that every live rank names a live input with the same metric, that ranks are
live first and strictly ascending, and that every live candidate left out
ranks behind the last survivor.
