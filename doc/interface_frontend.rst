Suevite-RDC front-end specification
===================================

The front end turns the AFE samples of both readers into columns of the two
equalizer lanes. Each reader has an ingress unit that removes the baseline,
sets the gain and corrects MR asymmetry. One NCO and one second-order
Mueller-Muller loop then recover the bit timing for both readers, a cubic
interpolator per reader computes the recovered samples, and the sync-mark
search fixes where column 0 is. Columns are sent to the equalizer four at a
time. This document gives the arithmetic bit for bit, so that a model written
from it matches the RTL on every column, flag and status bit.

Integers are two's complement. ``floor(a / 2^k)`` is an arithmetic right
shift. ``sat(x, w)`` clamps ``x`` to the range of a ``w``-bit signed number
and ``clamp(x, lo, hi)`` to ``[lo, hi]``. Python's ``>>`` and ``//`` give the
same results as the RTL.

Sector timeline
---------------

A sector begins in the clock in which ``sec_start_i`` is high. We number the
clocks of a sector from 0 at that clock (the sector clock ``q``) and its ADC
samples from 0 at sample 0 of that clock, so sample ``i`` of sector clock
``q`` is sector sample ``n = 4q + i``. Both readers share this numbering.

The sector runs once its context is known. The run starts at the sector
clock ``qv``, the first clock at or after the start in which
``sec_ctx_valid_i`` is high and which is at least 16 clocks after the most
recent ``sec_abort_i``. In that clock the front end latches
``sec_ctx_i`` (mode, length and ``fe_cfg_t``), ``sec_has_slot_i``,
``sec_slot_i``, ``sec_tag_i`` and ``sec_status_i``. Nothing is computed for
clocks before ``qv``. The sync window still counts from sample 0, so a late
descriptor, or a start right after an abort, shortens the time left to find
the mark. For example, a sector that starts 3 clocks after an abort with its
context already valid runs from sector clock 13.

A mode value of 3 is treated as 2. The number of recovered samples per column
``spc`` is 1 in conventional and dual-reader mode and 2 in SRTR mode.

Ingress
-------

Both readers use the same arithmetic, each with its own state. The state is
set at ``qv`` and updated once per clock.

.. list-table::
   :header-rows: 1

   * - State
     - Format
     - Value at ``qv``
     - Meaning
   * - ``B``
     - 16-bit signed, LSB = 1/256 sample LSB
     - 0
     - Baseline estimate
   * - ``G``
     - 16-bit unsigned, LSB = 2^-14
     - ``gain_init * 256``
     - Gain, so ``gain_init`` = 64 is a gain of 1
   * - ``L``
     - 16-bit signed
     - 0
     - Low-pass of the clock sums, about 64 times the mean sample
   * - ``dist``
     - 0 to 511
     - 511
     - Samples since the last raw erasure flag

For the samples ``x[0..3]`` of clock ``q`` (8-bit, element 0 earliest), with
``B`` and ``G`` the values for clock ``q``:

.. code-block:: text

   u[i] = x[i] - floor(B / 256)
   v[i] = sat(floor((u[i] * floor(G / 64) + 128) / 256), 8)
   z[i] = sat(v[i] - floor(asym * v[i] * v[i] / 2^14), 8)

``z`` is the ingress output, the sample that timing recovery interpolates.
``asym`` is the signed 8-bit register field. For a sample before ``qv`` we
take ``z = 0`` and its erasure flag as 0.

The loops use a binary slicer at the fixed level ``R = 48``:

.. code-block:: text

   d[i]  = +1 if z[i] >= 0 else -1
   Eb    = sum over i of (z[i] - R * d[i])
   Eg    = sum over i of (|z[i]| - R)
   dB(q) = floor(Eb * 2^8 / 2^bl_shift)      (0 when bl_shift = 0)
   dG(q) = floor(Eg * 2^8 / 2^gain_shift)    (0 when gain_shift = 0)

The update from clock ``q`` first applies to clock ``q + 8``. With
``U(q) = dB(q)`` and ``V(q) = dG(q)`` for an unfrozen clock ``q >= qv`` and
zero otherwise:

.. code-block:: text

   B(q + 1) = sat(B(q) + U(q - 7), 16)
   G(q + 1) = clamp(G(q) - V(q - 7), 0, 65535)

A ``bl_shift`` or ``gain_shift`` of 0 therefore holds that loop at its start
value. Note that ``gain_shift`` = 0 and ``gain_init`` = 64 make the ingress
gain exactly 1, which is what a bank table designed at the raw ADC scale
expects.

Erasure flags and loop freeze
-----------------------------

Saturation and thermal asperity set flags per sample. For clock ``q``:

.. code-block:: text

   s      = x[0] + x[1] + x[2] + x[3]
   L      = L + floor((16 * s - L) / 2^ta_shift)
   ta     = floor(|L| / 64) > ta_thresh          (L after the update)
   sat[i] = (x[i] == -128) or (x[i] == 127)

The asperity flag is extended forward by ``guard`` samples. For each sample
in order, ``dist`` becomes 0 when ``ta`` is set and ``min(dist + 1, 511)``
otherwise, and the sample's erasure flag is ``sat[i] or dist <= guard``. With
``guard`` = 0 only the raw flags remain.

A clipped sample is erased alone. The sync mark is written on every track,
so its runs of equal bits clip the ADC in most sectors (a dual-reader reader
sees its own track and 0.39 of each neighbour in phase). With the guard
applied to those samples, the first six to ten data columns of a sector
would be erased and decoded as coin flips.

A clock ``q`` is frozen when an erasure flag is set on any of its samples of
a reader that the sector uses: reader 0 in conventional and SRTR mode, both
readers in dual-reader mode. Flags of an unused reader are ignored. A frozen
clock gives no update to ``B`` or ``G`` of either reader. Output
``freeze_o`` is high 8 clocks after the AFE clock of a frozen sector clock.
The equalizer's LMS and the offset estimator use the column erasure flags.

NCO
---

The NCO places the recovered sampling instants on the sector sample axis. Its
phase ``P`` is a 24-bit unsigned number in units of ``2^-22`` samples, so
``2^22`` is one ADC sample and ``nco_step = 0x400000`` is one recovered
sample per ADC sample. ``P`` is 0 at ``qv``, so the first instant is sample
``4 * qv``.

For each clock ``q >= qv`` the loop gives the step ``T(q)`` (next section).
The clock holds the instants ``P + j * T`` for ``j = 0, 1, 2, 3`` that are
below ``2^24`` (four samples). Instant ``j`` has

.. code-block:: text

   n  = 4q + floor((P + j*T) / 2^22)       sector sample
   mu = floor((P + j*T) / 2^14) mod 256    fraction, LSB = 1/256 sample

and then ``P = P + k * T - 2^24`` for the ``k`` instants of the clock.
Because ``T`` is clamped to at least ``2^22`` (one sample), a clock never
holds more than four instants, and because it is below ``2^24`` every clock
holds at least one. Recovered samples are numbered ``k = 0, 1, 2, ...`` in
order from the first instant of the run.

As an example, with ``T = 0x4CCCCD`` (1.2 samples, dual-reader mode at 2.0 G
columns per second) and ``P = 0``, the first clock holds instants at 0, 1.2,
2.4 and 3.6 samples, and the next clock starts with ``P`` at 0.8 samples and
holds three.

Interpolator
------------

Each instant gives one recovered sample per reader from the ingress outputs
``z`` of that reader, by the cubic (Catmull-Rom) Farrow structure. For
reader 0 the instant is ``(n, mu)``. For reader 1 it is moved by ``r1_phase``
(LSB = 1/256 sample, unsigned):

.. code-block:: text

   t1  = mu + r1_phase
   n1  = n + floor(t1 / 256)
   mu1 = t1 mod 256

With ``a = z[m-1]``, ``b = z[m]``, ``c = z[m+1]``, ``e = z[m+2]`` for the
instant ``(m, f)``:

.. code-block:: text

   C1 = c - a
   C2 = 2a - 5b + 4c - e
   C3 = -a + 3b - 3c + e
   s1 = floor(C3 * f / 16)
   a2 = s1 + 16 * C2
   s2 = floor(a2 * f / 256)
   a1 = s2 + 16 * C1
   s3 = floor(a1 * f / 256)
   y  = sat(floor((32 * b + s3 + 16) / 32), 8)

The erasure flag of a recovered sample is the OR of the erasure flags of its
four input samples ``z[m-1]`` to ``z[m+2]``. We call the reader 0 sample and
flag ``y0[k]``, ``f0[k]`` and the reader 1 sample and flag ``y1[k]``,
``f1[k]``.

Timing loop
-----------

The Mueller-Muller detector runs on the reader 0 samples in conventional and
SRTR mode, in SRTR mode on every recovered sample (even and odd):

.. code-block:: text

   d[k] = +1 if y0[k] >= 0 else -1
   e[k] = y0[k] * d[k-1] - y0[k-1] * d[k]      (e[0] = 0)
   E(q) = sum of e[k] over the recovered samples of clock q

In conventional mode, once acquisition is over (error clocks ``m`` with
``m - qv >= acq_len``), a term counts only when both of its samples are
strong, ``|y0[k]| >= 24`` and ``|y0[k-1]| >= 24``, and is zero otherwise.
The decisions on weaker samples are often wrong, and dropping their terms
cuts the detector noise per unit of phase error by about 40%.

In dual-reader mode it uses both readers, and each decision takes a quarter
of the other reader's sample away first:

.. code-block:: text

   d0[k] = +1 if 4 * y0[k] - y1[k] >= 0 else -1
   d1[k] = +1 if 4 * y1[k] - y0[k] >= 0 else -1
   e[k]  = y0[k] * d0[k-1] - y0[k-1] * d0[k]
         + y1[k] * d1[k-1] - y1[k-1] * d1[k]   (e[0] = 0)
   E(q)  = floor((sum of e[k] over the recovered samples of clock q) / 2)

The raw slicer is wrong on about one bit in eight in dual-reader mode, mostly
because of the other detected track, and those errors cut the detector gain
to a third. The quarter is close to the cross-track pulse at the reader
(0.39), and the second reader's error lowers the self-noise further.

A clock is frozen for the timing loop when any of its recovered samples has
a flag set on a used lane: ``f0`` in conventional and SRTR mode, ``f0`` or
``f1`` in dual-reader mode. The error of clock ``m`` is used at clock
``m + 12``. With ``E' = E(q - 12)`` when ``q - 12 >= qv`` and that clock is
not frozen, and ``E' = 0`` otherwise, the loop at clock ``q`` is

.. code-block:: text

   t    = (q - 12) - qv
   acq  = t < acq_len
   hold = t < floor(acq_len / 2)
   g    = 0 if t < 8 * acq_len, 1 if t < 32 * acq_len, 2 otherwise
   kp   = acq_kp_shift if acq else min(15, trk_kp_shift + g)
   ki   = acq_ki_shift if acq else min(15, trk_ki_shift + 2 * g)
   T(q) = clamp(nco_step + floor(I / 256) + floor(E' * 2^14 / 2^kp),
                2^22, 2^24 - 1)
   I    = I if hold else clamp(I + floor(E' * 2^16 / 2^ki), -2^29, 2^29 - 1)

``I`` is the integrator (LSB = ``2^-30`` samples), 0 at ``qv``. ``T(q)`` uses
``I`` before the update of clock ``q``. Acquisition lasts ``acq_len`` clocks
of errors from the run start, and then the tracking gains take over. They
narrow in two gears, at 8 and 32 times ``acq_len``, each of which halves the
proportional gain and quarters the integral gain, so the damping stays the
same while the jitter drops. During the first half of acquisition the
integrator holds, so the loop pulls in the phase before it learns the
frequency. Without that hold, the initial phase
error of up to two bits is integrated into a frequency error that the
tracking gains remove only slowly. The lower clamp of ``T`` bounds the phase
correction in every clock, so no clock needs a fifth instant, also in SRTR
mode at 1.15 G columns per second, where the headroom is only 0.17 of a sample
per clock.

The detector gain on the 2T preamble is about ten times its gain on random
data, so the acquisition shifts are chosen for the preamble and the
tracking shifts for data. The reset values (``kp`` 7 and ``ki`` 7 in
acquisition, ``kp`` 6 and ``ki`` 7 in tracking, 96 clocks of acquisition)
pull in a 0.1% frequency offset within the first tracking gear.

Sync-mark search
----------------

The search looks at the slicer bits ``b[k] = (y0[k] >= 0)`` of reader 0, with
``b[k] = 0`` for ``k < 0``. For each recovered sample ``k`` it forms a 16-bit
word ``W``, bit 15 oldest:

.. code-block:: text

   conventional, dual:  W = b[k-15], b[k-14], ..., b[k]
   SRTR:                W = b[k-30], b[k-28], ..., b[k]

In SRTR mode the mark bits of track 0 sit on every second recovered sample,
so the word takes every second bit. The mark matches at ``k`` when
``popcount((W xor sync_pattern) and sync_mask) <= sync_tol`` and the
instant's sector sample ``n`` lies in the window
``sync_win_start <= n < sync_win_start + sync_win_len``. Every sample
position of every clock is tested, so a mark that straddles two clocks is
found. The first match ``ks`` ends the search.

If no sample in the window matches, the sector gets ``SYNC_MISS``. The window
has closed once every instant of a clock has ``n >= sync_win_start +
sync_win_len``. ``sync_o`` pulses once per sector that has a slot, with
``sync_found_o``, when the mark is found, or without it when the window
closes or the extent ends, whichever comes first.
``sync_win_start`` must be at least 64.

Columns and beats
-----------------

The mark gives the first recovered sample of column 0:
``k0 = ks + 1`` in conventional and dual-reader mode and ``k0 = ks + 2`` in
SRTR mode (the odd sample after the last mark bit belongs to column -1).
Column ``c`` is built for ``c = -8`` to ``length - 1``:

.. list-table::
   :header-rows: 1

   * - Mode
     - ``lane0``
     - ``lane1``
     - ``erase``
   * - Conventional
     - ``y0[k0 + c]``
     - 0
     - ``f0[k0 + c]``
   * - SRTR
     - ``y0[k0 + 2c]``
     - ``y0[k0 + 2c + 1]``
     - ``f0[k0 + 2c] or f0[k0 + 2c + 1]``
   * - Dual-reader
     - ``y0[k0 + c]``
     - ``y1[k0 + c]``
     - ``f0[k0 + c] or f1[k0 + c]``

A sample with a negative index is 0 with its flag clear. Columns -8 to -1 are
the end of the mark and serve as FIR history.

A sector with data columns gives these ``fe_beat_t`` beats, in order and at
most one per clock:

.. list-table::
   :header-rows: 1

   * - Beat
     - Columns
     - Flags
     - ``ncol``
   * - History 0
     - -8 to -5
     - ``hist``
     - 4
   * - History 1
     - -4 to -1
     - ``hist``
     - 4
   * - Data ``j``
     - ``4j`` to ``4j + 3``
     - ``sos`` on ``j = 0``, ``eos`` on the last
     - 4, or fewer on the last

Element ``i`` of ``col`` holds column ``4j + i``. Unused elements are zero.
``tag``, ``has_slot`` and ``slot`` are set on every beat, and ``status`` is
zero except on the ``eos`` beat. If the last data beat holds four columns it
carries ``eos`` itself. Only a truncated sector can end with an ``eos`` beat
of ``ncol`` 0, when the truncation comes right after a full beat. The history
beats are sent only once column 0 exists, so a sector that ends before
column 0 sends no history.

A sector without data columns gives one beat with ``empty``, ``sos`` and
``eos`` set, ``ncol`` 0, no column data, and its ``tag``, ``status``,
``has_slot`` and ``slot``. That covers a sync miss, a sector without a slot,
a sector truncated before column 0 and a retired descriptor.

For a sector with a slot, ``erase_inc_o`` pulses with every data beat that
has erased columns, and ``erase_cols_o`` gives their number (history columns
do not count).

Sector end
----------

The sector's extent ends at a clock ``qe``:

- With the mark found, ``qe`` is the clock of the last sample of column
  ``length - 1``, which is ``ks + length`` in conventional and dual-reader
  mode and ``ks + 2 * length + 1`` in SRTR mode.
- With the mark missed, the sector occupies its nominal extent, and
  ``qe = max(ceil(max(Nend, Wend) / 4) - 1, qv)`` with
  ``Nend = floor((preamble_len + 16 + length) * spc * nco_step / 2^22)``
  and ``Wend = sync_win_start + sync_win_len``.

``sec_end_o`` is high in the clock that is 20 clocks after sector clock
``qe``, so the next sector can start 21 clocks after it. Note that ``qe`` of a
missed sector follows from the formula alone and not from the clock in which
the window was seen to close. Those 84 ADC samples
fall at the start of the next sector's preamble on the media, so the preamble
and the sync window must allow for them. Recovered samples after the last
sample of column ``length - 1`` belong to no sector.

Status bits from the sequencer (``sec_status_i``, for example ``NO_SLOT``) go
into the sector's closing beat. The front end adds ``SYNC_MISS`` when the
window closed without a mark and ``TRUNCATED`` when the sector was aborted.

A sector without a slot runs exactly like one with a slot, so that its extent
is right, but it sends only its empty beat when it ends, with no counter
pulses.

Abort
-----

``sec_abort_i`` in sector clock ``qa`` means that no sample of clock ``qa`` or
later belongs to the sector. The NCO makes no instant in those clocks. The
outcome depends on how far the sector got:

.. list-table::
   :header-rows: 1

   * - Sector state at ``qa``
     - Outcome
   * - Context never valid
     - No beat. The sequencer reports the sector through the retire port.
   * - Before column 0 is complete
     - Empty beat with ``TRUNCATED`` (and ``SYNC_MISS`` if the window had
       already closed)
   * - Inside the data
     - Beats up to the last complete column, ``eos`` with ``TRUNCATED``
   * - After ``qe``
     - The sector's beats and status are those of a normal end

An aborted sector never asserts ``sec_end_o`` after the clock of
``sec_abort_i``, also when its extent ended before the abort and
``sec_end_o`` was still on its way. The abort is then the sector's only end.
A ``sec_end_o`` in the clock of ``sec_abort_i`` belongs to a sector whose
extent ended before the gate fell, and the sequencer should take it as a
normal end. The next ``sec_start_i`` may come in any clock after
``sec_abort_i``. That sector's run waits until 16 clocks after the abort (see
`Sector timeline`_), so that the aborted sector's clocks have left the
pipeline before the next sector's clocks enter it.

Retired descriptors
-------------------

A descriptor without a sector on the media comes in on ``retire_valid_i``
with ``retire_tag_i`` and ``retire_status_i``. It is taken in a clock in
which ``retire_ready_o`` is high, and it leaves as one empty beat with
``has_slot`` clear, in order with the sectors. ``retire_ready_o`` is high
while no sector is running and no retired descriptor is still waiting to
leave. A started sector that still waits for its context does not run yet,
so a retire is taken then too. A retire waits in a one-entry buffer until
every sector that had run before it has sent its closing beat, and it leaves
in the next clock in which no beat of those sectors is sent, before any beat
of a later sector.
A retire taken in the clock in which a sector's context becomes valid leaves
before that sector's beats.

Loop slips
----------

A loop slip is a run of ``slip_len`` clocks in which the timing error stays
large. For every unfrozen clock ``q`` with ``q - qv >= acq_len`` up to ``qe``
(or ``qa - 1``), a run counter counts up when ``|E(q)| > 4 * slip_thresh``
and is cleared otherwise. When it reaches ``slip_len``, one slip is counted
and the counter is cleared. Frozen clocks leave it as it is, and
``slip_len`` = 0 turns slip detection off. For a sector with a slot every slip
pulses ``slip_o`` with ``slip_slot_o``.

Registers
---------

The front end uses the fields of ``srdc_pkg::fe_cfg_t``, latched per sector.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``bl_shift``
     - 4
     - Baseline loop gain shift, 0 holds the loop
   * - ``gain_shift``
     - 4
     - Gain loop gain shift, 0 holds the loop
   * - ``gain_init``
     - 8
     - Gain at the run start, LSB = 1/64
   * - ``asym``
     - 8, signed
     - MR asymmetry coefficient, LSB = 2^-14 per sample LSB
   * - ``ta_thresh``
     - 8
     - Thermal-asperity threshold on the mean sample
   * - ``ta_shift``
     - 4
     - Thermal-asperity low-pass shift
   * - ``guard``
     - 8
     - Erasure extension in samples
   * - ``nco_step``
     - 24
     - Nominal ADC samples per recovered sample, LSB = 2^-22
   * - ``acq_kp_shift``, ``acq_ki_shift``
     - 4, 4
     - Timing loop shifts during acquisition
   * - ``trk_kp_shift``, ``trk_ki_shift``
     - 4, 4
     - Timing loop shifts during tracking
   * - ``acq_len``
     - 16
     - Acquisition length in clocks from the run start
   * - ``preamble_len``
     - 16
     - Preamble columns, used for the nominal extent
   * - ``sync_pattern``, ``sync_mask``
     - 16, 16
     - Mark pattern (bit 15 first) and the bits compared
   * - ``sync_tol``
     - 4
     - Mismatches allowed
   * - ``sync_win_start``, ``sync_win_len``
     - 16, 16
     - Sync window in sector samples, start at least 64
   * - ``r1_phase``
     - 8
     - Reader 1 delay, LSB = 1/256 sample
   * - ``slip_thresh``, ``slip_len``
     - 8, 8
     - Loop-slip threshold and run length in clocks

Ports
-----

``srdc_frontend`` holds the two ingress units and timing recovery.

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``flush_i``
     - in
     - 1
     - Datapath reset, clears every sector in flight
   * - ``afe_r0_i``, ``afe_r1_i``
     - in
     - 4 x 8 signed
     - AFE samples, element 0 earliest
   * - ``sec_start_i``
     - in
     - 1
     - Pulse, a sector begins with sample 0 of this clock
   * - ``sec_ctx_valid_i``
     - in
     - 1
     - Level, the sector's context is valid
   * - ``sec_ctx_i``
     - in
     - ``ctx_t``
     - The sector's context, also for a sector without a slot
   * - ``sec_has_slot_i``, ``sec_slot_i``, ``sec_tag_i``, ``sec_status_i``
     - in
     - 1, 3, 16, 8
     - Valid with ``sec_ctx_valid_i``
   * - ``sec_abort_i``
     - in
     - 1
     - Pulse, the read gate fell
   * - ``sec_end_o``
     - out
     - 1
     - Pulse, the sector's extent ended 20 clocks ago
   * - ``retire_valid_i``, ``retire_ready_o``
     - in, out
     - 1, 1
     - Retired descriptor handshake
   * - ``retire_tag_i``, ``retire_status_i``
     - in
     - 16, 8
     - Tag and status of the retired descriptor
   * - ``fe_valid_o``, ``fe_beat_o``
     - out
     - 1, ``fe_beat_t``
     - Beats to the equalizer and the offset estimator, no backpressure
   * - ``freeze_o``
     - out
     - 1
     - Ingress loops held
   * - ``erase_inc_o``, ``erase_slot_o``, ``erase_cols_o``
     - out
     - 1, 3, 3
     - Erased data columns of a beat
   * - ``slip_o``, ``slip_slot_o``
     - out
     - 1, 3
     - One loop slip
   * - ``sync_o``, ``sync_found_o``, ``sync_slot_o``
     - out
     - 1, 1, 3
     - Sync result of a sector

All outputs come from flops. While ``rst_ni`` is low, ``retire_ready_o``,
``fe_valid_o`` and every pulse output are low. ``flush_i`` clears every
sector in flight, and from the clock after it no beat or pulse of those
sectors is sent and ``retire_ready_o`` is low for that clock. The front end
then waits for the next ``sec_start_i``, which may come in the first clock
after the flush or after ``rst_ni`` rises.
