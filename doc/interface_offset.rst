Suevite-RDC head-offset estimator
=================================

The head-offset estimator is specified here but not yet built.

The estimator picks the bank (target and equalizer pair) of every segment
after the first from the head offset it sees in the lane samples. It works
ahead of the equalizer, on each data column once, and decides once per
256-column window. In dual-reader mode both readers move together, so the
energies of the two lanes stay nearly equal at every offset and their ratio
carries no usable information. What does change is how much of the other
detected track each reader picks up. As the head moves towards track 1,
reader 0 sees more of track 1 and reader 1 sees less of track 0. We measure
those two cross-track amplitudes by correlating each lane with slicer
decisions of the other track, after removing everything else we can decide,
and compare them through a threshold table without dividing.

Integers are two's complement and every quantity below is exact. Columns
are numbered as in the interface specification, from 0 at the first data
column of a sector of ``L`` columns.

Windows
-------

Window ``w`` holds the columns ``256w`` to ``256w + 255``, so windows are
aligned to the first data column and window ``4s + 3`` ends on the last body
column of segment ``s``. A window that the sector's end cuts short makes no
decision.

Column arithmetic
-----------------

``x0[n]`` and ``x1[n]`` are the lane samples of column ``n`` (r0 and r1 in
dual-reader mode) for ``0 <= n < L`` and zero outside that range. Each
column gives a slicer decision for both detected tracks from a 3-tap filter
over both lanes:

.. code-block:: text

   z_t[n] = sum over l = 0..1, k = -1..1 of D[t][l][k] * x_l[n + k]
   d_t[n] = +1 if z_t[n] >= 0 else -1       (0 <= n < L)
   d_t[n] = 0                               (n < 0 or n >= L)

Lane ``l`` then removes its own track ``l`` and the side terms of the cross
track ``u = 1 - l``, decides the outer track on its far side (track -1 for
lane 0, track 2 for lane 1) from what is left, removes that too, and
correlates the rest with the cross-track decision:

.. code-block:: text

   e_l[n] = x_l[n] - OWN_C * d_l[n] - OWN_S * (d_l[n-1] + d_l[n+1])
   f_l[n] = e_l[n] - XS_l * (d_u[n-1] + d_u[n+1])
   o_l[n] = +1 if f_l[n] - XC_l * d_u[n] >= 0 else -1
   p_l[n] = (f_l[n] - OC_l * o_l[n]) * d_u[n]

The weights of each lane are these:

.. list-table::
   :header-rows: 1

   * - Lane
     - Cross track ``u``
     - ``XC_l``
     - ``XS_l``
     - ``OC_l``
     - Sum
   * - 0
     - 1
     - ``NEAR_C``
     - ``NEAR_S``
     - ``FAR_C``
     - ``N`` (rises with offset)
   * - 1
     - 0
     - ``FAR_C``
     - ``FAR_S``
     - ``NEAR_C``
     - ``F`` (falls with offset)

The same near and far weights serve both lanes because the geometry is
symmetric. Reader 0 sees track 1 at ``Ty - offset`` and track -1 at
``Ty + offset``, while reader 1 sees track 2 at ``Ty - offset`` and track 0
at ``Ty + offset``. The weights are fixed for the table copy and do not
follow the bin. We tried weights chosen by the bin in force, and they pull
the estimate towards the current bin, so steps settle too slowly.

Note that ``p_l[n]`` needs ``d[n+1]``, which needs ``x[n+2]``, so the
products of a column are complete two columns after it.

Window sums and boxcar
----------------------

Window ``w`` gives ``N_w``, the sum of ``p_0[n]`` over its 256 columns, and
``F_w``, the same sum of ``p_1[n]``. The estimator decides on the sums over
the last eight windows:

.. code-block:: text

   BN_w = N_(w-7) + ... + N_w
   BF_w = F_(w-7) + ... + F_w

Windows before the sector's first window, and windows that make no decision
because of an erasure, count as zero. With 8-bit samples and 8-bit signed
weights, ``|p| <= 896``, so ``N_w`` and ``F_w`` fit in 19 bits and ``BN``
and ``BF`` in 22 bits. No sum is ever saturated.

Bin decision
------------

The bin in force ``c`` starts each sector at the descriptor's ``bank_init``.
Window ``w`` makes a decision when all of these hold:

- the sector is in dual-reader mode,
- the window is complete,
- no column from ``256w - 2`` to ``256w + 257`` is erased,
- ``BN_w > 0`` and ``BF_w > 0``.

The estimator compares ``R = BN_w * 4096`` against thresholds times
``BF_w``, which is the ratio ``BN / BF`` against thresholds in Q4.12 without
a divide. It keeps ``c`` when

.. code-block:: text

   (c = 0  or R >= max(LOWER_c - HYST, 0) * BF_w)  and
   (c = 15 or R <  (UPPER_c + HYST) * BF_w)

and otherwise moves to

.. code-block:: text

   c = number of b in 1..15 with R >= LOWER_b * BF_w

The count is defined for any table contents. A table designed as below has
``LOWER_b`` rising with ``b`` and ``UPPER_b = LOWER_(b+1)``, and then the
count is the bin whose thresholds bracket the ratio. ``LOWER_0`` and
``UPPER_15`` are never used. The products need 40-bit signed compares.

As an example, take the table of the design offset below (``HYST`` = 54),
``BF_w`` = 150,000 and ``c`` = 4. With ``BN_w`` = 180,000 the ratio is 1.2
(4915 in Q4.12). That is below ``LOWER_4 - HYST`` = 4981, so the bin moves,
and since only ``LOWER_1`` to ``LOWER_3`` lie at or below 4915 the new bin
is 3. With ``BN_w`` = 183,750 the ratio is 5017.6, which still clears 4981,
so bin 4 stays in force although the count alone would give 3.

Bank of the next segment
------------------------

With ``bank_auto`` set, the bank of segment ``s + 1`` is the bin in force
after the decision of window ``4s + 3``, the window that ends on segment
``s``'s last body column. If that window makes no decision, the bin in
force is the one left by the latest window that did. With ``bank_auto``
clear the estimator still runs and reports, but every segment uses
``bank_init``.

The decision of window ``w`` can be made once column ``256w + 257`` has
arrived. The bin in force must change no later than 24 clocks after the
beat that carries that column, because the equalizer waits for the bank of
segment ``s + 1`` after it has equalized segment ``s``'s tail. The elastic
buffer has to cover this wait plus the bank load. A schedule that fits is
to test the current bin first and to stream ``LOWER_1`` to ``LOWER_15``
through one pipelined multiplier only when the bin has to move.

Modes and sector start
----------------------

Every sector starts with ``c = bank_init`` and an empty boxcar. Nothing
carries over from the sector before, so software that wants continuity sets
``bank_init`` from the previous sector's ``FINAL_BIN``.

In conventional mode and in SRTR mode no window makes a decision, and every
segment uses ``bank_init``. For SRTR we have not found an estimator that
meets the tracking target (see `Measured tracking`_). The slicer decisions
of a reader centred between two staggered tracks are wrong for 10% to 20% of
bits, and the even and odd sample energies differ by only 4% across the
whole offset range.

Table words
-----------

The estimator words sit in the threshold-table window of the register map
and belong to the same table copy as the thresholds, so they swap with the
bank table at a sector start. The estimator reads the copy named in the
sector's context.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Address
     - Name
     - Contents
   * - 0x3000 + b * 8
     - ``LOWER_b``
     - Bits 15:0, unsigned Q4.12 (4096 is a ratio of 1). Bits 31:16 are
       stored and ignored.
   * - 0x3004 + b * 8
     - ``UPPER_b``
     - As ``LOWER_b``
   * - 0x3080
     - ``HYST``
     - Bits 15:0, unsigned Q4.12
   * - 0x3084 + (2t + l) * 4
     - ``DEC_t_l``
     - ``D[t][l][-1]`` in bits 4:0, ``D[t][l][0]`` in bits 12:8,
       ``D[t][l][1]`` in bits 20:16, 5-bit signed each
   * - 0x3094
     - ``OWN``
     - ``OWN_C`` in bits 7:0 and ``OWN_S`` in bits 15:8, 8-bit signed
   * - 0x3098
     - ``CROSS``
     - ``NEAR_C`` in bits 7:0, ``NEAR_S`` in bits 15:8, ``FAR_C`` in bits
       23:16 and ``FAR_S`` in bits 31:24, 8-bit signed

The words at 0x3084 to 0x3098 are new. On the table read port they are
``thr_addr`` 33 to 38, and addresses 0x309C to 0x30FC stay unmapped.

These are the words designed for the plant of the testbench, at 18 dB and
the 16 bank offsets from -0.2 nm to 2.7 nm:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Word
     - Value
   * - ``D[0][0]``, ``D[0][1]``
     - -3, 15, -3 and 1, -5, 1
   * - ``D[1][0]``, ``D[1][1]``
     - 1, -3, 1 and -3, 15, -3
   * - ``OWN_C``, ``OWN_S``
     - 47, 11
   * - ``NEAR_C``, ``NEAR_S``, ``FAR_C``, ``FAR_S``
     - 22, 5, 16, 4
   * - ``LOWER_1`` to ``LOWER_15``
     - 4505, 4675, 4851, 5035, 5225, 5423, 5629, 5843, 6065, 6296, 6536,
       6786, 7045, 7315, 7595
   * - ``HYST``
     - 54

Per-sector report
-----------------

Every window that makes a decision reports the bin in force after it to the
sequencer, whether the bin moved or not. The sector's status record then
holds:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``HIST``
     - Count of deciding windows per bin in force, saturating at 255
   * - ``FINAL_BIN``
     - Bin in force after the sector's last deciding window
   * - ``BIN_VALID``
     - At least one window of the sector made a decision

A sector with no deciding window (conventional, SRTR, shorter than 256
columns or erased throughout) has ``BIN_VALID`` clear and an empty
histogram.

Table design
------------

The words are designed offline from the plant, the same way as the bank
table. The decision filters are least-squares estimates of each track's bit
from the three columns of both lanes at 1.25 nm, scaled so that the largest
tap is 15. The weights are least-squares pulse amplitudes at 1.25 nm in ADC
steps, the centre tap and the tap of each along-track neighbour. For the
thresholds we run the estimator at 32 offsets from -0.3 nm to 2.8 nm, fit a
quadratic to the log of ``sum N / sum F`` against offset, and evaluate it
halfway between neighbouring bank offsets. ``HYST`` is a quarter of the
median threshold step. Halving or doubling it costs about one point of
settle rate on average, and no hysteresis at all costs about four.

Measured tracking
-----------------

The script ``dv/model/offset_study.py`` measures the offset-tracking target
with the float plant: 200 steps to offsets drawn uniformly between 0 and
2.5 nm, each held for 4,096 columns, at 18 dB. A step counts as settled when
the bin in force is within one bin of the bank offset nearest the truth
after the window that ends on column 2,047 of the step and after every
later window of the step. The estimator runs from the step before (bin and
boxcar carried over), or, with ``--sectors``, restarts at each step with
``bank_init`` set to the previous final bin.

.. list-table::
   :header-rows: 1
   :widths: 12 40 24 24

   * - Mode
     - Estimator
     - Settled
     - Within one bin at 2,048
   * - Dual
     - Lane energy ratio
     - 0.015
     - 0.065
   * - Dual
     - Sum and difference energy ratio
     - 0.015
     - 0.110
   * - Dual
     - Cross-track, own track removed only
     - 0.745
     - 0.915
   * - Dual
     - Cross-track, outer track cancelled (this specification)
     - 0.985
     - 0.990
   * - Dual, ``--sectors``
     - Cross-track, outer track cancelled
     - 0.980
     - 0.985
   * - SRTR
     - Even and odd energy ratio
     - 0.055
     - 0.535
   * - SRTR
     - Own track, cross track removed
     - 0.060
     - 0.405

The target is 0.95. Dual-reader mode meets it on the script's seed, but the
margin is small. Over five other seeds the settled rate ranges from 0.935
to 0.985, and the hysteresis was chosen on four of the six seeds. SRTR
misses it by far.

The lanes in this study are the plant sampled at the ideal instants and
quantized by the ADC. Timing recovery, the ingress loops, frequency offset,
erasures and the fixed-point front end are not in the loop, so the figure
on the RTL is expected to be somewhat lower.
