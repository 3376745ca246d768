Registers
=========

The register block (``pdl_regs``) is an APB4 slave with a 12-bit byte address and
32-bit data. It holds the sequence and power configuration, the picture table with
its committed-row watermarks and release sequencer, the event counters and the
interrupt status. It runs on ``clk_i`` and is reset with the rest of the block by
``rst_ni``. The C header ``sw/pdl_regs.h`` gives every offset below, a shift and mask
macro for every field, and the reset values.

APB transfers
~~~~~~~~~~~~~

Every transfer takes exactly two clocks, a setup phase and an access phase, except
in the first clock after reset (see `Reset`_).

- PREADY is high outside reset and the first clock after it, so an access phase
  never waits in normal operation.
- Read data is sampled at the clock edge that ends the setup phase and is driven on
  PRDATA during the access phase. A register that changes in the access phase
  returns the value it had one clock earlier.
- A write takes effect at the clock edge that ends the access phase. The next
  transfer already sees the new value, including the WIDTH_CTUS, CTU_ROWS,
  TABLE_PAGES and GEOM_ERR fields of GEOMETRY.
- WAKE_THRESHOLD and GEOMETRY.CFG_ERR come from the power manager's pipeline and
  lag behind. WAKE_THRESHOLD changes at the second clock edge after a write of
  WAKE_LATENCY or FILL_RATE takes effect. CFG_ERR changes at the third edge after
  such a write, and at the second edge after a write of SEQ_CFG or PIC_SIZE. The
  chain bound part of the check (see `Geometry`_) takes two more register stages,
  because it multiplies the row pages by the CTU rows, so after a write of SEQ_CFG
  or PIC_SIZE that part follows at the fourth edge. A geometry write that ends a
  chain bound over 8 banks therefore leaves CFG_ERR set until the fourth edge. With
  back-to-back transfers the new WAKE_THRESHOLD is read from the second transfer
  after the write, and the new CFG_ERR from the third (the second after a write of
  the geometry, and the third where the chain bound part changes).
- PPROT is not decoded. Every access is treated alike.
- Reads have no side effect, except that a read of CNT_BANK_ON_LO captures the upper
  half of the bank-on counter for CNT_BANK_ON_HI.

Byte strobes are handled per byte lane:

- In a read-write register only the bytes whose PSTRB bit is set are written.
- In a write-one-to-clear register only bits in lanes with PSTRB set are cleared.
- ALLOC, RELEASE and CNT_CTRL act only when PSTRB[0] is set. Without it the write is
  no command and gets no error.

PSLVERR is asserted in the access phase of these transfers, and the transfer then
has no effect:

- any access to an unmapped address, which includes every address with
  PADDR[1:0] not zero, 0x070 to 0x0FC and 0x200 to 0xFFC;
- a write to ALLOC with PSTRB[0] set whose slot is not FREE;
- a write to RELEASE with PSTRB[0] set whose slot is not ALLOCATED;
- a write to SEQ_CFG or PIC_SIZE while any slot is not FREE, whatever the strobes;
- a write to SEQ_CFG that would set the CTU code to 3.

A write to a read-only register is ignored without an error, and a write-only
register reads as zero. The checks use the slot states of the access phase, so a
slot that returns to FREE in the clock of an ALLOC to it still gets PSLVERR.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 26 10 24

   * - Offset
     - Register
     - Access
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x50444C01
   * - 0x004
     - CTRL
     - RW
     - 0x00000001
   * - 0x008
     - SEQ_CFG
     - RW
     - 0x00000002
   * - 0x00C
     - PIC_SIZE
     - RW
     - build maximum
   * - 0x010
     - WAKE_LATENCY
     - RW
     - 0x00001000
   * - 0x014
     - FILL_RATE
     - RW
     - 0x00000080
   * - 0x018
     - WAKE_THRESHOLD
     - RO
     - 22 or 26
   * - 0x01C
     - GEOMETRY
     - RO
     - see below
   * - 0x020
     - ALLOC
     - WO
     - 0
   * - 0x024
     - RELEASE
     - WO
     - 0
   * - 0x028
     - SLOT_STATE
     - RO
     - 0
   * - 0x02C
     - RELEASED
     - W1C
     - 0
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
   * - 0x038
     - ERR_INFO
     - RO
     - 0
   * - 0x03C
     - ERR_POS
     - RO
     - 0
   * - 0x040
     - CNT_WR_BEATS
     - RO
     - 0
   * - 0x044
     - CNT_RD_REQS
     - RO
     - 0
   * - 0x048
     - CNT_HITS
     - RO
     - 0
   * - 0x04C
     - CNT_MISSES
     - RO
     - 0
   * - 0x050
     - CNT_TABLE_READS
     - RO
     - 0
   * - 0x054
     - CNT_DATA_READS
     - RO
     - 0
   * - 0x058
     - CNT_WORD_WRITES
     - RO
     - 0
   * - 0x05C
     - CNT_LATE_WAKES
     - RO
     - 0
   * - 0x060
     - CNT_HELD_CYCLES
     - RO
     - 0
   * - 0x064
     - CNT_BANK_ON_LO
     - RO
     - 0
   * - 0x068
     - CNT_BANK_ON_HI
     - RO
     - 0
   * - 0x06C
     - CNT_CTRL
     - WO
     - 0
   * - 0x100 + 16 s
     - INFO of slot s
     - RO
     - see below
   * - 0x104 + 16 s
     - CHAIN_LO of slot s
     - RO
     - from pdl_pwr
   * - 0x108 + 16 s
     - CHAIN_HI of slot s
     - RO
     - from pdl_pwr
   * - 0x10C + 16 s
     - NEXT_PAGE of slot s
     - RO
     - from pdl_pwr

Bits not listed in the tables below read as zero and ignore writes.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ID (0x000)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ID
     - 31:0
     - RO
     - 0x50444C01
     - Block identifier, "PDL" and revision 1

.. list-table:: CTRL (0x004)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - CACHE_EN
     - 0
     - RW
     - 1
     - Decompressed-block cache enable. It can change at any time and applies to read
       requests accepted after the write.

.. list-table:: SEQ_CFG (0x008), writable only while every slot is FREE
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - CTU
     - 1:0
     - RW
     - 2
     - CTU size: 0 for 16, 1 for 32, 2 for 64. The value 3 is rejected with PSLVERR.
   * - BD10
     - 4
     - RW
     - 0
     - 10-bit samples. On a build whose maximum depth is 8 this is a geometry error.

.. list-table:: PIC_SIZE (0x00C), writable only while every slot is FREE
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - WIDTH
     - 12:0
     - RW
     - 1920 or 3840
     - Picture width in luma samples. Reset value is the build maximum (small, large).
   * - HEIGHT
     - 28:16
     - RW
     - 1088 or 2176
     - Picture height in luma samples. Reset value is the build maximum.

.. list-table:: WAKE_LATENCY (0x010) and FILL_RATE (0x014), writable at any time
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - WAKE_LATENCY
     - 15:0
     - RW
     - 4096
     - Bank wake latency in clocks, used by pdl_pwr for the wake threshold
   * - FILL_RATE
     - 8:0
     - RW
     - 128
     - Peak fill rate in bits per clock, used by pdl_pwr for the wake threshold

.. list-table:: WAKE_THRESHOLD (0x018)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - THRESHOLD
     - 15:0
     - RO
     - 22 or 26
     - Wake threshold in pages as computed by pdl_pwr (``wake_threshold_i``), from
       WAKE_LATENCY, FILL_RATE and the run-ahead of 28 words by the formula in Pool and
       chains

.. list-table:: GEOMETRY (0x01C)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - WIDTH_CTUS
     - 7:0
     - RO
     - 30 or 60
     - Picture width in CTUs, rounded up
   * - CTU_ROWS
     - 15:8
     - RO
     - 17 or 34
     - Picture height in CTU rows, rounded up
   * - TABLE_PAGES
     - 23:16
     - RO
     - 32 or 128
     - Pages of the address table, rounded up
   * - CFG_ERR
     - 24
     - RO
     - 0
     - Configuration error as reported by pdl_pwr (``cfg_err_i``): the wake threshold
       leaves no data page in the first bank, GEOM_ERR, or the chain bound is over 8
       banks. While it is set the write port is held not ready.
   * - GEOM_ERR
     - 25
     - RO
     - 0
     - The sequence settings are not a valid geometry for this build

The first three fields are meaningful only while GEOM_ERR is clear. The reset
values are for the small and large builds at CTU 64 and the build's maximum
picture, so GEOMETRY reads 0x0020111E (small) or 0x0080223C (large) after reset.

The reset value of WAKE_THRESHOLD is the threshold at the reset values of
WAKE_LATENCY and FILL_RATE, 22 pages on the small build and 26 on the large one.
It settles at the second clock edge after reset, so a read whose setup phase
falls in the first two clocks after reset returns an earlier value of the
pipeline (0, then 6 or 10).

Geometry
~~~~~~~~

The geometry given to the other units (``geom_o``) is derived from SEQ_CFG and
PIC_SIZE. With a CTU of C luma samples:

- ``width_ctus`` is WIDTH / C rounded up, and ``height_ctus`` is HEIGHT / C rounded up;
- ``groups_per_ctu`` is (C / 16) squared, so 1, 4 or 16;
- ``row_words`` is ``width_ctus * groups_per_ctu + 1``;
- ``table_words`` is ``height_ctus * row_words``;
- ``table_pages`` is ``table_words`` / 256 rounded up.

``err`` (GEOM_ERR) is set when WIDTH or HEIGHT is zero, is not a multiple of 8 or is
larger than the build maximum, when BD10 is set on a build with a maximum depth of 8,
or for CTU code 3. The divisions are shifts, and the product is registered, so
``geom_o`` follows a write one clock after the register. Because these registers
change only while every slot is FREE and every transfer takes two clocks, an ALLOC
that follows the write always sees the new geometry.

Picture table
~~~~~~~~~~~~~

.. list-table:: ALLOC (0x020) and RELEASE (0x024)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - SLOT
     - 3:0
     - WO
     - 0
     - Slot to allocate (ALLOC) or release (RELEASE). Bits 31:4 are ignored.

.. list-table:: SLOT_STATE (0x028)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - STATE s
     - 2s+1:2s
     - RO
     - 0
     - State of slot s: 0 FREE, 1 ALLOCATED, 2 RELEASING

.. list-table:: RELEASED (0x02C)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - RELEASED s
     - s
     - W1C
     - 0
     - Set when the release of slot s has finished and the slot is FREE again

.. list-table:: INFO of slot s (0x100 + 16 s)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - STATE
     - 1:0
     - RO
     - 0
     - Slot state, coded as in SLOT_STATE
   * - COMPLETE
     - 2
     - RO
     - 0
     - The watermark has reached the picture's CTU rows (``slot_complete_o``)
   * - WATERMARK
     - 15:8
     - RO
     - 0
     - Committed-row watermark: the number of leading CTU rows that are all committed
   * - CHAIN_LEN
     - 19:16
     - RO
     - from pdl_pwr
     - Banks in the slot's chain, from 0 up to the geometry's chain bound, which is at
       most 8
   * - CHAIN_CUR
     - 26:24
     - RO
     - from pdl_pwr
     - Chain index of the bank that takes the slot's next page

.. list-table:: CHAIN_LO (0x104 + 16 s) and CHAIN_HI (0x108 + 16 s)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - BANK e
     - 8(e mod 4)+4 : 8(e mod 4)
     - RO
     - from pdl_pwr
     - Physical bank of chain entry e. CHAIN_LO holds entries 0 to 3, CHAIN_HI
       entries 4 to 7.
   * - VALID e
     - 8(e mod 4)+7
     - RO
     - from pdl_pwr
     - Entry e is part of the chain (e is less than CHAIN_LEN)

.. list-table:: NEXT_PAGE (0x10C + 16 s)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - PAGE
     - 10:0
     - RO
     - from pdl_pwr
     - Next free page of the slot's current bank

Allocation
^^^^^^^^^^

An accepted ALLOC makes the slot ALLOCATED at the clock edge that ends the access.
In the same edge its committed rows and watermark are cleared, and ``alloc_valid_o``
is high for the following clock with ``alloc_slot_o``. Software must allocate a
picture at least the wake latency before its first write, because pdl_pwr powers up
the first bank at allocation.

Committed rows and the watermark
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We keep one committed bit per CTU row per slot (68 rows in the small build, 136 in
the large one). ``commit_valid_i`` sets the bit of ``commit_slot_i`` and
``commit_row_i`` at the next clock edge if the slot is ALLOCATED, and is ignored
otherwise. Rows can be committed in any order.

- The watermark of an ALLOCATED slot moves up by one row per clock while the bit of
  the row at the watermark is set and the watermark is below ``height_ctus``.
  A run of k rows committed ahead of the watermark is passed in k clocks.
- ``slot_complete_o`` is high while the watermark equals ``height_ctus``.
- ``row_query_committed_o`` is the committed bit of ``row_query_slot_i`` and
  ``row_query_row_i``, combinationally from the flops. A commit is visible to the
  query from the clock after ``commit_valid_i``. Rows at or beyond the build's row
  count read as not committed.
- A commit of a row at or beyond ``height_ctus`` (but within the build's row count)
  sets its bit, and the watermark still stops at ``height_ctus``.
- A RELEASING slot keeps its watermark and ignores commits. A commit in the clock of
  the RELEASE access is still recorded. When the slot returns to FREE its committed
  rows and watermark are cleared.

Release
^^^^^^^

An accepted RELEASE makes the slot RELEASING at the clock edge that ends the access
(``slot_alloc_o`` falls) and puts the slot in a 16-entry queue. A slot is queued at
most once, so the queue cannot overflow. The sequencer serves the queue in command
order, one slot at a time:

1. It waits until ``pack_idle_i``, ``rc_idle_i`` and ``loc_idle_i`` of the slot are all
   high in the same clock.
2. From the next clock ``inval_valid_o`` is high with ``inval_slot_o``. It stays high
   until both ``rc_inval_done_i`` and ``loc_inval_done_i`` have been seen, each as a
   one-clock pulse, in either order or together, and falls in the clock after the
   later one. Each unit must answer exactly once per rise of ``inval_valid_o``.
3. In that clock ``pwr_release_valid_o`` rises with ``pwr_release_slot_o`` and stays
   high until the clock after ``pwr_release_done_i``.
4. At the clock edge that samples ``pwr_release_done_i`` the slot becomes FREE, and
   its RELEASED bit and IRQ_STATUS.RELEASED are set.

The next queued slot starts one clock later. ``inval_valid_o`` and
``pwr_release_valid_o`` are never high together, and each falls for at least one clock
between two slots.

Interrupts and errors
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: IRQ_STATUS (0x030, W1C) and IRQ_ENABLE (0x034, RW)
   :header-rows: 1
   :widths: 16 6 62

   * - Field
     - Bit
     - Set by
   * - RELEASED
     - 0
     - A release finished
   * - WR_SLOT_ERR
     - 1
     - A write beat or commit for a slot that is not ALLOCATED was dropped
       (``wr_err_valid_i`` with code 1)
   * - WR_ORDER_ERR
     - 2
     - A write beat or commit out of order was dropped (``wr_err_valid_i`` with code 2)
   * - CFG_ERR
     - 3
     - ``cfg_err_i`` rose
   * - POOL_EMPTY
     - 4
     - ``pool_empty_i`` was high in a clock
   * - LATE_WAKE
     - 5
     - ``late_wake_i`` was high in a clock
   * - RD_ERR
     - 6
     - A read got an error response (``rd_err_valid_i``)

A status bit is set at the clock edge that ends the clock of its event. Writing 1
clears it, and an event in the clock of the clearing write wins, so no event is lost.
IRQ_ENABLE has the same bit layout and resets to 0. ``irq_o`` is registered and is the
OR over the bits set in both IRQ_STATUS and IRQ_ENABLE. It changes at the same clock
edge as those registers.

Bits 1 to 6 are the error bits. An error event in a clock where every error bit of
IRQ_STATUS is clear (before that clock's clearing write) is recorded in ERR_INFO and
ERR_POS. The record then holds until the error bits have been cleared and the next
error arrives. When errors meet in one clock the record takes the first of: write
error, read error, configuration error, pool empty, late wake. A release is not an
error and never touches the record.

.. list-table:: ERR_INFO (0x038)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - CODE
     - 3:0
     - RO
     - 0
     - IRQ_STATUS bit of the error plus one, or 0 when nothing has been recorded
   * - SLOT
     - 11:8
     - RO
     - 0
     - Slot of the beat or request (write and read errors only, otherwise 0)
   * - SOURCE
     - 18:16
     - RO
     - 0
     - Write context or read port (write and read errors only)
   * - PLANE
     - 21:20
     - RO
     - 0
     - Plane: 0 Y, 1 Cb, 2 Cr (write and read errors only)

.. list-table:: ERR_POS (0x03C)
   :header-rows: 1
   :widths: 14 8 8 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - X
     - 9:0
     - RO
     - 0
     - 4x4 block column within the plane (write and read errors only)
   * - Y
     - 25:16
     - RO
     - 0
     - 4x4 block row within the plane, or the CTU row of a commit

Counters
~~~~~~~~

Every counter is 32 bits wide and wraps. The events of a clock are added at the end
of the next clock. The bank-on count adds the powered banks of a clock at the end of
that clock.

.. list-table::
   :header-rows: 1
   :widths: 24 12 52

   * - Register
     - Offset
     - Counts
   * - CNT_WR_BEATS
     - 0x040
     - Write beats accepted at the write port
   * - CNT_RD_REQS
     - 0x044
     - Read requests accepted over all ports
   * - CNT_HITS
     - 0x048
     - Cache lookups that hit
   * - CNT_MISSES
     - 0x04C
     - Cache lookups that missed
   * - CNT_TABLE_READS
     - 0x050
     - Bank word reads of address-table words
   * - CNT_DATA_READS
     - 0x054
     - Bank word reads of data words
   * - CNT_WORD_WRITES
     - 0x058
     - Bank word writes
   * - CNT_LATE_WAKES
     - 0x05C
     - Page takes stalled by a bank that was not yet awake
   * - CNT_HELD_CYCLES
     - 0x060
     - Port-clocks with the head request held at the watermark
   * - CNT_BANK_ON_LO
     - 0x064
     - Bank-on cycles: the number of banks whose power request is high, summed every clock, bits 31:0
   * - CNT_BANK_ON_HI
     - 0x068
     - Bits 63:32 of the bank-on count, as captured by the last read of CNT_BANK_ON_LO

Software reads CNT_BANK_ON_LO first and then CNT_BANK_ON_HI to get a consistent 64-bit
value. Writing 1 to CNT_CTRL bit 0 (CLEAR, with PSTRB[0]) clears every counter and the
bank-on count at the clock edge that ends the access. Events in that clock are not
counted. CNT_CTRL reads as zero.

Reset
~~~~~

``rst_ni`` low sets every register to its reset value, frees every slot, empties the
release queue, clears every committed row, watermark, counter, status bit and the
error record, and ends any release in progress without a further step. PREADY is low
while ``rst_ni`` is low and in the first clock after it rises. A transfer whose setup
phase falls in that first clock completes normally in the next one. If an access phase
falls in that clock, it waits one clock and returns data sampled at the end of the
waiting clock.
