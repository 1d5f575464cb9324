Suevite-RDC interface specification
===================================

Suevite-RDC is the read-channel datapath of a two-reader, two-track hard disk
drive. It takes four 8-bit samples per clock from each of two readers,
recovers timing, equalizes up to two tracks, detects them jointly and sends
hard decisions with 6-bit LLRs to the sector decoder over AXI4-Stream.
Software sets it up through an APB4 register port. This document defines what
is seen at those ports, exactly enough to build a reference model and tests
from it. Everything runs on one clock, and every number below is counted in
clocks, ADC samples, columns or beats as stated.

Ports
-----

All ports are synchronous to ``clk_i``. Outputs are driven from flops unless
the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 600 MHz clock, the ADC sample clock divided by four.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset of the whole block, released
       synchronously to ``clk_i``.
   * - ``afe_r0_i``, ``afe_r1_i``
     - in
     - 4 x 8
     - Samples of reader 0 and reader 1, two's complement. Element 0 is the
       earliest sample of the clock. Always valid.
   * - ``read_gate_i``
     - in
     - 1
     - Read gate from the disk controller, a level.
   * - ``desc_valid_i``, ``desc_ready_o``
     - in, out
     - 1, 1
     - Descriptor handshake. A descriptor is taken in a clock where both are
       high.
   * - ``desc_i``
     - in
     - 41
     - Descriptor, ``srdc_pkg::desc_t`` (see `Descriptors`_).
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1, 1
     - AXI4-Stream handshake to the sector decoder.
   * - ``m_axis_tdata_o``
     - out
     - 64
     - Four columns of two tracks, one byte per column and track.
   * - ``m_axis_tkeep_o``
     - out
     - 8
     - One bit per byte of ``m_axis_tdata_o``.
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a sector.
   * - ``m_axis_tuser_o``
     - out
     - 24
     - Bits 15:0 sector tag, bits 23:16 sector status on the ``TLAST`` beat
       and zero on other beats.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control.
   * - ``paddr_i``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - Write data and strobes. ``pprot_i`` is ignored.
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - Read data, ready and error.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high level.

While ``rst_ni`` is low, ``desc_ready_o``, ``m_axis_tvalid_o``, ``pready_o``
and ``irq_o`` are low, so no port accepts or offers a transfer.

Media format and modes
----------------------

A sector on the media is a preamble, a sync mark and ``length`` data columns.
A column is the data of one bit position on every detected track. The
preamble is the 2T pattern ``1100`` repeated, the sync mark is the 16 bits of
``SYNC_PATTERN`` (bit 15 first), and both are written on every track. Bits are
mapped to levels as 0 to -1 and 1 to +1.

.. list-table::
   :header-rows: 1

   * - Mode
     - ``desc_i.mode``
     - Readers
     - Samples per column
     - Tracks
     - Highest column rate
   * - Conventional
     - 0
     - r0
     - 1
     - 1
     - 2.0 G/s
   * - Single-reader two-track (SRTR)
     - 1
     - r0 at 2x
     - 2 (even, odd)
     - 2
     - 1.15 G/s
   * - Dual-reader two-track
     - 2
     - r0 and r1
     - 1 per reader
     - 2
     - 2.0 G/s

The equalizer sees every mode as two lanes. In dual-reader mode lane 0 is r0
and lane 1 is r1. In SRTR mode lane 0 is the even and lane 1 the odd
recovered sample of r0. In conventional mode lane 1 is zero and only track 0
is detected and sent.

Columns are numbered from 0 at the first data column of the sector. A beat is
four columns ``4j`` to ``4j+3``. A segment is 1,024 columns: segment ``s``
has the body columns ``1024s`` to ``1024s+1023``, cut at ``length``. Offset
windows are 256 columns aligned the same way, so four windows make a segment.

Descriptors
-----------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Returned in ``TUSER`` and in the status record.
   * - ``mode``
     - 2
     - 0 conventional, 1 SRTR, 2 dual-reader. 3 is treated as 2.
   * - ``length``
     - 16
     - Data columns, 1 to 65,535.
   * - ``bank_auto``
     - 1
     - 1 lets the offset estimator choose the bank of every segment after
       the first.
   * - ``bank_init``
     - 4
     - Bank of the first segment, and of every segment when ``bank_auto``
       is 0.
   * - ``lms_en``
     - 1
     - Enables LMS adaptation for the sector.
   * - ``last``
     - 1
     - Last sector of a read.

The packing in ``desc_i`` is that of ``srdc_pkg::desc_t``, with ``tag`` in
the most significant bits and ``last`` in bit 0.

Output stream
-------------

Every sector gives exactly one packet, in the order in which the sectors
were paired with descriptors. The exception is a sector removed by a datapath
reset, which gives no packet and only a ``FLUSHED`` status record. Beat ``j`` of a packet carries columns ``4j``
to ``4j+3``. Byte ``2i+t`` of ``TDATA`` (bits ``16i+8t+7`` to ``16i+8t``)
holds column ``4j+i`` of track ``t``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7
     - Hard decision
   * - 6
     - Erasure flag
   * - 5:0
     - LLR, two's complement, positive for a 1, range -31 to 31

``TKEEP`` is set for the bytes that carry data. The last data beat of a
sector whose length is not a multiple of four has the bytes of the missing
columns cleared. In conventional mode the track 1 bytes are zero and their
``TKEEP`` bits are clear. A sector that produced no columns is one beat with
``TKEEP`` all zero and ``TLAST`` set. A packet cut by an
output overflow or closed by a datapath reset ends with an extra beat with
``TKEEP`` all zero and ``TLAST`` set. Otherwise ``TLAST`` is on the last data beat. ``TUSER`` carries the tag
on every beat and the status on the ``TLAST`` beat.

Sector status bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``SYNC_MISS``
     - The sync mark was not found in its window.
   * - 1
     - ``DESC_LATE``
     - The read gate fell before the sector's descriptor arrived.
   * - 2
     - ``TRUNCATED``
     - The read gate fell inside the data, or a datapath reset closed the
       packet.
   * - 3
     - ``OVERFLOW``
     - The output FIFO was full and the rest of the sector was dropped.
   * - 4
     - ``OVERRUN``
     - An engine input buffer would have been overwritten.
   * - 5
     - ``FLUSHED``
     - A datapath reset removed the sector before its packet started.
   * - 6
     - ``NO_SLOT``
     - No context slot was free when the sector started.
   * - 7
     - ``ABANDONED``
     - The sector's read was abandoned before the sector started.

Detection arithmetic
--------------------

This section is the bit-exact contract from equalizer input to output bytes.
Integers are two's complement. ``floor`` is rounding toward minus infinity,
which an arithmetic right shift gives. ``sat(x, w)`` clamps ``x`` to the
range of a ``w``-bit signed number.

Segment streams
~~~~~~~~~~~~~~~

Every segment is equalized and detected with one bank, as its own stream of
steps. For a sector of ``L`` columns and segment ``s``:

.. list-table::
   :header-rows: 1

   * - Part
     - Columns
   * - Warm-up (none for ``s = 0``)
     - ``1024s - 64`` to ``1024s - 1``
   * - Body
     - ``1024s`` to ``min(1024s + 1024, L) - 1``
   * - Tail
     - ``1024s + 1024`` to ``min(1024s + 1088, L) - 1``

``L`` is the sector's length, or the number of complete columns received when
the read gate falls inside the data. Step ``k`` of the segment is its
``k``-th column, counting from 0 at the first warm-up column (at the first
body column for ``s = 0``). ``N`` is the number of steps.

Equalizer
~~~~~~~~~

A bank entry holds, for each output track ``t`` and lane ``l``, twelve 10-bit
coefficients ``c[t][l][k]``, and for each track the target taps ``h0``,
``h1``, ``h2``, ``g1``, ``g2`` (7-bit) and the noise-predictor taps ``p1``,
``p2`` (6-bit). With ``x_l[m]`` the lane sample of column ``m``:

.. code-block:: text

   acc_t[n] = sum over l = 0..1, k = 0..11 of c[t][l][k] * x_l[n + 6 - k]
   y_t[n]   = sat(floor((acc_t[n] + 128) / 256), 8)

``x_l[m]`` is the lane sample for ``-8 <= m < L`` (columns before 0 are the
end of the sync mark) and zero for ``m >= L``. The erasure flag of column
``n`` is that of its lane samples. The bank used for every column of a
segment stream is the segment's bank, so overlap columns are equalized once
with each neighbour's bank. The bank of segment 0 is ``bank_init``. With
``bank_auto`` 0 every segment uses ``bank_init``. With ``bank_auto`` 1 the
bank of segment ``s + 1`` is the offset bin in force after the window that
ends on the last body column of segment ``s``.

Trellis
~~~~~~~

The state after step ``k`` is ``S = {a1[k-1], a0[k-1], a1[k], a0[k]}``
(bit 3 first), where ``at[m]`` is the bit of track ``t`` in column ``m``. A
branch into state ``S`` at step ``k`` comes from state
``P = {x1, x0, S[3], S[2]}``, where the choice ``x = {x1, x0}`` is the
column ``k-2`` bits. The four choices ``x = 0..3`` are the four branches.
With levels ``A = 2a - 1``, the ideal sample of track ``t`` on that branch is

.. code-block:: text

   ideal_t = h0*At[k] + h1*At[k-1] + h2*At[k-2] + g1*Au[k-1] + g2*Au[k-2]

where ``u = 1 - t`` and the taps are those of track ``t``.

Noise prediction
~~~~~~~~~~~~~~~~

Each state keeps, per track, the noise of the branch that survived into it.
The noise of a branch at step ``k`` is ``e_t = y_t[k] - ideal_t`` (11 bits,
no saturation), or zero when column ``k`` is erased. For a branch from
``P`` into ``S`` at step ``k``:

.. code-block:: text

   n1 = noise stored with P after step k-1 (zero for k = 0)
   n2 = noise stored with the survivor predecessor of P after step k-2
        (zero for k <= 1)
   r_t = sat(y_t[k] - ideal_t - floor(p1*n1 / 32) - floor(p2*n2 / 32), 7)
   b_t = r_t * r_t

``n1`` and ``n2`` are the noise values of track ``t`` along the survivor path
of ``P``. The branch metric is ``b_0 + b_1`` (``b_0`` alone in conventional
mode), and zero on every branch when column ``k`` is erased.

Add, compare, select
~~~~~~~~~~~~~~~~~~~~

Path metrics are 16-bit and wrap. ``a`` is better than ``b`` when
``(a - b) mod 2^16``, read as a signed 16-bit number, is negative. Each
state takes the candidates ``PM(P) + BM`` of its four branches, modulo
``2^16``. Scanning ``x = 0..3`` in order, a candidate replaces the current
best only if it is strictly better, so ties go to the lower ``x``. The
survivor is the best, the runner-up is the best of the other three by the
same scan, and

.. code-block:: text

   dm = min(4095, (cand_runner_up - cand_survivor) mod 2^16)

In conventional mode only ``x = 0`` and ``x = 1`` (track 1 bit zero) take
part, and the four states with ``S[3] = S[1] = 0`` are the real states.

Before step 0 every path metric is 0 and every stored noise is 0. For
``s = 0`` (no warm-up) the state ``{p[1], p[1], p[0], p[0]}`` built from the
last two sync-mark bits starts at 0 and every other state at 4,096. In
conventional mode that state is ``{0, p[1], 0, p[0]}``. The best state after
a step is the one with the best metric, ties to the lower index, among all
states (the real states in conventional mode).

Traceback and soft output
~~~~~~~~~~~~~~~~~~~~~~~~~

The steps of a segment form blocks of 64, block ``b`` holding steps ``64b``
to ``64b + 63``. Block ``b`` is decoded by tracing back from the best state
after step ``e = min(64b + 128, N) - 1``. A tracer holding state ``S`` at
step ``m`` reads ``dec`` of ``S`` at step ``m`` and moves to
``{dec, S[3], S[2]}`` at step ``m - 1``. The maximum-likelihood (ML) path
gives column ``m`` of every track as bits 1:0 of its state at step ``m``.

At every step ``m`` with ``m <= e`` that the ML tracer passes, a competitor
starts at step ``m - 1`` in state ``{rdec, S[3], S[2]}``, where ``S`` is the
ML state and ``rdec`` the runner-up choice at step ``m``, with the value
``delta = dm`` of ``S`` at step ``m``. It follows the survivor decisions like
the ML tracer. The reliability of column ``c`` and track ``t`` is

.. code-block:: text

   rel = min(4095, delta of every competitor started at m in c+1 .. min(c+16, e)
                   whose track t bit in column c differs from the ML bit)

Only body columns are sent. Each gives, per track, the hard decision of the
ML path and

.. code-block:: text

   q   = min(31, floor(rel / 2^LLR_SHIFT))
   llr = q for a 1, -q for a 0, and 0 with the erasure flag set when the
         column is erased

``LLR_SHIFT`` is the register value latched for the sector.
