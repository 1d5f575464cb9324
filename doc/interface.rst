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

This is version 1.0 of the block, and the ``VERSION`` register reads
0x00010000.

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

Port timing
~~~~~~~~~~~

The block gets the part of the 1,667 ps clock that the logic outside does
not use. An input delay is the time after the rising edge of ``clk_i`` at
which the input settles (max) or may first change (min). An output delay is
the time the receiver needs before the next edge (max), and a negative min
is the time the output must hold after the edge for the receiver. Every
group below assumes the logic on the other side is clocked by ``clk_i`` and
placed next to the block.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Input max
     - Input min
     - Output max
     - Output min
   * - Reset
     - ``rst_ni``
     - 400 ps
     - 60 ps
     -
     -
   * - AFE
     - ``afe_r0_i``, ``afe_r1_i``
     - 300 ps
     - 60 ps
     -
     -
   * - Controller
     - ``read_gate_i``, ``desc_valid_i``, ``desc_i``, ``desc_ready_o``
     - 500 ps
     - 60 ps
     - 500 ps
     - -50 ps
   * - AXI4-Stream
     - ``m_axis_*``
     - 600 ps
     - 60 ps
     - 600 ps
     - -50 ps
   * - APB4
     - ``p*_i``, ``prdata_o``, ``pready_o``, ``pslverr_o``
     - 600 ps
     - 60 ps
     - 600 ps
     - -50 ps
   * - Interrupt
     - ``irq_o``
     -
     -
     - 800 ps
     - -50 ps

The AFE samples come from the converter's retiming flops, so they get the
shortest delay. APB4 and AXI4-Stream allow for the bridge's address decode
and the decoder's ready logic. The interrupt goes to an interrupt controller
that registers it at once.

``rst_ni`` may fall at any time, and every flop is then reset without a
clock. It must rise synchronously to ``clk_i``, from the SoC's reset
synchronizer in this clock domain, inside the reset budget above. The block
has no synchronizer of its own. Inside the block the reset is a buffered
tree to every flop, and its recovery and removal times are checked at both
corners after layout like any other path.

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

Plant
~~~~~

The testbench (``dv/tb/srdc_tb_pkg.sv``) and the float model
(``dv/model/srdc_float.py``) drive the block from the same plant, and every
table, threshold and limit in this specification was designed or measured
on it. Four tracks (-1 to 2) are written at 14.5 nm bit and track pitch.
Every island has a 2D Gaussian response of PW50 19.8 nm along the track and
24.8 nm across it, with its amplitude and both positions fluctuating by 5%
(of 1, of the bit pitch and of the track pitch, Gaussian). In SRTR mode
tracks -1 and 1 are staggered by half a bit. In dual-reader and conventional
mode reader 0 sits at the head offset and reader 1 one track pitch above
it. In SRTR mode reader 0 sits half a track pitch above the offset.

The readback passes a fifth-order Bessel low-pass with its -3 dB point at
1.6 GHz before the converter. The AFE has one filter for every mode,
because it does not retune between back-to-back sectors, so in cycles per
column the cutoff is 0.8 at 2.0 G columns per second and 1.39 at 1.15 G.
The filter acts in time on the continuous readback. We tabulate the
Gaussian pulse through its impulse response on a 0.05 nm grid along the
track, at the sector's column rate, and drop the filter's delay at DC (a
fixed 0.24 ns latency), so a pulse stays centred on its island. Table
entries below ``1e-4`` are cut off. The poles of the filter are ``2 pi
1.6e9`` times the standard fifth-order Bessel poles normalized to a -3 dB
point of 1 rad/s: ``-0.95767655 +- 1.47112432j``, ``-1.38087733 +-
0.71790959j`` and ``-1.50231627``.

Noise is white and Gaussian at the converter input, behind the filter, with
standard deviation ``10^(-SNR/20)`` of the unfiltered peak of one island. The free-running ADC
takes 2.4 G samples per second per reader, ``(1 + offset)`` times the
nominal rate, and gives ``round(38 * v)`` clipped to -128 to 127. The gain
of 38 leaves headroom above the largest clean readback (about 2.9), so
clean media at the test SNRs (18 dB and up) saturates on fewer than 1 in
10,000 columns. In 240,000 samples per mode at 18 dB none saturated. A
thermal asperity holds its samples at 127 (full scale) and then adds a
baseline of 1.5 that decays with a time constant of 150 samples.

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
     - Enables LMS adaptation of the equalizer for the sector (`LMS`_).
   * - ``last``
     - 1
     - Last sector of a read.

The packing in ``desc_i`` is that of ``srdc_pkg::desc_t``, with ``tag`` in
the most significant bits and ``last`` in bit 0.

Sectors and descriptors
-----------------------

The sequencer pairs every sector on the media with exactly one descriptor,
in the order in which the descriptors were taken. A sector's position on the
media follows from the read gate and from the end of the previous sector,
never from what the sector contains, so a sector whose sync mark is missed or
whose descriptor is late still keeps every later sector in step. Each sector
that finds a free context slot carries that slot, and every datapath unit
looks up the sector's descriptor and configuration by slot number.

All clock numbers below count clocks of ``clk_i``. "Clock t" is the clock in
which an input is sampled high (at the rising edge that ends it) or in which
an output is high.

Normal operation
~~~~~~~~~~~~~~~~

Descriptors are taken on ``desc_valid_i`` and ``desc_ready_o`` into a queue
of four. ``desc_ready_o`` is low while the queue holds four, and also while
the queue and the sectors in flight together reach 32 (see `Sectors in
flight`_), so a descriptor waits at the port until a place frees.

A read starts when the read gate rises. If ``read_gate_i`` is low in clock
t-1 and high in clock t, a sector starts, and ``sec_start_o`` is high in
clock t+1. The front end takes sample 0 of clock t+1 as the sector's first
ADC sample. The sector takes the descriptor at the head of the queue, if
there is one in clock t, and it takes the lowest free context slot.

The front end reports the end of the sector's extent with ``sec_end_i``. If
``sec_end_i`` is high in clock t, the read gate is still high in clock t and
the sector's descriptor does not have ``last`` set, the next sector starts
with ``sec_start_o`` in clock t+1. Sectors of one read therefore follow each
other with no gap. After the sector of a ``last`` descriptor ends, no sector
starts until the gate has fallen and risen again. A gate held high a little
past the last sector does not start another sector, and the next read's
descriptor stays queued for the next rise.

Example: descriptors 7 (``last`` 0) and 8 (``last`` 1) are queued and the
gate rises in clock 100. Sector 7 starts in clock 101. The front end raises
``sec_end_i`` in clock 400, sector 8 starts in clock 401, and after its
``sec_end_i`` nothing starts even if the gate stays high.

The sector's packet leaves the output stream later. In the clock after the
closing beat's handshake, the output stage pulses ``sector_done_i`` with the
sector's tag, final status and column count. The sequencer then frees the
slot and writes the sector's status record, with the slot's counters, into
the status FIFO (see `Status FIFO`_). Records are written in the order of the
packets.

Context slots
~~~~~~~~~~~~~

There are eight slots. A slot holds the descriptor, the scalar front-end and
detector registers, and the index of the table copy that the sector uses
(``ctx_t``). The table copy is fixed when the sector starts, and a pending
table swap is taken at that moment. The descriptor and the registers are
latched when the sector is paired with its descriptor, which is at the start
or, for a late descriptor, when it arrives. The slot's per-sector counters
are cleared when the slot is taken.

A slot is live from its sector's ``sec_start_o`` clock through the clock of
its ``sector_done_i``. A slot freed by ``sector_done_i`` in clock t can be
taken by a sector whose start is decided in clock t+1 or later
(``sec_start_o`` in t+2).

Back-to-back operation with eight slots is guaranteed when every sector's
extent (preamble, sync mark and data) is at least 258 clocks and each
sector's ``sector_done_i`` comes at most 1,800 clocks after its
``sec_end_i``, which is the specification's latency limit. Sector k's slot is
then free for sector k+8 because 7 x 258 is at least 1,801. At the highest
column rates 258 clocks are about 861 columns (2.0 G columns/s, for example
a 128-column preamble, the 16-column mark and 717 data columns) and about
495 columns (SRTR at 1.15 G columns/s). Shorter sectors work as long as the
output keeps up, but a sector can then find no free slot.

Late descriptors
~~~~~~~~~~~~~~~~

If the queue is empty when a sector starts, the sector starts anyway, with
``sec_ctx_valid_o`` low. The sync window still counts from the sector's
start. A descriptor taken in clock a is paired with the waiting sector, and
``sec_ctx_valid_o`` rises in clock a+2. A descriptor taken in the clock of
the gate's rise is therefore late by one clock. The front end must not raise
``sec_end_i`` for a sector before its ``sec_ctx_valid_o`` is high, because
the extent depends on the descriptor's length.

A late descriptor must still come in time for the sector's sync window. We
number sector clocks from 0 at the sector's ``sec_start_o`` clock, as the
front end does, and the sector's sync deadline is sector clock

.. code-block:: text

   qd = ceil((sync_win_start + sync_win_len) / 4)

with both fields of ``FE_SYNC_WIN`` as they are in the clock before
``sec_start_o``. It is the first clock whose four ADC samples all lie past
the window. A descriptor pairs with the waiting sector only if
``sec_ctx_valid_o`` then rises in sector clock qd-1 or earlier, that is, if
it is taken in sector clock qd-3 or earlier. A sector still waiting after
that is ``DESC_LATE``. ``sec_abort_o`` is high in sector clock qd and the
sector ends there as if the gate had fallen. The read ends with it: no
further sector starts until the gate has fallen and risen again, the late
sector's descriptor is retired ``DESC_LATE`` when it arrives, and the rest of
its read is retired ``ABANDONED``, in the order given below.

The front end's run of a late sector starts by sector clock qd-1. With its
mark found, the sector ends where its data ends, whenever its descriptor
paired. With its mark missed, the count that ends it makes up for the clocks
before the run (see `Sector end`_), so it ends about where it would have
ended with its descriptor on time.

Example: ``sync_win_start`` is 64 and ``sync_win_len`` is 1,200, so qd is
316. A sector has ``sec_start_o`` in clock 1,000 with the queue empty. A
descriptor taken in clock 1,313 pairs, and ``sec_ctx_valid_o`` rises in
clock 1,315. If none has been taken by clock 1,313, ``sec_abort_o`` is high in
clock 1,316, and the next descriptor, even one taken in clock 1,314, is
retired with ``DESC_LATE``.

If the gate falls before the descriptor arrives, the sector is ``DESC_LATE``
in the same way, with ``sec_abort_o`` in the clock after the fall. A
``DESC_LATE`` sector has produced nothing, its slot is released at once, and
the front end sends nothing for it. The next descriptor to arrive is consumed by it and is
retired as an empty packet with ``DESC_LATE`` under its own tag. A
descriptor taken in clock a is too late when the gate is low in clock a+1.
A read whose gate rises while a datapath reset is pending gets no sector and
owes its first descriptor in the same way (step 1 of `Datapath reset`_).

Retired descriptors
~~~~~~~~~~~~~~~~~~~

A descriptor whose sector will never be on the media is retired. The
sequencer offers it to the front end on ``retire_valid_o`` with its tag and
``retire_status_o``, and the front end sends it through the datapath as a
sector without data, in order with the sectors. ``retire_valid_o`` stays high
with the same tag and status until ``retire_ready_i``, except that it drops
when a datapath reset begins. The front end must accept a retire between
sectors and while its current sector is still waiting for its descriptor,
because that descriptor can be queued behind the ones being retired.

A read is abandoned when the gate falls before the read's ``last`` sector has
ended, or when a datapath reset is taken while the read is open. A read that
ended with a ``DESC_LATE`` sector, whether by the deadline, a gate fall or a
reset, is no longer open, so a later gate fall or reset abandons nothing. Every
remaining descriptor of that read, queued or still to arrive, up to and
including the one with ``last``, is retired with ``ABANDONED``. Nothing of an
abandoned read can pair with a later read: a sector of the next read that
starts meanwhile waits, as for a late descriptor, until the abandoned
descriptors have been retired.

Retiring follows the order of the descriptors. The abandoned rest of a read
leaves first, then the descriptor of a ``DESC_LATE`` sector, and then, if
that descriptor was not ``last``, the rest of its read as ``ABANDONED``. How
soon a retired descriptor leaves the queue is not specified.

Example: descriptors 20, 21 and 22 are queued (22 is ``last``) and the gate
falls during sector 21. The front end closes sector 21 with ``TRUNCATED`` and
descriptor 22 is retired with ``ABANDONED``. If instead the gate rises and
falls with the queue empty, and descriptors 30 (``last`` 0) and 31 (``last``
1) arrive afterwards, 30 is retired with ``DESC_LATE`` and 31 with
``ABANDONED``.

Sectors in flight
~~~~~~~~~~~~~~~~~

A sector is in flight from the clock it is paired with its descriptor, or
from the clock its descriptor is retired, until its status record is written.
It no longer counts in the clock in which its record is written, so
``desc_ready_o`` can rise in that clock. The sequencer tracks at most 32 sectors in flight. Each queued descriptor will
become one of them, by pairing or by retiring, so the descriptor port takes a
descriptor only while the queue and the sectors in flight hold fewer than 32
together. A retire therefore never waits for a place, because its descriptor
already holds one.

A sector start cannot wait, because acquisition is never held. Once the port
has closed, the queue runs empty and a sector that starts finds no descriptor.
It waits for one as a late sector does. If its sync deadline passes or the
gate falls first, the sector is ``DESC_LATE`` and its descriptor is retired
when a place frees.

Example: the output is held not ready while one read of 40 sectors passes.
Sectors 0 to 7 take the eight slots and sectors 8 to 31 start without one
(``NO_SLOT``). The port then stays closed, and sector 32 finds no descriptor
and becomes ``DESC_LATE`` at its sync deadline. The read ends there, so
sectors 33 to 39 are never started, and their descriptors are retired
``ABANDONED`` after the output resumes. Every one of the 40 gets its packet
and its record, in descriptor order.

The bound sets the depth of each per-sector store behind the sequencer, so
that none of them can overflow however long the output stalls:

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Store
     - Places
     - What fills it
   * - Elastic buffer sector records
     - 32
     - One per sector in flight
   * - Elastic buffer end records
     - 8
     - One per sector with columns, which always has a slot
   * - Dispatch-order FIFO
     - 48
     - One record per empty sector in flight, and 16 places for segment
       records
   * - Output FIFO reserve
     - 34
     - One closing beat per sector in flight, and two beats of slack

Because the reserve always has room for a closing beat, the reassembly never
waits for the output. A segment record waits only for its own engine, and
data beats that find the output FIFO's 256-entry data area full are dropped
(``OVERFLOW``). Segment records then stay in the FIFO only for the detection
latency, which the output cannot lengthen. Only a sector's last segment can
be shorter than 1,024 body columns, and only sectors with slots have
segments, so at most 8 short segments are in flight. A full segment takes at
least 307 clocks to arrive, so at most 7 of them are pushed within the
1,800-clock latency limit. That makes 15 segment records, within the 16
places. The sizing only keeps the equalizer from waiting. The FIFO itself
cannot overflow, because the equalizer waits for a place before each stream
(see `Backpressure`_).

A ``DESC_LATE`` sector owes a descriptor until one arrives and is retired
for it, and the sequencer counts at most 255 such sectors. A read can have
only one, because the read ends with it, but reads can go on while the port
stays closed, so 255 one-sector reads during one long output stall reach
the limit. A sector that becomes ``DESC_LATE`` while 255 are owed can't be
counted, and a descriptor would then pair with the wrong sector. The
sequencer gives up the pairing instead. It sets ``STATUS.PAIR_LOST``, starts
no sector at any later rise of the gate, and retires every descriptor it
takes as if each read's sector had been late, the first descriptor of each
read with ``DESC_LATE`` and the rest of the read with ``ABANDONED``. Only a
datapath reset whose write has its setup phase while ``STATUS.PAIR_LOST`` is
set ends this. In its first ``flush_req_o`` clock the count of owed
descriptors is zero and ``STATUS.PAIR_LOST`` is low. A descriptor taken
before that clock is still retired by the rule above, after the flush if it
is still queued, and a read whose rest was not taken by then ends with its
last queued descriptor. A read whose gate rises from that clock on while the
flush is still pending is owed a descriptor like any read that starts
during a flush (see `Datapath reset`_), and the reads after the flush pair
with the descriptors that follow. Software should therefore offer only
descriptors of reads whose gate rises in or after the first ``flush_req_o``
clock, including those that start during the flush. A read whose gate rises
earlier gets no sector and owes nothing.

Example: ``STATUS.PAIR_LOST`` is set and the output has been held not ready
for a while. ``CTRL.DP_RESET`` is written, ``flush_req_o`` rises in clock
10,000, and the output stays stalled until clock 15,000, so ``flush_o``
comes after that. A read whose gate rises in clock 11,000 gets no sector and
is owed. Its descriptor, taken after ``flush_o``, is retired ``DESC_LATE``,
and the next read pairs with the descriptor after it.

Errors and their outcomes
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Gate falls inside a sector with a descriptor
     - ``sec_abort_o`` in the clock after the fall. The front end ends the
       sector with ``TRUNCATED``. If the read is not finished, the rest is
       retired ``ABANDONED``.
   * - Gate falls before the descriptor arrives
     - ``sec_abort_o`` as above. The next descriptor is retired
       ``DESC_LATE``.
   * - No descriptor by the sync deadline
     - ``sec_abort_o`` in sector clock qd and the read ends. The next
       descriptor is retired ``DESC_LATE`` and the rest of its read
       ``ABANDONED``.
   * - A sector becomes ``DESC_LATE`` while 255 are owed
     - Pairing is given up until a datapath reset is requested
       (``STATUS.PAIR_LOST``).
   * - Gate falls in the clock of ``sec_end_i``
     - The sector ends normally, with no ``sec_abort_o`` and no next sector.
       The rest of an unfinished read is ``ABANDONED``.
   * - No free slot at the start
     - The sector starts with ``sec_has_slot_o`` low and ``sec_status_o`` set
       to ``NO_SLOT``, is paired with its descriptor as usual, and gives an
       empty packet with ``NO_SLOT``. Acquisition is never held.
   * - Datapath reset
     - The open packet is closed ``TRUNCATED``, keeping the bits already
       raised for it, every other sector in flight is reported ``FLUSHED``,
       and the rest of the read is ``ABANDONED``.
   * - 32 sectors in flight
     - ``desc_ready_o`` stays low until a record is written. A sector that
       starts meanwhile waits for its descriptor and is ``DESC_LATE`` if the
       gate falls first.
   * - Elastic buffer full
     - The sector keeps the columns written so far and gets ``OVERRUN``.
       ``CNT_EB_LOST`` counts it. See below.

The elastic buffer holds 128 beats (512 columns) of lane samples for the
equalizer. A beat becomes free one clock after the equalizer stops needing
it, because the buffer registers the equalizer's oldest needed position
before it compares. A beat written while the buffer holds 128 beats that are
not yet free is dropped instead, and so is every later beat of the same
sector. The sector's end is then its last kept
beat. It is equalized and detected as a sector of that many full beats, with
zero samples after them, and its packet carries ``OVERRUN``. The columns near
the cut therefore differ from those of the uncut sector. The next sector
starts writing at the next free place, so it is complete if the buffer has
room for its first beat. ``OVERRUN`` keeps one meaning, columns of the sector
were lost before detection, and ``CNT_EB_LOST`` tells a loss in the elastic
buffer apart from an engine input buffer overrun (``CNT_OVERRUN``).

The offset estimator sees the same beats as the buffer and is told which of
them the buffer dropped. From its first dropped beat on, a cut sector makes
no window decision. Window ``w`` of a cut sector decides, reports and gives
its bank entry only if data beat ``64w + 64``, the beat that carries column
``256w + 257``, was kept, and a sector cut in a history beat decides
nothing. The estimator therefore gives bank entries for exactly the segments
that the cut sector keeps, and the sector's record holds the histogram and
final bin of the windows before the cut. The equalizer also drops any bank
entry still queued for a sector when it closes that sector, so an entry of
an earlier sector can never stand in front of the next sector's.

Example: a dual-reader sector of 4,096 columns with ``bank_auto`` loses data
beat 300 (columns 1,200 to 1,203) and every beat after it. It keeps 300
beats, so it has segments 0 and 1. Windows 0 to 3 decide (their beats 64 to
256 were kept), and window 3 gives the entry of segment 1. Windows 4 to 15
make no decision and give no entry, and the record has four deciding
windows.

The equalizer reads up to four columns per clock and the front end writes
at most 3.34 (2.0 G columns/s at 600 MHz). The equalizer starts to load a
sector's bank when the sector's first beat arrives, so a sector whose bank
differs from the one before waits about 31 clocks, in which about 26 of its
beats arrive. With a preamble of at least 128 columns and the 16-column mark,
back-to-back sectors start at least 43 clocks apart, and the equalizer has
caught up before the next sector arrives. The buffer therefore cannot fill
with legal traffic at that preamble. A shorter preamble is not excluded, and
the rule above then applies. The ``eq_overflow`` test runs the worst case at
the 128-column preamble, 40 back-to-back 24-column sectors with a new bank
each, and then forces a loss by stalling the equalizer from the testbench.
Its worst fill without the stall is 29 of 128 beats, in the 3,000-column
sector after a bank change (``make test-top``, ``eq_overflow`` seed 27).

``sec_abort_o`` is high in clock t+1 when the gate is high in clock t-1, low
in clock t, a sector is in progress and ``sec_end_i`` is low in clock t. It
is also high in sector clock qd of a sector that is still waiting for its
descriptor there (see `Late descriptors`_). A sector is in progress from its
``sec_start_o`` clock until its ``sec_end_i`` or abort. After ``sec_abort_o`` the front end must not raise ``sec_end_i``
for that sector, even if its extent had already ended, because the next
``sec_end_i`` would end the following sector. The sequencer ignores
``sec_end_i`` while no sector is in progress.

Datapath reset
~~~~~~~~~~~~~~

Writing ``CTRL.DP_RESET`` flushes every sector in flight and leaves the
registers, tables, counters and status FIFO alone. The sequence is:

1. ``flush_req_o`` rises two clocks after the setup phase of the write, and
   ``desc_ready_o`` and ``retire_valid_o`` go low with it. Neither a gate
   rise nor a ``sec_end_i`` seen while ``flush_req_o`` is high starts a
   sector. A rise or ``sec_end_i`` seen in the clock before still starts
   its sector, with ``sec_start_o`` in the first ``flush_req_o`` clock, and
   the reset then removes it. A read whose gate rises while ``flush_req_o`` is high gets
   no sector and is counted as owed, like a ``DESC_LATE`` sector, so its
   descriptor is retired ``DESC_LATE`` and does not pair with a later read.
   The flush can stay pending for as long as the output holds its beat, and
   every rise in that time counts. A reset written while pairing is given
   up clears ``STATUS.PAIR_LOST`` and the owed count as ``flush_req_o``
   rises (see `Sectors in flight`_), so the rises during its flush count
   too.
2. The output stage lets the beat it presents finish its handshake. If a
   packet is still open at the port, the output stage closes it with one more
   beat that has ``TKEEP`` all zero and ``TLAST`` set. Its status is
   ``TRUNCATED`` together with every bit raised for that sector before the
   clock in which the closing beat is made: ``OVERFLOW`` when the output FIFO
   had already dropped some of its columns, and the bits of its segments that
   reached the dispatch (``OVERRUN``, and ``TRUNCATED`` or ``SYNC_MISS`` from
   the front end). That packet gives its own ``sector_done_i`` and record,
   with the same status, once the closing beat has left.
3. With no beat presented and no packet open, the output stage raises
   ``flush_ack_i`` for exactly one clock, at least one clock after the
   ``sector_done_i`` of a closed packet. ``flush_req_o`` is still high in that
   clock. No ``sector_done_i`` and no beat come in the ``flush_ack_i`` clock
   or in the ``flush_o`` clock.
4. ``flush_o`` is high for exactly one clock, the clock after
   ``flush_ack_i``, and every datapath unit clears itself in that clock.
   ``flush_req_o`` is low again in it.
5. In the following clocks the sequencer writes one ``FLUSHED`` record per
   clock for every sector that was paired and had not reached
   ``sector_done_i``, oldest first. A retired descriptor whose empty packet
   had not left is one of them, and its record has ``FLUSHED`` added to its
   status. Then ``STATUS.FLUSH_BUSY`` falls and ``INT_STATUS.FLUSH_DONE`` is
   set.

Every sector that was paired before the reset therefore has exactly one
record, and it has either a packet or ``FLUSHED`` in that record, never both.
A sector whose first beats were already in the output FIFO but not yet at the
port is flushed and gives no packet.

Example: descriptors 256, 257 and 258 (``last``) form one read, and
``CTRL.DP_RESET`` is written while the packet of 256 is leaving and 257 is on
the media. The packet of 256 ends with a closing beat and a record with
``TRUNCATED``. Sector 257 gets a ``FLUSHED`` record and no packet. Descriptor
258 is retired as an empty packet with ``ABANDONED`` once the ``FLUSHED``
record is written.

``desc_ready_o`` can be high again from the clock after ``flush_o``, so a
descriptor offered in that clock is taken. The next sector starts at the next
rise of the gate seen in or after the ``flush_o`` clock. A gate that is still
high after the reset must fall and rise first. A sector that was waiting for
its descriptor when the reset was taken is treated as ``DESC_LATE``. Retiring
resumes once the ``FLUSHED`` records are written.

Hardware reset
~~~~~~~~~~~~~~

While ``rst_ni`` is low every flop of the sequencer and registers is reset,
``desc_ready_o`` is low and no port accepts a transfer. The queue, the slots
and the pending retires are emptied, and nothing is reported for sectors in
flight. ``desc_ready_o`` rises at the first clock edge after ``rst_ni``
rises, so a descriptor offered in the first clock after reset is taken in the
second. The read gate counts as high at reset: it must be seen low at least
once after reset before a rise starts a sector.

Concurrent events
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events in one clock
     - Outcome
   * - Descriptor offered in the clock the queue frees a place
     - Not taken. ``desc_ready_o`` rises in the next clock.
   * - ``sector_done_i`` frees a slot in the clock a sector starts
     - The freed slot is not available to that sector.
   * - APB write to a table in the clock a swap is taken
     - Cannot happen: shadow writes are refused while a swap is pending.
   * - ``CTRL.SWAP`` written in the clock a pending swap is taken
     - The request merges with the one taken, and no swap stays pending.
   * - Status record pushed and popped, FIFO not full
     - Both happen. A read in that clock sees the FIFO before the push.
   * - Status record pushed and popped, FIFO full
     - The pushed record is dropped and counted as lost.
   * - Counter read in the clock it increments
     - The read returns the value before the increment.
   * - Counter cleared in the clock it increments
     - The counter holds the increment.
   * - ``INT_STATUS`` bit cleared in the clock its event occurs
     - The bit stays set.
   * - Gate falls in the clock a late descriptor would pair
     - The sector is ``DESC_LATE`` and the descriptor is retired.
   * - Gate falls in sector clock qd-1 of a waiting sector
     - One ``sec_abort_o``, in sector clock qd. The sector is ``DESC_LATE``.

Sequencer ports
~~~~~~~~~~~~~~~

These ports connect the sequencer with the front end, the output stage and
the register block. Outputs come from flops or from decodes of flops, except
``swap_take_o``, which also depends on ``read_gate_i`` and ``sec_end_i`` in
the same clock.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Description
   * - ``sec_start_o``
     - out
     - One-clock pulse, a sector starts with sample 0 of this clock
   * - ``sec_has_slot_o``, ``sec_slot_o``
     - out
     - Slot of the current sector, valid from ``sec_start_o``
   * - ``sec_status_o``
     - out
     - ``NO_SLOT`` when the sector has no slot, otherwise zero
   * - ``sec_first_o``
     - out
     - The current sector started at a rise of the read gate, low when it
       started at the end of the previous sector, valid from
       ``sec_start_o``
   * - ``sec_ctx_valid_o``
     - out
     - High while the current sector is paired with its descriptor
   * - ``sec_tag_o``, ``sec_ctx_o``
     - out
     - Tag and full context of the current sector, valid with
       ``sec_ctx_valid_o`` (``sec_ctx_o`` also serves sectors without a
       slot)
   * - ``sec_abort_o``
     - out
     - One-clock pulse, the gate fell inside the current sector or its sync
       deadline passed without a descriptor
   * - ``sec_end_i``
     - in
     - One-clock pulse, the current sector's extent has ended
   * - ``retire_valid_o``, ``retire_ready_i``
     - out, in
     - Retire handshake
   * - ``retire_tag_o``, ``retire_status_o``
     - out
     - Tag, and ``DESC_LATE`` or ``ABANDONED``
   * - ``ctx_o``
     - out
     - ``ctx_t`` of all eight slots
   * - ``flush_o``
     - out
     - One-clock datapath clear
   * - ``flush_req_o``, ``flush_ack_i``
     - out, in
     - Datapath reset handshake with the output stage
   * - ``sector_done_i``, ``sector_done_info_i``
     - in
     - Closing beat handshaken, with ``sector_done_t``
   * - ``erase_inc_i``, ``erase_slot_i``, ``erase_cols_i``
     - in
     - Adds 0 to 4 erased columns to a slot
   * - ``slip_i``, ``slip_slot_i``
     - in
     - Adds one loop slip
   * - ``sync_i``, ``sync_found_i``, ``sync_slot_i``
     - in
     - Sync result of a slot's sector
   * - ``bin_i``, ``bin_slot_i``, ``bin_value_i``
     - in
     - One offset-window decision, counted in the histogram and kept as the
       final bin

A counter report must name a live slot, except while a datapath reset is
pending (from the first ``flush_req_o`` clock through the ``flush_o`` clock).
A reset can close the packet of a sector that is still on the media, and the
front end and the estimator go on reporting for that sector's freed slot
until ``flush_o``. Reports to a slot that is not live are ignored, so they
never reach a record.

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
     - Columns of the sector were lost before detection, in the elastic
       buffer or in an engine input buffer.
   * - 5
     - ``FLUSHED``
     - A datapath reset removed the sector before its packet started.
   * - 6
     - ``NO_SLOT``
     - No context slot was free when the sector started.
   * - 7
     - ``ABANDONED``
     - The sector's read was abandoned before the sector started.

Backpressure
~~~~~~~~~~~~

Only ``m_axis_tready_i`` can hold the output, and nothing in front of the
output FIFO waits for it. Two stores inside the detector can make a unit
wait, and each wait ends in a buffer whose overflow is already reported in
the packet's status. The front end is never held.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Store without room
     - Unit that waits
     - What goes on meanwhile
     - Seen at the ports
   * - Output FIFO data area (256 beats)
     - None. The reassembly keeps reading.
     - Data beats that find the area full are dropped, and so is the rest
       of the sector.
     - The packet is cut, ends with a ``TKEEP``-zero beat with ``OVERFLOW``,
       and ``CNT_OVF_COLS`` counts the dropped columns.
   * - Dispatch-order FIFO (48 records)
     - The equalizer starts no segment stream and sends no empty sector.
     - The elastic buffer takes the front end's beats.
     - If the elastic buffer fills, the sector being written is cut with
       ``OVERRUN`` and counted in ``CNT_EB_LOST`` (see `Errors and their
       outcomes`_).
   * - Engine output buffer (16 blocks of 64 columns)
     - The engine starts no block, in its segment or at a new one.
     - The engine input buffer takes the segment's beats, and new segments
       go to the engines with fewer columns waiting.
     - If the input buffer fills, the segment gets ``OVERRUN`` and
       ``CNT_OVERRUN`` counts it.

A record place is claimed when the equalizer commits to a stream or an empty
sector and is freed when the reassembly pops the record. An output area is
promised to each body block when its first step enters the soft-output unit
and is freed when the reassembly has read the block. A packet that meets
one of these waits is therefore either bit-exact or carries ``OVERRUN`` or
``OVERFLOW``, and no block is ever sent with data that was not decoded for
it.

Neither wait holds itself up. The reassembly reads only blocks of the head
record, whose stream has ended, so its engine holds every beat of that
segment or owes it as an erased beat. An engine that waits has at most three of its promised blocks
still in its survivor banks, so at least 13 are decoded, and the oldest of
them is the next block the reassembly needs whenever the head record is on
that engine.
With legal traffic (at most 32 sectors in flight) the closing-beat reserve
never runs out, so a wait lasts at most until the head engine finishes its
segment.

Example: the head record is a 1,088-column first segment on engine 0, and
engine 1 has decoded 13 body blocks of later segments while three more are
in its survivor banks. Engine 1 waits before its next block. When the
reassembly has read engine 0's segment, it reads engine 1's oldest block,
and engine 1 starts its next block a few clocks later.

Registers
---------

Software sees Suevite-RDC through one APB4 slave on ``clk_i``. Behind it sit
the control and status registers, the scalar configuration that is latched
into every sector's context, four global counters, the status FIFO with one
record per finished sector, and the shadow copies of the bank table and the
offset threshold table. The C header ``sw/srdc_regs.h`` carries the same map.

Accesses
~~~~~~~~

Every register answers with no wait state. An access takes effect at the end
of its setup phase (the clock with ``psel_i`` high and ``penable_i`` low), and
``pready_o`` is high in the first clock of the access phase. Read data is the
register value at the end of the setup phase. A write changes the register at
that same clock edge, so a read in the next transfer returns the new value.

A table access needs the table's RAM port, which its datapath reader (the
equalizer for the bank table, the offset estimator for the threshold table)
owns in every clock it asks for it. An APB table access takes the port in its
setup phase if the reader does not ask for it in that clock. Otherwise it
waits in the access phase, with ``pready_o`` low, until a clock in which the
reader does not ask, and completes one clock later. A table access therefore
completes with no wait state when the port is free.

``pprot_i`` is ignored. A write must have ``pstrb_i`` all ones. A transfer is
refused with ``pslverr_o`` high, and then writes nothing and pops nothing, in
these cases:

- the address is not in the map below,
- a write with ``pstrb_i`` other than ``4'b1111``,
- a write to a read-only register (``ID``, ``VERSION``, the ``STAT`` words),
- a write to either table while a swap is pending or the shadow copy is busy.

A refused read returns zero. Reserved bits read as zero and ignore writes.

Register map
~~~~~~~~~~~~

Offsets are byte addresses on ``paddr_i``. Bits 1:0 are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 60

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x53524443 (``SRDC`` in ASCII)
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000, major version in bits 31:16 and minor version in bits
       15:0
   * - 0x0008
     - ``CTRL``
     - RW
     - Datapath reset and table swap request
   * - 0x000C
     - ``STATUS``
     - RO, W1C
     - Swap and flush state, lost pairing, status FIFO level, lost-record
       flag
   * - 0x0010
     - ``INT_STATUS``
     - W1C
     - Interrupt causes
   * - 0x0014
     - ``INT_ENABLE``
     - RW
     - Interrupt enables, reset 0
   * - 0x0040
     - ``CNT_OVF_COLS``
     - RO, write clears
     - Columns dropped by output FIFO overflow
   * - 0x0044
     - ``CNT_OVERRUN``
     - RO, write clears
     - Engine input buffer overruns (segments)
   * - 0x0048
     - ``CNT_STAT_LOST``
     - RO, write clears
     - Status records lost
   * - 0x004C
     - ``CNT_EB_LOST``
     - RO, write clears
     - Sectors cut by a full elastic buffer
   * - 0x0080 to 0x0098
     - ``STAT0`` to ``STAT6``
     - RO
     - Oldest record of the status FIFO. Reading ``STAT6`` pops it.
   * - 0x0100 to 0x0120
     - ``FE_*``
     - RW
     - Front-end configuration
   * - 0x0140
     - ``DET``
     - RW
     - Detector configuration
   * - 0x1000 to 0x17FC
     - ``BANK``
     - RW
     - Shadow copy of the bank table
   * - 0x3000 to 0x3080
     - ``THR``
     - RW
     - Shadow copy of the offset threshold table and hysteresis

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table:: ``CTRL``
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Field
     - Behaviour
   * - 0
     - ``DP_RESET``
     - Writing 1 starts a datapath reset. Reads 1 until the reset has
       finished (``STATUS.FLUSH_BUSY``). Writing 1 while it reads 1 has no
       effect.
   * - 1
     - ``SWAP``
     - Writing 1 requests a table swap at the next sector start. Reads 1
       while the swap is pending. A request written while one is pending
       merges with it, also in the clock the pending swap is taken.

Writing 0 to a ``CTRL`` bit has no effect.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``SWAP_PENDING``
     - A swap has been requested and not yet taken.
   * - 1
     - ``COPY_BUSY``
     - A live context slot still refers to the shadow copy (the copy that
       was active before the last swap).
   * - 2
     - ``FLUSH_BUSY``
     - A datapath reset is in progress.
   * - 3
     - ``PAIR_LOST``
     - Pairing of sectors and descriptors has been given up (see `Sectors in
       flight`_). Low from the first ``flush_req_o`` clock of a datapath
       reset written while it is set.
   * - 12:8
     - ``STAT_LEVEL``
     - Records in the status FIFO, 0 to 16.
   * - 16
     - ``STAT_LOST``
     - Sticky. A status record was lost. Write 1 to clear.

Interrupts
~~~~~~~~~~

``INT_STATUS`` bits are set by events and cleared by writing 1. An event in
the clock of the clearing write leaves its bit set. ``irq_o`` is high while
any bit of ``INT_STATUS`` is set together with its ``INT_ENABLE`` bit. It is
driven from a flop that changes at the same clock edge as those registers.

.. list-table:: ``INT_STATUS`` and ``INT_ENABLE``
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set when
   * - 0
     - ``RECORD``
     - A record is written into the status FIFO.
   * - 1
     - ``LOST``
     - A status record is lost (see ``CNT_STAT_LOST``).
   * - 2
     - ``SWAP_DONE``
     - A pending swap is taken at a sector start.
   * - 3
     - ``SHADOW_FREE``
     - ``COPY_BUSY`` falls, so the shadow copy is writable again.
   * - 4
     - ``FLUSH_DONE``
     - A datapath reset has finished and its ``FLUSHED`` records are in the
       status FIFO.

Global counters
~~~~~~~~~~~~~~~

The four counters are 32 bits wide, start at 0 and saturate at
0xFFFFFFFF. Writing any value clears one. A read returns the value before any
increment of the same clock. An increment in the clock of the clearing write
is kept, so the counter then reads as that increment.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Counts
   * - ``CNT_OVF_COLS``
     - Columns dropped by the output FIFO (``OVERFLOW`` sectors), counted
       when they are dropped, also for a sector that a datapath reset then
       closes or removes.
   * - ``CNT_OVERRUN``
     - Segments that met an engine input buffer overrun.
   * - ``CNT_STAT_LOST``
     - Records dropped because the status FIFO was full.
   * - ``CNT_EB_LOST``
     - Sectors that lost columns because the elastic buffer was full
       (``OVERRUN`` sectors, see `Errors and their outcomes`_).

Status FIFO
~~~~~~~~~~~

Every sector that ends with a packet on the output stream, and every sector
that a datapath reset removes, writes one record, in the order of the
packets. A record is written one clock after its ``sector_done_i`` and is
seen by reads from the clock after that. The FIFO holds 16 records. A record
that arrives while it holds 16 is dropped, ``STATUS.STAT_LOST`` and
``INT_STATUS.LOST`` are set and ``CNT_STAT_LOST`` counts it. This holds even when the same clock pops a
record, because the full test uses the level before the clock.

The oldest record is read as seven words, in any order and as often as
needed. Reading ``STAT6`` pops the record. Reading any word of an empty FIFO
returns zero and pops nothing.

Software should read ``STAT0`` first and go on only if its ``VALID`` bit is
set. Reading ``STAT6`` after finding the FIFO empty would pop a record that
arrived in between, unseen.

.. list-table:: Status record
   :header-rows: 1
   :widths: 12 12 20 56

   * - Word
     - Bits
     - Field
     - Meaning
   * - ``STAT0``
     - 15:0
     - ``TAG``
     - Descriptor tag
   * -
     - 23:16
     - ``STATUS``
     - Sector status bits, as in ``TUSER`` on the closing beat
   * -
     - 24
     - ``SYNC_FOUND``
     - The sync mark was found
   * -
     - 25
     - ``SYNC_VALID``
     - The front end reported a sync result for the sector
   * -
     - 31
     - ``VALID``
     - A record is present
   * - ``STAT1``
     - 15:0
     - ``COLUMNS``
     - Columns sent on the output stream
   * -
     - 31:16
     - ``ERASE_COLS``
     - Erased columns, saturating at 65,535
   * - ``STAT2``
     - 15:0
     - ``SLIPS``
     - Loop slips, saturating at 65,535
   * -
     - 19:16
     - ``FINAL_BIN``
     - Offset bin of the last window decision
   * -
     - 20
     - ``BIN_VALID``
     - At least one window made a decision
   * - ``STAT3`` to ``STAT6``
     - 31:0
     - ``HIST``
     - Offset-bin histogram. Bin ``b`` is byte ``b mod 4`` of word
       ``STAT(3 + b / 4)``, a count of windows saturating at 255.

The counters of a record are those of the sector's context slot. A sector
without a slot (``NO_SLOT``) or without a sector on the media (``DESC_LATE``,
``ABANDONED``) has zero counters. A ``FLUSHED`` record carries the tag, the
status bits known when the sector was paired plus ``FLUSHED``, and zero in
every other field.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

These fields are latched into a sector's context at the end of the clock in
which the sector is paired with its descriptor, the clock before its
``sec_ctx_valid_o`` rises. That is the clock in which the gate's rise or
``sec_end_i`` is seen, or clock a+1 for a late descriptor taken in clock a. A
write whose setup phase is that clock therefore reaches only later sectors,
never one already running. Their meaning and units are defined in `Front end`_ and, for ``llr_shift``, in the detection arithmetic. The reset
values give a dual-reader sector at 2.0 G columns per second with a
256-column preamble, the default sync mark and unity gain.

The reset sync window runs from sample 156 to sample 331. A sector that
starts 81 to 84 samples into its preamble has the last bit of its mark at
sample 241 to 244, and the window still holds it when the sector starts 79
samples early or late. That is the drift of the longest sector (65,807
columns with the 256-column preamble) at a 0.1% frequency offset, should a
missed sector's count not follow the media. A 128-column preamble puts the
mark at sample 88, too early for a window that cannot open before sample 64
to allow for that drift.

.. list-table::
   :header-rows: 1
   :widths: 24 10 24 14

   * - Register
     - Bits
     - Field
     - Reset
   * - ``FE_LOOP`` 0x0100
     - 3:0
     - ``bl_shift``
     - 6
   * -
     - 7:4
     - ``gain_shift``
     - 8
   * -
     - 15:8
     - ``gain_init``
     - 64
   * -
     - 23:16
     - ``asym``
     - 0
   * - ``FE_TA`` 0x0104
     - 7:0
     - ``ta_thresh``
     - 96
   * -
     - 11:8
     - ``ta_shift``
     - 4
   * -
     - 23:16
     - ``guard``
     - 16
   * - ``FE_NCO`` 0x0108
     - 23:0
     - ``nco_step``
     - 0x400000
   * - ``FE_GAINS`` 0x010C
     - 3:0
     - ``acq_kp_shift``
     - 7
   * -
     - 7:4
     - ``acq_ki_shift``
     - 7
   * -
     - 11:8
     - ``trk_kp_shift``
     - 6
   * -
     - 15:12
     - ``trk_ki_shift``
     - 7
   * - ``FE_ACQ`` 0x0110
     - 15:0
     - ``acq_len``
     - 96
   * -
     - 31:16
     - ``preamble_len``
     - 256
   * - ``FE_SYNC`` 0x0114
     - 15:0
     - ``sync_pattern``
     - 0xA3C5
   * -
     - 31:16
     - ``sync_mask``
     - 0xFFFF
   * - ``FE_SYNC_WIN`` 0x0118
     - 15:0
     - ``sync_win_start``
     - 156
   * -
     - 31:16
     - ``sync_win_len``
     - 176
   * - ``FE_SYNC_TOL`` 0x011C
     - 3:0
     - ``sync_tol``
     - 2
   * -
     - 15:8
     - ``r1_phase``
     - 0
   * - ``FE_SLIP`` 0x0120
     - 7:0
     - ``slip_thresh``
     - 50
   * -
     - 15:8
     - ``slip_len``
     - 10
   * - ``DET`` 0x0140
     - 2:0
     - ``llr_shift``
     - 4
   * -
     - 8
     - ``lms_en``
     - 1

Tables and swaps
~~~~~~~~~~~~~~~~

The bank table and the offset threshold table each have two copies, the
active one and the shadow. APB reaches only the shadow. Both tables swap
together, so one copy index (0 or 1) names the pair, and it is carried in
every sector context (``ctx_t.table_copy``). After reset copy 0 is active and
copy 1 is the shadow. The RAM contents are not reset.

Software writes the shadow and then writes ``CTRL.SWAP``. The swap is taken
at the next sector start, including a sector that finds no free slot, and
that sector and every later one use the new active copy. A sector keeps the
copy it started with until its slot is freed. The old active copy becomes the
shadow at once, but it stays busy (``STATUS.COPY_BUSY``) until no live slot
refers to it. Shadow writes are refused while a swap is pending or the shadow
is busy, and shadow reads are always allowed. An APB write therefore never
meets a swap on the same copy.

Example: software fills copy 1 and requests a swap while sectors A and B use
copy 0. Sector C starts, takes the swap and uses copy 1, and copy 0 is now
the shadow but busy. Writes to it get ``pslverr_o`` until the closing beats
of A and B have left, which sets ``INT_STATUS.SHADOW_FREE``.

.. list-table:: Bank table
   :header-rows: 1
   :widths: 28 72

   * - Address
     - Word
   * - 0x1000 + entry * 0x80 + word * 4
     - Word ``word`` (0 to 31) of bank entry ``entry`` (0 to 15)

Words 0 to 23 hold the 48 equalizer coefficients, two per word, with
coefficient ``2w`` in bits 9:0 and ``2w + 1`` in bits 25:16 of word ``w``.
Coefficient ``i = (t * 2 + l) * 12 + k`` belongs to output track ``t``, lane
``l`` and tap ``k``. Word 24 holds track 0's ``h0`` (6:0), ``h1`` (14:8) and
``h2`` (22:16). Word 25 holds track 0's ``g1`` (6:0), ``g2`` (14:8), ``p1``
(21:16) and ``p2`` (29:24). Words 26 and 27 hold the same for track 1. Words
28 to 31 are unused.

.. list-table:: Offset threshold table
   :header-rows: 1
   :widths: 28 72

   * - Address
     - Word
   * - 0x3000 + bin * 8
     - Lower threshold of bin ``bin`` (0 to 15), 32 bits
   * - 0x3000 + bin * 8 + 4
     - Upper threshold of bin ``bin``, 32 bits
   * - 0x3080
     - Hysteresis, bits 15:0 used
   * - 0x3084 to 0x3098
     - Decision filters and weights of the offset estimator, see `Table
       words`_
   * - 0x309C to 0x30D8
     - Hysteresis and lower thresholds of the SRTR estimator, see `Table
       words`_

Addresses 0x30DC to 0x30FC are not mapped. Every bit of a mapped table word
is stored and reads back as written.

Table read ports
~~~~~~~~~~~~~~~~

The equalizer reads the bank table and the offset estimator the threshold
table through one port each. A request is granted in the clock it is made,
and the word is on the data output in the next clock. The reader names the
copy, so a sector that started before a swap keeps reading its own copy.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``bank_req_i``
     - in
     - 1
     - Read request
   * - ``bank_copy_i``
     - in
     - 1
     - Table copy, from the sector context
   * - ``bank_addr_i``
     - in
     - 9
     - ``entry * 32 + word``
   * - ``bank_gnt_o``
     - out
     - 1
     - Equal to ``bank_req_i``
   * - ``bank_rdata_o``
     - out
     - 32
     - Word, valid the clock after the grant
   * - ``thr_req_i``, ``thr_copy_i``
     - in
     - 1, 1
     - As for the bank table
   * - ``thr_addr_i``
     - in
     - 6
     - ``bin * 2`` for the lower and ``bin * 2 + 1`` for the upper
       threshold, 32 for the hysteresis, 33 to 38 for the estimator words
   * - ``thr_gnt_o``, ``thr_rdata_o``
     - out
     - 1, 32
     - As for the bank table

Reset
~~~~~

While ``rst_ni`` is low, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low and
every register takes its reset value. The table RAMs keep their contents but
copy 0 becomes active again, so software must rewrite the tables after a
hardware reset. A transfer whose setup phase is the first clock after
``rst_ni`` rises completes normally with no wait state. A datapath reset
(``CTRL.DP_RESET``) leaves every register, counter, table and the status FIFO
as they are.

Front end
---------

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
~~~~~~~~~~~~~~~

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
~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
clock gives no update to ``B`` or ``G`` of either reader. The equalizer's
LMS and the offset estimator use the column erasure flags.

After a thermal asperity of up to 256 full-scale samples the loops must
relock within 512 columns. Relock is judged at the output from the hard
decisions against the written bits. The asperity leaves a run of erased
columns, in which erased columns with at most 15 clean columns between them
count as one run, and we call its last column ``e``. From column ``e + 1``
the data columns are cut into blocks of 64, and the errors of a block are
counted on the detected tracks over its columns that are not erased.

The reference is a decode of the same samples without the asperity, with
the clean error level of the bit-exact chain (the model of this
specification, which the RTL matches) on the same plant, SNR, frequency
offset and registers. From the 64-column blocks of clean sectors we take
the mean ``m`` and the variance ``v`` of the errors per block, and the block
bound ``Q = floor(m + 6 * sqrt(v))``, which a clean block rarely exceeds even
though dozens of blocks are checked after every asperity. Sectors that lose
lock (a 1,024-column stretch with more than a quarter of its bits wrong) are
left out of ``m`` and ``v``. The relock column ``r`` is the first block start
from ``e + 1`` on from which both of these hold up to the sector end:

- every complete block has at most ``Q`` errors, or has ``Q`` or more in the
  decode without the asperity;
- the ``n`` complete blocks together have at most
  ``n * m' + 3.09 * sqrt(n * v)`` errors (the run bound), where ``m'`` is the
  larger of ``m`` and the mean of the same ``n`` blocks in the decode
  without the asperity.

The loops have relocked when ``r <= e + 513``. The run bound is a 99.9%
one-sided normal bound that uses the measured variance, so the bursts of
error events are allowed for. It is the check that a small leftover phase
error fails, because such an error raises every block a little. Over the 60
or more blocks that follow an asperity in a 6,144-column sector it allows
about 20 to 30% above the clean level, while a bound on single blocks alone
would let a block rate of ``Q / m`` pass. A sector whose phase wanders on
its own, or that has lost lock, sits above ``m`` without the asperity as
well, and ``m'`` keeps those errors from being counted against the relock.
We take the level of the bit-exact chain rather than of the float model,
because the fixed-point loss puts every fixed-point sector above the float
level, with or without an asperity. For example, a dual-reader run that
ends at column 1,812 is followed by blocks from column 1,813, and the loops
have relocked if the blocks from column 2,325 on meet both bounds.

``python3 dv/model/relock_study.py --levels`` measures ``m``, ``v`` and
``Q`` on 12 reads of two 6,144-column sectors per point and writes them to
``dv/tb/srdc_tb_relock_levels.svh``. It covers every mode at 28 to 32 dB and
frequency offsets of 0 and +-0.1% with the registers at their reset values,
and the points of the directed tests with the ingress loops held (every
mode at 18 dB and +0.1%, dual-reader at 30 dB without offset). For
example, a dual-reader read at 30 dB without offset has ``m`` = 0.646,
``v`` = 0.961 and ``Q`` = 6.

NCO
~~~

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
~~~~~~~~~~~~

Each instant gives one recovered sample per reader from the ingress outputs
``z`` of that reader, by a cubic Farrow structure on four samples. For
reader 0 the instant is ``(n, mu)``. For reader 1 it is moved by ``r1_phase``
(LSB = 1/256 sample, unsigned):

.. code-block:: text

   t1  = mu + r1_phase
   n1  = n + floor(t1 / 256)
   mu1 = t1 mod 256

With ``a = z[m-1]``, ``b = z[m]``, ``c = z[m+1]``, ``e = z[m+2]`` for the
instant ``(m, f)``:

.. code-block:: text

   C1 = -43a -   8b + 61c - 19e
   C2 =  66a - 115b + 62c -  5e
   C3 = -23a +  59b - 60c + 24e
   s1 = floor(C3 * f / 256)
   a2 = s1 + C2
   s2 = floor(a2 * f / 256)
   a1 = s2 + C1
   s3 = floor(a1 * f / 256)
   y  = sat(floor((64 * b + s3 + 32) / 64), 8)

so that ``y`` is ``b + C1 u + C2 u^2 + C3 u^3`` with ``u = f / 256`` and the
rows in units of 1/64. The rows are a least-squares fit over the band that
the AFE filter passes (see "Plant"): noiseless readback of random
dual-reader media sampled at 1.2 samples per column, at random fractions,
with ``y = b`` held at ``f = 0``. They are printed by ``python3
dv/model/interp_study.py --design``. Behind that filter the fit leaves an
interpolation error power of about 7.9 LSB² at the plant's ADC gain, where
the Catmull-Rom rows leave 13.2 LSB².

The erasure flag of a recovered sample is the OR of the erasure flags of its
four input samples ``z[m-1]`` to ``z[m+2]``. We call the reader 0 sample and
flag ``y0[k]``, ``f0[k]`` and the reader 1 sample and flag ``y1[k]``,
``f1[k]``.

Timing loop
~~~~~~~~~~~

The Mueller-Muller detector runs on the reader 0 samples in conventional and
SRTR mode, in SRTR mode on every recovered sample (even and odd):

.. code-block:: text

   d[k] = +1 if y0[k] >= 0 else -1
   e[k] = y0[k] * d[k-1] - y0[k-1] * d[k]      (e[0] = 0)
   E(q) = sum of e[k] over the recovered samples of clock q

In conventional mode, once acquisition is over (error clocks ``m`` with
``m - qv >= acq_len``), a term counts only when both of its samples are
strong, ``|y0[k]| >= 16`` and ``|y0[k-1]| >= 16``, and is zero otherwise.
The decisions on weaker samples are often wrong. On the plant with the AFE
filter, dropping their terms raises the detector slope per unit of noise to
about 1.3 times what all terms give. A level of 24 would drop so many
strong terms that the slope halves and the ratio falls below that of all
terms.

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
   hold = t < acq_len if the run is wide, t < floor(acq_len / 2) otherwise
   g    = 0 if t < 8 * acq_len, 1 if t < 32 * acq_len, 2 otherwise
   w    = 1 if the run is wide and t < 4 * acq_len, 0 otherwise
   c    = 1 in conventional mode, 0 otherwise
   kp   = max(0, acq_kp_shift - c) if acq else max(0, min(15, trk_kp_shift + g) - w)
   ki   = acq_ki_shift if acq else max(0, min(15, trk_ki_shift + 2 * g) - 2 * w)
   P    = floor(E' * 2^14 / 2^kp)
   T(q) = clamp(nco_step + floor(F / 256), 2^22, 2^24 - 1)   if coasting
          clamp(nco_step + floor(I / 256) + P, 2^22, 2^24 - 1) otherwise
   I    = I if hold else clamp(I + floor(E' * 2^16 / 2^ki), -2^29, 2^29 - 1)
   F    = I                                 if acq or t = 0
          F                                 if coasting
          F + floor((I + 256 * P - F) / 2^8) otherwise

``I`` is the integrator (LSB = ``2^-30`` samples). ``F`` is the loop's
average frequency in the same unit, and the loop is coasting when
``t >= 1``, ``acq`` is false and clock ``q - 12`` is frozen. ``T(q)`` and
the update of ``F`` use ``I`` and ``F`` before the updates of clock ``q``.
In the first 12 clocks of the run (``q - qv < 12``), before the first error
arrives, ``T(q) = clamp(nco_step, 2^22, 2^24 - 1)`` and neither ``I`` nor
``F`` changes. Acquisition lasts ``acq_len`` clocks
of errors from the run start, and then the tracking gains take over. They
narrow in two gears, at 8 and 32 times ``acq_len``, each of which halves the
proportional gain and quarters the integral gain, so the damping stays the
same while the jitter drops. A wide run starts tracking one gear wider
(``w``) and drops to the programmed shifts at 4 times ``acq_len``. A run is
wide when it starts a read, that is when its sector started at a rise of the
read gate (``sec_first_i`` high) or it is the first run after reset or
``flush_i`` (see "Frequency carried between sectors"). The later runs of a
read are never wide, also when they start from the zero integrator of a
short first run. During the first half of acquisition the integrator holds,
so the loop pulls in the phase before it learns the frequency. Without that
hold, the initial phase error of up to two bits is integrated into a
frequency error that the tracking gains remove only slowly. A wide run holds
through all of acquisition, because a run that starts near half a bit, where
the detector has no slope, can take the whole preamble to pull in. In a lock
study sector that started 0.54 bits off, the integrator learned 0.07% of the
wrong sign in the second half of acquisition, and the loop never pulled in
again. The lower clamp of ``T`` bounds the phase correction in every clock,
so no clock needs a fifth instant, also in SRTR mode at 1.15 G columns per
second, where the headroom is only 0.17 of a sample per clock.

A frozen clock gives the loop no error, and the NCO then runs on at a
frequency that it cannot check. The integrator alone is a poor choice
there. While the loop pulls in a phase error, the proportional term carries
part of the frequency and the integrator is off by the same amount. In a
read's first sector, where the integrator still learns the offset from zero,
it can be 0.07% off where an asperity falls. A 256-sample asperity freezes
about 80 clocks, so the instants would drift by a quarter of a sample, and
the loop can then slip. ``F`` averages the integrator
plus the proportional term over about 256 clocks, which is the frequency at
which the instants actually moved. It follows ``I`` through acquisition,
because the pull-in of the preamble would bias it.

The detector gain on the 2T preamble is about ten times its gain on random
data, so the acquisition shifts are chosen for the preamble and the
tracking shifts for data. The reset values are ``kp`` 7 and ``ki`` 7 in
acquisition, ``kp`` 6 and ``ki`` 7 in tracking and 96 clocks of acquisition.
In conventional mode the detector sees one reader and has about half the
slope of the dual-reader detector, so it acquires with the proportional
shift one smaller (``c``). With the programmed shift a conventional sector
that started near half a bit could still be pulling in at the sync mark
and then slipped a bit while its integrator learned the offset, and the
same shift in dual-reader mode doubled the phase jitter left at the end of
acquisition.

Frequency carried between sectors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The writer-to-ADC frequency offset is the same for every sector of a read,
so a run starts from the integrator that the previous run left when its
sector started at the end of the previous sector (``sec_first_i`` low). A
run whose sector started at a rise of the read gate (``sec_first_i`` high)
starts with ``I`` = 0 at ``qv``, because the new read can be on another
track with another offset, and so does the first run after reset or
``flush_i``. This holds also after a gate fall in the clock of the previous
sector's ``sec_end_o``, which ends that sector normally. A sector after an
abort or after a sector whose descriptor had ``last`` set always starts at a
rise of the gate. A run with ``sec_first_i`` low starts from the previous
run's ``I`` as it was after the update with the error of its clock

.. code-block:: text

   m = min(qe + 20, qn - 19)

where ``qe`` is the previous sector's extent end and ``qn`` the sector clock,
counted in the previous sector, in which the new run starts (its ``qv``). A
run goes on past ``qe`` until ``sec_end_o``, so clocks ``qe + 1`` to
``qe + 20`` get instants, errors and loop updates exactly as above, but no
columns, sync search or slips. For example, a back-to-back sector whose
context is valid when it starts has ``qn = qe + 21`` and takes ``I`` after
the error of clock ``qe + 2``. The later errors of the previous run are
still in the pipeline at that point and do not reach the new run.

The previous run passes its own ``I`` on only if clock ``m`` lies in its
first narrow gear or later, ``m - qv' >= 8 * acq_len'``, where ``qv'`` and
``acq_len'`` are that run's own. Otherwise the new run starts from the
integrator that the previous run started from (0 if that run started from
0). For example, with ``acq_len`` 96 the taken clock must be at least 768
clocks into the previous run. A short sector ends while the wide tracking
gains still act, and its integrator then carries more noise than frequency.
With back-to-back dual-reader sectors of 1,100 columns at the minimum
preamble, handing that integrator on raised the bit errors of one sector
from 32 to 48 in 2,200 bits. With the rule a short sector neither improves
nor spoils the carried estimate.

We carry the frequency because the preamble is too short to learn it. A
sector that starts 82 samples into a 256-column preamble has about 56 clocks
of preamble, and with the 12-clock loop delay the phase pull-in uses most of
them, so the integrator learns the offset on data. In conventional mode the
detector on data is weak: with the strong-sample rule its slope is about 46
per sample of phase error and clock, against a noise of 34 per clock. A
sector that takes the learned frequency over starts with the drift already
cancelled. The first sector of a read learns the offset from zero, and that
is what the wide gear and the longer hold are for. With the programmed
tracking shifts a 0.1% offset drifts the phase by 0.004 samples per clock,
and in some sectors it runs past half a sample before the integrator has
learned the offset, after which the loop slips for good. The wide gear
doubles the natural frequency of the loop at the same damping for the first
4 times ``acq_len`` clocks, which roughly halves that peak, and then steps
back to the programmed shifts one gear at a time. Stepping from the wide
gear straight into the first narrow gear left the integrator's noise for the
narrow loop to pull in, and one sector in 16 slipped there.

Sync-mark search
~~~~~~~~~~~~~~~~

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
closes or the extent ends, whichever comes first. A sector aborted before
any of these sends no ``sync_o``, so its record has ``SYNC_VALID`` clear.
``sync_win_start`` must be at least 64.

Columns and beats
~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~

The sector's extent ends at a clock ``qe``:

- With the mark found, ``qe`` is the clock of the last sample of column
  ``length - 1``, which is ``ks + length`` in conventional and dual-reader
  mode and ``ks + 2 * length + 1`` in SRTR mode.
- With the mark missed, the sector occupies its nominal extent of
  ``K = (preamble_len + 16 + length) * spc`` recovered samples, counted on
  the sector's own NCO. Every clock ``q`` of the run adds its instants to a
  count, each instant twice while ``q < 2 * qv + 21`` and once from then on.
  With ``qc`` the first clock whose instants bring the count to ``K`` or
  more,

  .. code-block:: text

     qe = max(qc, ceil(Wend / 4) - 1),   Wend = sync_win_start + sync_win_len

``sec_end_o`` is high in the clock that is 20 clocks after sector clock
``qe``, so the next sector can start 21 clocks after it. Those 81 to 84 ADC
samples fall at the start of the next sector's preamble on the media, so the
preamble and the sync window must allow for them. Recovered samples after
the last sample of column ``length - 1`` belong to no sector.

The NCO follows the media, so a missed sector ends where its data ends at
the frequency the loop has learned, and that frequency carries into the next
sector's sync window. The doubled clocks stand in for the part of the sector
that passed before its run started: the 21 clocks between the previous
sector's extent end and this sector's start, and the ``qv`` clocks of a late
run. A sector after a missed mark therefore starts as far into its preamble
as the missed sector started into its own, to within a few samples, which
is where it would have started after a found mark. Only a late run whose
count reaches ``K`` while it still counts twice, a sector shorter than about
``2 * qv + 21`` clocks, ends later than it would have on time. The count goes on
after the window has closed, and the window's end bounds ``qe`` only for a
sector shorter than its window. A missed sector that is aborted at or before
``qe`` ends at the abort (see `Abort`_), and the count has no effect.

Example: a dual-reader sector with ``nco_step = 0x4CCCCD`` (1.2 samples), a
256-column preamble and 32,768 data columns starts with its context valid
(``qv = 0``), so ``K`` is 33,040. Its first 21 clocks hold 70 instants, which
count 140, and each later clock adds about 3.33, so with no offset the count
reaches ``K`` in about clock 9,890, 84 samples before sample
``K * 1.2``. At a frequency offset of +0.1% (the ADC 0.1% fast against the
media) the loop's steps are 0.1% longer, and ``qe`` comes about 10 clocks
(40 samples) later, as does the end of the sector's data.

Note that ``qe`` of a missed sector follows from the count and the window
alone, not from the clock in which the window was seen to close. Should the
count still be off, for example after a loop slip, the next sector's mark
moves in its window by as much. The reset values of the window allow for the
drift of the longest sector at a 0.1% offset (`Configuration registers`_).

Status bits from the sequencer (``sec_status_i``, for example ``NO_SLOT``) go
into the sector's closing beat. The front end adds ``SYNC_MISS`` when the
window closed without a mark and ``TRUNCATED`` when the sector was aborted.

A sector without a slot runs exactly like one with a slot, so that its extent
is right, but it sends only its empty beat when it ends, with no counter
pulses.

Abort
~~~~~

``sec_abort_i`` in sector clock ``qa`` means that no sample of clock ``qa`` or
later belongs to the sector. The NCO makes no instant in those clocks.
Instants of clock ``qa - 1`` still interpolate from the ingress samples of
clock ``qa``. The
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

A sector whose context was valid before ``qa`` but whose run had not started,
because it still waited out the 16 clocks after an earlier abort, counts as
before column 0. It gets its empty beat with ``TRUNCATED`` and sends no
``sync_o``.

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
~~~~~~~~~~~~~~~~~~~

A descriptor without a sector on the media comes in on ``retire_valid_i``
with ``retire_tag_i`` and ``retire_status_i``. It is taken in a clock in
which ``retire_ready_o`` is high, and it leaves as one empty beat with
``has_slot`` clear, in order with the sectors. ``retire_ready_o`` is high
while the current sector's context is not valid and no empty beat of a
retire or of a sector aborted before its run is still waiting to leave. A
started sector that still waits for its context does not run yet, so a
retire is taken then too. A retire waits until every sector that had run
before it has sent its closing beat, and it leaves in the next clock in which
no beat of those sectors is sent, before any beat of a later sector.
A retire taken in the clock in which a sector's context becomes valid leaves
before that sector's beats.

Loop slips
~~~~~~~~~~

A loop slip is counted when the loop phase moves by more than a set amount
against the slow trend of its own integrator. We follow the excess ``X`` of
the NCO steps over that trend, so ``X`` is the per-clock sum of the phase
that the loop has added on its own. A true slip moves the phase by a whole
recovered sample (``nco_step^2 / 2^24`` in these units) and leaves the
frequency where it was, while a change of the offset moves the trend with
it.

The state is updated once per error clock ``m`` of the run, in the same
clock as the integrator. With ``Pm = floor(E' * 2^14 / 2^kp)`` the
proportional term and ``Im`` the integrator before the update of that clock
(both as in the timing loop), the registers are set at ``m = qv`` to
``X = 0``, ``D = 0``, ``F = 0``, ``A = 1`` and the trend ``Y`` to the
integrator the run starts with. Every error clock then computes, all from
the values before the update:

.. code-block:: text

   acq   = m - qv < acq_len
   on    = carried and slip_len != 0 and not acq
   big   = |X| > slip_thresh * 2^13
   small = |X| <= floor(slip_thresh * 2^13 / 2)
   slip  = on and A and big
   A     = 0 if slip, 1 if small, A otherwise
   X     = 0 if acq, else X + F - floor(X / 2^min(slip_len, 15))
   F     = Pm + floor(D / 256)
   Y     = Y + floor(D / 2^10)
   D     = Im - Y

``carried`` is set for a run that takes a learned integrator over (see
"Frequency carried between sectors") and has the same ``nco_step`` as the
previous run. The integrator is learned when the previous run passes its own
``I`` on. When the previous run was too short and passes its start value on,
the new run inherits that run's ``carried``. A short first sector of a read
therefore passes 0 on, and the runs after it do not count slips until a run
that started from 0 has reached its first narrow gear. The ``small`` test re-arms the counter, so an
excursion counts once even though ``X`` only decays back over about
``2^slip_len`` clocks. A slip counts when its error clock ``m`` is at most
``qe`` (or ``qa - 1``), and for a sector with a slot every counted slip
pulses ``slip_o`` with ``slip_slot_o``. ``slip_len`` = 0 turns counting
off. ``X`` needs 45 bits with the clamp of the leak shift at 15.

A run that starts fresh does not count slips. At a 0.1% offset its
integrator learns the frequency on data, and while it does the loop phase
runs ahead of the trend by more than a recovered sample in every mode, which
looks like a slip from inside the loop. The integrator is carried in NCO
units, so after a change of ``nco_step`` it is off by the offset times that
change, and learning the rest moves the phase by about a fifth of a sample.
Such a run does not count slips either.

Note that the loop cannot tell a phase jump of the media by 0.55 of a bit
that it follows backwards from a jump by -0.45 that it follows forwards.
Both move the phase by 0.45 of a bit and both are counted, and only the
first leaves the recovered samples one bit off. The reset threshold of 50 is
0.27 of a recovered sample in conventional and dual-reader mode at 2.0 G
columns per second and 0.36 in SRTR mode at 1.15 G columns per second.

Registers
~~~~~~~~~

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
     - Acquisition length in clocks from the run start. It must cover the
       rest of the preamble, because the tracking gains do not hold lock on
       the 2T pattern.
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
     - Loop-slip threshold (LSB = 2^13 of the NCO step) and leak shift

Ports
~~~~~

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
   * - ``sec_first_i``
     - in
     - 1
     - Level, the sector started at a rise of the read gate, valid from
       ``sec_start_i``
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
end of the sync mark) and zero for ``m >= L``. With LMS the coefficients are
the working copy of the beat (`LMS`_). The erasure flag of column
``n`` is that of its lane samples. The bank used for every column of a
segment stream is the segment's bank, so overlap columns are equalized once
with each neighbour's bank. The bank of segment 0 is ``bank_init``. With
``bank_auto`` 0 every segment uses ``bank_init``. With ``bank_auto`` 1 the
bank of segment ``s + 1`` is the offset bin in force after the window that
ends on the last body column of segment ``s``.

LMS
~~~

With ``lms_en`` set in the descriptor, sign-sign LMS adapts a working copy of
the equalizer coefficients toward the segment's target. The bank and target of
a segment stay fixed for the whole stream, and only the coefficients move,
once per beat. LMS runs only when ``DET.LMS_EN`` is set as well, and with either
clear every column uses the table entry.

Each coefficient has a 16-bit accumulator ``w[t][l][k]``, and the equalizer
uses its top 10 bits, ``c[t][l][k] = floor(w[t][l][k] / 64)``. Loading the
working copy from the table sets ``w = 64 * c + 32``, which gives the table
entry exactly and puts it in the middle of its step, so the first updates do
not all round one way.

The beats of a sector's segment streams are numbered ``r = 0, 1, 2, ...`` in
the order in which the streams are sent: segment 0's body and tail, then
segment 1's warm-up, body and tail, and so on. A beat holds four consecutive
steps of one stream, and only the last beat of a stream can hold fewer.
Segment ``s`` loads the working copy from its table entry when ``s`` is 0 or
its bank differs from that of segment ``s - 1``, and drops every pending
update. Otherwise the working copy and its pending updates carry over from
segment ``s - 1``, so the overlap columns read the second time use the copy
adapted on the previous body.

A decision-feedback slicer on the equalizer output gives the error. It starts
every stream from the segment header's ``init_state`` (the sync-mark state for
``s = 0`` and zero otherwise), laid out as the trellis state, and takes the
columns of the stream in order. For column ``n`` and track ``t``, with the
segment's taps of track ``t``, ``u = 1 - t`` and levels ``A = 2a - 1`` of the
two previous decisions of the stream:

.. code-block:: text

   isi_t  = h1*At[n-1] + h2*At[n-2] + g1*Au[n-1] + g2*Au[n-2]
   z_t    = y_t[n] - isi_t
   at[n]  = 1 if z_t >= 0, else 0
   e_t[n] = z_t - h0*At[n]

In conventional mode the track 1 decisions are 0 and track 1 has no error.
Beat ``r`` with columns ``m`` to ``m + 3`` gives an update when LMS runs for
the sector (``lms_en`` and ``DET.LMS_EN`` both set), its columns are body columns of the segment, and none of the columns
``m - 8`` to ``m + 11`` is erased (columns at or past ``L`` count as not
erased). The update is

.. code-block:: text

   d[t][l][k] = sum over the beat's columns n < L of sgn(e_t[n]) * sgn(x_l[n + 6 - k])
   w[t][l][k] = sat(w[t][l][k] - d[t][l][k], 16)

where ``sgn`` is -1, 0 or +1 and ``d`` is zero for track 1 in conventional
mode. The update of beat ``r`` is applied just before beat ``r + 16``, so
beat ``r`` is equalized with every update of beats ``r - 16`` and earlier.
Updates still pending at a load from the table or at the end of the sector
are dropped. A coefficient moves by at most 4/64 of its LSB per beat, so a
steady error moves it by one LSB in 16 beats.

For example, beat 0 of a sector (columns 0 to 3) first acts on beat 16
(columns 64 to 67). A full segment 0 has beats 0 to 271, and its last update,
from beat 255, applies at beat 271, the last tail beat. Segment 1 on the same
bank then starts at beat 272 (column 960) with every update of segment 0
applied. In a sector of 1,030 columns, segment 0's stream has 1,030 steps
and ends with beat 257 of two steps, and segment 1's stream starts at beat
258. An asperity that erases columns 2,000 to 2,100 stops the updates of
beats whose columns run from 1,992 to 2,111, so a 101-column erasure costs
30 beats of adaptation.

The step was chosen with ``make lms-study`` on the plant of the offset
tracking target in dual-reader mode at 18 dB, with the head at 1.057 nm,
halfway between bins 6 and 7, and 16 sectors of 4,096 columns per point
(131,072 bits). The floating-point model ran the same rules on 8 sectors per
point (65,536 bits, option ``--model float --sectors 8``). A smaller step (7
or 8 fraction bits) did as well near the right bin and less well far from it,
and a larger one (3 or 4 fraction bits, 4 sectors per point) raised the error
rate everywhere. Near the right bin the differences
are inside the statistical spread, which is about 4% at 900 errors.

.. list-table:: Bit-error rate with and without LMS
   :header-rows: 1

   * - Bank
     - Offset from the head
     - Bit-exact, without
     - Bit-exact, with
     - Float, without
     - Float, with
   * - 7
     - half a bin
     - 7.29e-3
     - 7.17e-3
     - 7.06e-3
     - 7.23e-3
   * - 8
     - one and a half bins
     - 7.32e-3
     - 7.19e-3
     - 7.45e-3
     - 7.28e-3
   * - 13
     - six and a half bins
     - 1.01e-2
     - 9.10e-3
     - 1.01e-2
     - 9.05e-3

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

Head-offset estimator
---------------------

The estimator picks the bank (target and equalizer pair) of every segment
after the first from the head offset it sees in the lane samples. It works
ahead of the equalizer, on each data column once, and decides once per
256-column window. Every window gives two sums, ``N`` that rises with the
offset and ``F`` that falls, and the estimator compares their ratio with a
threshold table without dividing.

In SRTR mode the reader sits between the two staggered tracks, and its even
and odd samples fall on the island positions of track 0 and track 1. As the
head moves towards track 1, the odd samples gain energy and the even samples
lose it, so ``N`` and ``F`` are the odd and even sample energies. In
dual-reader mode both readers move together, so the energies of the two
lanes stay nearly equal at every offset and their ratio carries no usable
information. What does change is how much of the other detected track each
reader picks up. As the head moves towards track 1, reader 0 sees more of
track 1 and reader 1 sees less of track 0. We measure those two cross-track
amplitudes by correlating each lane with slicer decisions of the other
track, after removing everything else we can decide.

Integers are two's complement and every quantity below is exact. Columns
are numbered as in `Media format and modes`_, from 0 at the first data
column of a sector of ``L`` columns.

Windows
~~~~~~~

Window ``w`` holds the columns ``256w`` to ``256w + 255``, so windows are
aligned to the first data column and window ``4s + 3`` ends on the last body
column of segment ``s``. A window that the sector's end cuts short makes no
decision. A sector truncated by the read gate ends at its last complete
column, as in `Segment streams`_. A sector cut by a full elastic buffer
decides no window from the cut on (see `Errors and their outcomes`_).

Column arithmetic
~~~~~~~~~~~~~~~~~

``x0[n]`` and ``x1[n]`` are the lane samples of column ``n`` (r0 and r1 in
dual-reader mode, the even and odd samples in SRTR mode) for ``0 <= n < L``
and zero outside that range. In SRTR mode the products of a column are its
rounded sample energies, capped at 1023:

.. code-block:: text

   p_0[n] = min(1023, (x1[n]^2 + 8) >> 4)      (odd samples, N)
   p_1[n] = min(1023, (x0[n]^2 + 8) >> 4)      (even samples, F)

In both modes, column ``n`` is excluded when any column from ``n - 2`` to
``n + 2`` is erased, counting only columns 0 to ``L - 1``. An excluded column's products
``p_0[n]`` and ``p_1[n]`` are taken as zero, because they rest on samples the
front end has flagged. At 18 dB a clipped sample is erased in most windows,
so a window cannot simply be dropped for one erased column. Both sums lose
the same columns, and their ratio stays unbiased.

The rest of this section is dual-reader mode. Each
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
~~~~~~~~~~~~~~~~~~~~~~

Window ``w`` gives ``N_w``, the sum of ``p_0[n]`` over its 256 columns, and
``F_w``, the same sum of ``p_1[n]``, and ``E_w``, the number of its excluded
columns. A window is erased when ``E_w > 128``. The estimator decides on the sums over
the last seven windows:

.. code-block:: text

   BN_w = N_(w-6) + ... + N_w
   BF_w = F_(w-6) + ... + F_w

Windows before the sector's first window and erased windows count as
zero. With 8-bit samples and 8-bit signed
weights, ``|p| <= 896`` in dual-reader mode and ``p <= 1023`` in SRTR mode,
so ``N_w`` and ``F_w`` fit in 19 bits and ``BN`` and ``BF`` in 22 bits. No
sum is ever saturated.

Seven windows are 1,792 columns. An offset step can fall anywhere in a
window. The window that ends last by column ``s + 2047`` of a step starting
at column ``s`` ends 1,792 to 2,047 columns after ``s``, and its seven
windows all lie after the step. With eight, a step 200 columns into a window
would leave 200 of the 2,048 summed columns from before the step, which for
a 2.5 nm step moves the ratio by about 1.3 bins.

Bin decision
~~~~~~~~~~~~

The bin in force ``c`` starts each sector at the descriptor's ``bank_init``.
Window ``w`` makes a decision when all of these hold:

- the sector is in dual-reader or SRTR mode,
- the window is complete,
- the window is not erased,
- ``BN_w > 0`` and ``BF_w > 0``.

The estimator compares ``R = BN_w * 4096`` against thresholds times
``BF_w``, which is the ratio ``BN / BF`` against thresholds in Q4.12 without
a divide. A dual-reader sector uses ``LOWER_b``, ``UPPER_b`` and ``HYST``,
and an SRTR sector uses its own ``LOWER_S_b`` and ``HYST_S``, with
``UPPER_S_b = LOWER_S_(b+1)``. Below, the dual-reader names stand for both.
It keeps ``c`` when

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

As an example, take the designed table below (``HYST`` = 132),
``BF_w`` = 150,000 and ``c`` = 4. With ``BN_w`` = 187,500 the ratio is 1.25
(5120 in Q4.12). That is below ``LOWER_4 - HYST`` = 5221, so the bin
moves, and since only ``LOWER_1`` and ``LOWER_2`` lie at or below 5120 the
new bin is 2. With ``BN_w`` = 195,000 the ratio is 5324.8, which clears
5221, so bin 4 stays in force although the count alone would give 3.

Bank of the next segment
~~~~~~~~~~~~~~~~~~~~~~~~

With ``bank_auto`` set, the bank of segment ``s + 1`` is the bin in force
after the decision of window ``4s + 3``, the window that ends on segment
``s``'s last body column. If that window makes no decision, the bin in
force is the one left by the latest window that did. With ``bank_auto``
clear the estimator still runs and reports, but every segment uses
``bank_init``.

The decision of window ``w`` can be made once column ``256w + 257`` has
arrived. It is reported in the 31st clock after the beat that carries that
column, and its bank entry is offered to the equalizer one clock later. A
window that ends with the sector is reported in the 32nd clock after the
sector's ``eos`` beat, or in the 31st after an ``eos`` beat of ``ncol`` 0,
which itself completes the last products. The estimator's unit testbench
checks these times on every report and bank entry. Every window streams seventeen threshold
words through one pipelined multiplier, ``LOWER_c`` and ``UPPER_c`` for the
keep test and then ``LOWER_1`` to ``LOWER_15`` for the count, so the time
does not depend on the outcome. The threshold-table reads of a window wait
while the estimator loads a new sector's words (seven reads at the sector's
first history beat). That never delays a window whose bank is needed,
because a window that ends a segment with another segment after it lies
inside its sector.

With ``bank_auto`` set, the equalizer takes segment ``s + 1`` only once the
estimator has given its bank. The entries wait in a four-entry FIFO in the
order of sectors and segments, and an entry still there for a sector that
the equalizer has closed is dropped. Nothing is lost waiting for the tail of
segment ``s``, which needs columns up to ``1024s + 1095`` in the buffer, 70
columns after the deciding column. When the new bank differs from the one
in use, its coefficient set is loaded while segment ``s`` still streams, as
soon as the bank is known. At 2.0 G columns/s the decision and the load of
28 words together take about 60 clocks from the deciding column, and a
caught-up equalizer reads the tail about 21 clocks after it, so the first
bank change leaves the equalizer about 40 clocks behind. Once it lags that
much, the next bank is loaded before it needs it, so even a change at every
segment boundary settles at about 40 of the roughly 100 clocks that the
elastic buffer covers. Each 1,024-column segment gives back about 17 clocks,
because the equalizer reads about 290 beats in the 307 clocks that a segment
takes to arrive. Sectors with ``bank_auto`` clear never wait.

Modes and sector start
~~~~~~~~~~~~~~~~~~~~~~

Every sector starts with ``c = bank_init`` and an empty boxcar. Nothing
carries over from the sector before, so software that wants continuity sets
``bank_init`` from the previous sector's ``FINAL_BIN``.

In conventional mode no window makes a decision, and every segment uses
``bank_init``.

In SRTR mode the even and odd sample energies differ by only about 3% across
the whole bank range, so a bin is about 0.2% of ratio wide and the estimator
misses the tracking target by far (see `Measured tracking`_). We use the
energy ratio anyway, because it needs no decisions. The slicer decisions of
a reader centred between two staggered tracks are wrong for 10% to 20% of
bits, and even the written bits used as decisions in a decision-aided
estimator settle only 82% of the steps.

Table words
~~~~~~~~~~~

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
       ignored.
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
   * - 0x309C
     - ``HYST_S``
     - SRTR hysteresis, bits 15:0, unsigned Q4.12
   * - 0x309C + b * 4
     - ``LOWER_S_b``
     - SRTR lower threshold of bin ``b`` (1 to 15), bits 15:0, unsigned Q4.12

On the table read port these words are ``thr_addr`` 33 to 54. Addresses
0x30DC to 0x30FC are not mapped. Words 0 to 38 must be written before a
dual-reader sector with at least one complete window starts, and words 39
to 54 before such an SRTR sector, because the RAM is not reset.

These are the words designed for the plant of the testbench and the 16
bank offsets from -0.2 nm to 2.7 nm. The decision filters and weights are
designed at 18 dB, and the thresholds on ratios from 18 dB and 30 dB
together:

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
     - 36, 9
   * - ``NEAR_C``, ``NEAR_S``, ``FAR_C``, ``FAR_S``
     - 17, 4, 12, 3
   * - ``LOWER_1`` to ``LOWER_15``
     - 4876, 5032, 5191, 5353, 5518, 5686, 5857, 6032, 6209, 6389, 6572,
       6758, 6947, 7138, 7332
   * - ``HYST``
     - 132
   * - ``LOWER_S_1`` to ``LOWER_S_15``
     - 4089, 4100, 4112, 4123, 4134, 4145, 4156, 4167, 4178, 4189, 4199,
       4210, 4220, 4230, 4240
   * - ``HYST_S``
     - 3

Per-sector report
~~~~~~~~~~~~~~~~~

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

A sector with no deciding window (conventional, shorter than 256 columns or
erased throughout) has ``BIN_VALID`` clear, ``FINAL_BIN`` 0 and an empty
histogram.

Table design
~~~~~~~~~~~~

The words are designed offline from the plant, the same way as the bank
table. The decision filters are least-squares estimates of each track's bit
from the three columns of both lanes at 1.25 nm, scaled so that the largest
tap is 15. The weights are least-squares pulse amplitudes at 1.25 nm in ADC
steps, the centre tap and the tap of each along-track neighbour. Both come
from ideally sampled lanes. For the thresholds we run the estimator at 32
offsets from -0.3 nm to 2.8 nm, once at 18 dB and once at 30 dB, on lanes
from the fixed-point front end of the model (timing recovery included, with
the testbench's front-end settings). We fit one quadratic to the log of
``sum N / sum F`` against offset through the points of both SNRs and
evaluate it halfway between neighbouring bank offsets, so every threshold
lies at the mean of the two SNRs' log ratios. The two SNRs are pooled
because the ratio at the low end moves by about two bins between them (see
`Measured tracking`_), and the estimator has to hold its bins over that
range. ``HYST`` is three quarters of the median threshold step and
``HYST_S`` a quarter.

A wider ``HYST`` settles more steps. With a table designed at 18 dB alone
and ``HYST`` at 0, an eighth, a quarter, a half and three quarters of the
step, the ``--front-end`` study below settles 0.440, 0.490, 0.510, 0.545
and 0.545 of its steps. That table had to keep a quarter, because at 30 dB
it reads the low end low, and a wider hysteresis then held bin 0 through the
early segment boundaries of the ``offset_switch`` test. The pooled table
puts the low thresholds lower at 30 dB, which leaves room for the wider
hysteresis. The SRTR bins are narrow against the spread of the ratio, and
a wider ``HYST_S`` only holds the bank longer, so SRTR keeps a quarter.

We calibrate on the front end's lanes because the recovered sampling
instants are not the ideal ones, and the ratio moves with them. At offset 0
the front end's ratio is about 5110 against 4790 with ideal sampling, and at
2.66 nm about 7150 against 7670, so a table fitted on ideal sampling reads
the head about two bins too far at the low end and three too near at the
high end. The SRTR thresholds are fitted the same way on the front end's SRTR
lanes (1.15 G columns/s, two samples a column), where the ratio hardly
moves with SNR. Both tables are written by ``offset_study.py --write
PATH --design-snr 18 30 --hyst-fraction 0.75`` into
``dv/tests/cases/offset_words.json``.

Measured tracking
~~~~~~~~~~~~~~~~~

The script ``dv/model/offset_study.py`` measures the offset-tracking target
with the float plant at 18 dB: 200 steps to offsets drawn uniformly between
0 and 2.5 nm. Step ``k`` starts at column ``4096k + j``, with ``j`` drawn
from 0 to 255 for every step after the first, so steps fall anywhere in a
window. A step counts as settled when the bin in force is within one bin of
the bank offset nearest the truth after the last window that ends by the
step's column 2,047 and after every later window that ends before the next
step. The estimator runs on through the steps (bin and boxcar carried over),
or, with ``--sectors``, restarts at each step, on a window boundary, with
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
     - 0.010
     - 0.040
   * - Dual
     - Sum and difference energy ratio
     - 0.000
     - 0.090
   * - Dual
     - Cross-track, own track removed only
     - 0.700
     - 0.900
   * - Dual
     - Cross-track, outer track cancelled (this specification)
     - 0.940
     - 0.980
   * - Dual, ``--sectors``
     - Cross-track, outer track cancelled
     - 0.900
     - 0.945
   * - Dual, ``--front-end``
     - Cross-track, outer track cancelled
     - 0.510
     - 0.780
   * - Dual, ``--front-end --design-snr 18 30 --hyst-fraction 0.75``
     - Cross-track, outer track cancelled, with the words of this specification
     - 0.615
     - 0.780
   * - Dual, ``--front-end --design-front-end``
     - Cross-track, filters and weights designed on the front end's lanes
     - 0.480
     - 0.740
   * - SRTR
     - Even and odd energy ratio, rounded (this specification)
     - 0.055
     - 0.440
   * - SRTR, ``--front-end``
     - Even and odd energy ratio, rounded
     - 0.055
     - 0.445
   * - SRTR
     - Own track, cross track removed
     - 0.070
     - 0.540
   * - SRTR
     - Own track, 7-tap slicer
     - 0.090
     - 0.525
   * - SRTR
     - Own track, written bits as decisions
     - 0.800
     - 0.925

The target is 0.95. With ideal sampling, dual-reader mode comes within one
point of it. SRTR misses it by far, and even written bits as decisions
would not meet it.

The lanes in this study are the plant sampled at the ideal instants and
quantized by the ADC, except with ``--front-end``, where every step is a
sector of its own through the fixed-point front end of the model (timing
recovery and ingress loops included, no frequency offset), its lanes are
placed in the stream at the step's columns, and the thresholds are
calibrated on such lanes. Unless a row says otherwise, the thresholds are
calibrated at 18 dB alone and ``HYST`` is a quarter of the median step. The
erasure rule is not applied in the study.

With the words of this specification the front end costs dual-reader mode
about a third of its settled steps. The testbench runs the baseline loop
off, so baseline wander no longer adds to the lanes, but the recovered
sampling instants are still not the ideal ones. With the designed words,
the slicer decisions are wrong for 2.2% to 6.9% of bits against 0.9% to
3.9% with ideal sampling (0 to 2.66 nm, both tracks).
Even with the written bits as decisions the ratio spans only 1.16 to 1.71
between 0 and 2.5 nm, against 1.12 to 1.75 with ideal sampling. A bin is
therefore narrower while the spread of a seven-window ratio is larger, and
decision filters and weights designed on the front end's lanes do not help.
The seven windows are all that fit after a step that falls anywhere in a
window, so the statistic cannot be averaged for longer by the deadline.
The lane quality of the front end has to improve before dual-reader mode
can meet the target.

The ratio also moves with SNR. From 18 dB to 30 dB the ratio at 0 nm
falls by about two bins, mostly because ``F`` grows by 6% as the slicer and
outer-track decisions improve, while at 1.25 nm it moves by a fifth of a
bin. At 30 dB, the SNR of the directed estimator tests, a table designed at
18 dB alone reads the head about 1.5 bins low between -0.2 nm and 0.4 nm.
The table designed on both SNRs splits the difference. Over 96 windows at
0 nm it reads the head about one bin high at 18 dB and 0.9 bins low at
30 dB, and at 1.25 nm within 0.3 bins at both.

For comparison with single-sector estimation, ``--accuracy`` runs every
step as a sector of its own from bin 0 and counts the sectors whose final
bin is the bank nearest the truth:

.. list-table::
   :header-rows: 1
   :widths: 16 16 17 17 17 17

   * - Mode
     - Lanes
     - Nearest, 18 dB
     - Within one, 18 dB
     - Nearest, 14 dB
     - Within one, 14 dB
   * - Dual
     - Ideal
     - 0.575
     - 0.980
     - 0.420
     - 0.815
   * - Dual
     - Front end
     - 0.350
     - 0.850
     - 0.225
     - 0.640
   * - SRTR
     - Ideal
     - 0.120
     - 0.380
     - 0.095
     - 0.270
   * - SRTR
     - Front end
     - 0.140
     - 0.405
     - 0.075
     - 0.225

The thresholds of each row are calibrated at the SNR of the row. The
16 bins are 0.19 nm apart, so the nearest bank is a hard test, and within
one bin is the closer match to a 0.25 nm grid of offset levels.

On the RTL the same target is measured by the ``offset_track`` and
``offset_track_srtr`` tests at the top level, with the testbench's plant at
18 dB, 15 steps to a sector, ``bank_init`` 0 at every sector start and step
columns drawn as in the study. The bins of every window are the RTL's own,
and they match the model.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 20 20

   * - Run
     - Seed
     - Steps
     - Dual settled
     - SRTR settled
   * - ``make test``
     - 27, 63
     - 30
     - 0.767
     - 0.067
   * - ``make test-long``
     - 28, 64
     - 200
     - 0.640
     - 0.035

Both modes miss the target on the RTL, dual-reader mode for the front end's
lane quality described above and SRTR mode for the small energy contrast.
