Registers
=========

Software sees Suevite-RDC through one APB4 slave on ``clk_i``. Behind it sit
the control and status registers, the scalar configuration that is latched
into every sector's context, three global counters, the status FIFO with one
record per finished sector, and the shadow copies of the bank table and the
offset threshold table. The C header ``sw/srdc_regs.h`` carries the same map.

Accesses
--------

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
------------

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
     - 0x00010000, major version in bits 31:16
   * - 0x0008
     - ``CTRL``
     - RW
     - Datapath reset and table swap request
   * - 0x000C
     - ``STATUS``
     - RO, W1C
     - Swap and flush state, status FIFO level, lost-record flag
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
------------------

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
   * - 12:8
     - ``STAT_LEVEL``
     - Records in the status FIFO, 0 to 16.
   * - 16
     - ``STAT_LOST``
     - Sticky. A status record was lost. Write 1 to clear.

Interrupts
----------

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
---------------

The three counters are 32 bits wide, start at 0 and saturate at
0xFFFFFFFF. Writing any value clears one. A read returns the value before any
increment of the same clock. An increment in the clock of the clearing write
is kept, so the counter then reads as that increment.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Counts
   * - ``CNT_OVF_COLS``
     - Columns dropped by the output FIFO (``OVERFLOW`` sectors).
   * - ``CNT_OVERRUN``
     - Segments that met an engine input buffer overrun.
   * - ``CNT_STAT_LOST``
     - Records dropped because the status FIFO was full, plus sectors that
       could not be tracked for a later ``FLUSHED`` record (more than 32
       sectors in flight).

Status FIFO
-----------

Every sector that ends with a packet on the output stream, and every sector
that a datapath reset removes, writes one record, in the order of the
packets. The FIFO holds 16 records. A record that arrives while it holds 16
is dropped, ``STATUS.STAT_LOST`` and ``INT_STATUS.LOST`` are set and
``CNT_STAT_LOST`` counts it. This holds even when the same clock pops a
record, because the full test uses the level before the clock.

The oldest record is read as seven words, in any order and as often as
needed. Reading ``STAT6`` pops the record. Reading any word of an empty FIFO
returns zero and pops nothing. A read sees the FIFO as it was before a record
pushed in the same clock.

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
-----------------------

These fields are latched into a sector's context when the sector is paired
with its descriptor, so a write reaches the next sector that is paired, never
one already running. Their meaning and units are defined in the front-end
specification and, for ``llr_shift``, in the detection arithmetic. The reset
values give a dual-reader sector with a 128-column preamble, the default sync
mark and unity gain.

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
     - 128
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
     - 64
   * -
     - 31:16
     - ``sync_win_len``
     - 256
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
     - 64
   * -
     - 15:8
     - ``slip_len``
     - 16
   * - ``DET`` 0x0140
     - 2:0
     - ``llr_shift``
     - 4

Tables and swaps
----------------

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
28 to 31 are stored but unused.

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
     - Hysteresis, bits 15:0 used, 32 bits stored

Addresses 0x3084 to 0x30FC are not mapped.

Table read ports
----------------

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
       threshold, 32 for the hysteresis
   * - ``thr_gnt_o``, ``thr_rdata_o``
     - out
     - 1, 32
     - As for the bank table

Reset
-----

While ``rst_ni`` is low, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low and
every register takes its reset value. The table RAMs keep their contents but
copy 0 becomes active again, so software must rewrite the tables after a
hardware reset. A transfer whose setup phase is the first clock after
``rst_ni`` rises completes normally with no wait state. A datapath reset
(``CTRL.DP_RESET``) leaves every register, counter, table and the status FIFO
as they are.
