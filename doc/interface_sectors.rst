Sectors and descriptors
=======================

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
----------------

Descriptors are taken on ``desc_valid_i`` and ``desc_ready_o`` into a queue
of four. ``desc_ready_o`` is low while the queue holds four, so a descriptor
waits at the port until a place frees.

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

The sector's packet leaves the output stream later. When its closing beat has
left, the output stage pulses ``sector_done_i`` with the sector's tag, final
status and column count. The sequencer then frees the slot and writes the
sector's status record, with the slot's counters, into the status FIFO (see
the register specification). Records are written in the order of the
packets.

Context slots
-------------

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
----------------

If the queue is empty when a sector starts, the sector starts anyway, with
``sec_ctx_valid_o`` low. The sync window still counts from the sector's
start. A descriptor taken in clock a is paired with the waiting sector, and
``sec_ctx_valid_o`` rises in clock a+2. A descriptor taken in the clock of
the gate's rise is therefore late by one clock. The front end must not raise
``sec_end_i`` for a sector before its ``sec_ctx_valid_o`` is high, because
the extent depends on the descriptor's length.

If the gate falls before the descriptor arrives, the sector is ``DESC_LATE``.
It has produced nothing, its slot is released at once, and the front end
sends nothing for it. The next descriptor to arrive is consumed by it and is
retired as an empty packet with ``DESC_LATE`` under its own tag. A
descriptor taken in clock a is too late when the gate is low in clock a+1.

Retired descriptors
-------------------

A descriptor whose sector will never be on the media is retired. The
sequencer offers it to the front end on ``retire_valid_o`` with its tag and
``retire_status_o``, and the front end sends it through the datapath as a
sector without data, in order with the sectors. ``retire_valid_o`` stays high
with the same tag and status until ``retire_ready_i``, except that it drops
when a datapath reset begins. The front end must accept a retire between
sectors and while its current sector is still waiting for its descriptor,
because that descriptor can be queued behind the ones being retired.

A read is abandoned when the gate falls before the read's ``last`` sector has
ended, or when a datapath reset is taken while the read is open. Every
remaining descriptor of that read, queued or still to arrive, up to and
including the one with ``last``, is retired with ``ABANDONED``. Nothing of an
abandoned read can pair with a later read: a sector of the next read that
starts meanwhile waits, as for a late descriptor, until the abandoned
descriptors have been retired.

Retiring follows the order of the descriptors. The abandoned rest of a read
leaves first, then the descriptor of a ``DESC_LATE`` sector, and then, if
that descriptor was not ``last``, the rest of its read as ``ABANDONED``.

Example: descriptors 20, 21 and 22 are queued (22 is ``last``) and the gate
falls during sector 21. The front end closes sector 21 with ``TRUNCATED`` and
descriptor 22 is retired with ``ABANDONED``. If instead the gate rises and
falls with the queue empty, and descriptors 30 (``last`` 0) and 31 (``last``
1) arrive afterwards, 30 is retired with ``DESC_LATE`` and 31 with
``ABANDONED``.

Errors and their outcomes
-------------------------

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
   * - Gate falls in the clock of ``sec_end_i``
     - The sector ends normally, with no ``sec_abort_o`` and no next sector.
       The rest of an unfinished read is ``ABANDONED``.
   * - No free slot at the start
     - The sector starts with ``sec_has_slot_o`` low and ``sec_status_o`` set
       to ``NO_SLOT``, is paired with its descriptor as usual, and gives an
       empty packet with ``NO_SLOT``. Acquisition is never held.
   * - Datapath reset
     - The open packet is closed ``TRUNCATED``, every other sector in flight
       is reported ``FLUSHED``, and the rest of the read is ``ABANDONED``.
   * - More than 32 sectors in flight
     - A sector that cannot be tracked gets no ``FLUSHED`` record if a
       datapath reset later removes it. ``STATUS.STAT_LOST`` is set and
       ``CNT_STAT_LOST`` counts it.

``sec_abort_o`` is high in clock t+1 when the gate is high in clock t-1, low
in clock t, a sector is in progress and ``sec_end_i`` is low in clock t. A
sector is in progress from its ``sec_start_o`` clock until its ``sec_end_i``
or abort. After ``sec_abort_o`` the front end must not raise ``sec_end_i``
for that sector, even if its extent had already ended, because the next
``sec_end_i`` would end the following sector. The sequencer ignores
``sec_end_i`` while no sector is in progress.

Datapath reset
--------------

Writing ``CTRL.DP_RESET`` flushes every sector in flight and leaves the
registers, tables, counters and status FIFO alone. The sequence is:

1. ``flush_req_o`` rises two clocks after the setup phase of the write, and
   ``desc_ready_o`` and ``retire_valid_o`` go low with it. No sector starts
   while ``flush_req_o`` is high. A read whose gate rises in that time gets
   no sector and is treated like a ``DESC_LATE`` sector, so its descriptor
   does not pair with a later read.
2. The output stage lets the beat it presents finish its handshake. If a
   packet is still open at the port, the output stage closes it with one more
   beat that has ``TKEEP`` all zero, ``TLAST`` set and ``TRUNCATED`` as its
   status. That packet gives its own ``sector_done_i`` and record once the
   closing beat has left.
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
--------------

While ``rst_ni`` is low every flop of the sequencer and registers is reset,
``desc_ready_o`` is low and no port accepts a transfer. The queue, the slots
and the pending retires are emptied, and nothing is reported for sectors in
flight. ``desc_ready_o`` rises at the first clock edge after ``rst_ni``
rises, so a descriptor offered in the first clock after reset is taken in the
second. The read gate counts as high at reset: it must be seen low at least
once after reset before a rise starts a sector.

Concurrent events
-----------------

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

Sequencer ports
---------------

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
     - One-clock pulse, the gate fell inside the current sector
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

Counter reports must name a live slot. Reports in the ``flush_o`` clock are
ignored.
