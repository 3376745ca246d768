Pardalote-RFC interface specification
======================================

Pardalote-RFC stores decoded reference pictures in compressed form and returns
4x4 blocks to motion compensation. Each block is kept as its minimum M and 16
deltas of R bits. The blocks of a CTU row are packed into a bit stream in 4 KB
pages of power-gated banks, and an address table holds every block's R, so a
reader finds any block with one prefix sum. Reads go through a non-blocking
cache of decompressed blocks and come back in request order per port.

This document is what is seen at the ports and registers. It is written so that
the block can be verified from it without reading the RTL. Where it and the RTL
disagree, this document is right.

Builds
------

Both builds are the same top module ``pdl_rfc`` with one of the two constant
configurations of ``pdl_pkg`` (``CfgSmall``, ``CfgLarge``). The wrappers
``pdl_rfc_small`` and ``pdl_rfc_large`` are the shipped tops.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small
     - Large
   * - Largest picture (luma)
     - 1920x1088
     - 3840x2176
   * - Sample depth
     - 8 bit
     - 8 or 10 bit
   * - Write contexts (NumCtx)
     - 4
     - 8
   * - Read ports (NumPorts)
     - 4
     - 8
   * - Banks (NumBanks)
     - 28
     - 32
   * - Bank size
     - 32,768 words (128 pages)
     - 262,144 words (1,024 pages)
   * - Bit offset within a bank (OffsetBits)
     - 22
     - 25
   * - Cache lookup banks
     - 2
     - 4
   * - Cache
     - 4-way, 384 sets per lookup bank, 3,072 lines
     - 4-way, 416 sets per lookup bank, 6,656 lines
   * - MSHRs
     - 8 per lookup bank
     - 8 per lookup bank
   * - Picture slots
     - 16
     - 16

A word is 128 bits. A page is 256 words (32,768 bits).

Clock and reset
---------------

The block has one clock, ``clk_i`` (333 MHz), and one active-low asynchronous
reset, ``rst_ni``. The APB port runs on the same clock, so there is no clock
crossing inside the block.

Reset clears all control state, lowers every bank power request at once (every
bank's contents are lost) and frees every slot. No port accepts a transfer
while ``rst_ni`` is low or in the first clock after it rises: ``wr_ready_o``,
every ``rd_req_ready_o`` and ``pready_o`` are low, and no read response is
valid. From the second clock edge after reset every port works normally. A
bank whose power acknowledge is still high when reset ends is not handed out
until its acknowledge has been seen low.

Top-level ports
---------------

All ports are synchronous to ``clk_i``. N is NumPorts and B is NumBanks.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``wr_valid_i``
     - in
     - 1
     - write beat valid
   * - ``wr_ready_o``
     - out
     - 1
     - write beat accepted when valid and ready are both high, driven from flops
   * - ``wr_beat_i``
     - in
     - ``pdl_wr_beat_t``
     - write beat, see below
   * - ``rd_req_valid_i``
     - in
     - N
     - read request valid, per port
   * - ``rd_req_ready_o``
     - out
     - N
     - read request accepted, per port
   * - ``rd_req_i``
     - in
     - N x ``pdl_rd_req_t``
     - read request
   * - ``rd_rsp_valid_o``
     - out
     - N
     - read response valid
   * - ``rd_rsp_ready_i``
     - in
     - N
     - read response taken
   * - ``rd_rsp_o``
     - out
     - N x ``pdl_rd_rsp_t``
     - read response
   * - ``bank_req_o``
     - out
     - B x ``pdl_bank_req_t``
     - bank access (en, we, addr, wdata)
   * - ``bank_rdata_i``
     - in
     - B x 128
     - bank read data, two clocks after a read
   * - ``bank_pwr_req_o``
     - out
     - B
     - bank power request
   * - ``bank_pwr_ack_i``
     - in
     - B
     - bank power acknowledge
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32 each
     - APB4 data
   * - ``pstrb_i``, ``pprot_i``
     - in
     - 4, 3
     - APB4 strobes and protection
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 ready and error
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, high while an enabled status bit is set

Every valid/ready pair follows the usual rule: a transfer happens in a clock
where both are high, the source holds its payload stable while valid is high
and ready low, and the source never withdraws valid before the transfer.

Write port
----------

Beat format
~~~~~~~~~~~

.. list-table:: ``pdl_wr_beat_t`` (fields from most to least significant)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``commit``
     - 1
     - 0: a 4x4 block. 1: a commit closing the context's open CTU row
   * - ``ctx``
     - 3
     - write context, below NumCtx
   * - ``slot``
     - 4
     - picture slot
   * - ``plane``
     - 2
     - 0 luma, 1 Cb, 2 Cr (ignored for a commit)
   * - ``x``
     - 10
     - block column within its plane, in 4-sample units (ignored for a commit)
   * - ``y``
     - 10
     - block row within its plane, or the CTU row for a commit
   * - ``samples``
     - 16 x 10
     - samples in raster order within the block, sample 0 in the lowest 10 bits

Sample bits at or above the configured bit depth are ignored. Only 4:2:0 is
supported, so a chroma plane has half the luma width and height.

Flow control
~~~~~~~~~~~~

The port takes one beat per clock while the units behind it keep up.
``wr_ready_o`` comes from flops and does not depend on ``wr_valid_i``. A beat
accepted in a clock where the compressor cannot move it on waits in a one-beat
skid register, and ``wr_ready_o`` is then low until that beat has moved on.
The port therefore stays closed for one clock after a stall that caught a
beat. The beat waiting there is passed on first, so the compressor loses no
clock. ``wr_ready_o`` is
also low while the configuration error is set.

Order of blocks
~~~~~~~~~~~~~~~

The picture is covered by a grid of CTUs of the configured size (16, 32 or
64). The last CTU row and column can be partial. A CTU is split into 16x16 luma
units taken in z-order. Each unit contributes its 16 luma blocks in z-order,
then its 4 Cb blocks in z-order, then its 4 Cr blocks. These 24 blocks form
one address group. The CTUs of a row are taken from left to right.

A CTU row is written by one context and closed by a commit beat. A context
with no open row accepts, as a row start, the first block of any CTU row of an
ALLOCATED slot that is neither committed nor open in another context. The
first block of CTU row r is the luma block at x = 0, y = r * CTU / 4. Every
later beat of the context must be the next position in the order that lies
inside the picture, and the row is closed by a commit beat whose ``y`` is that
row, once every block of the row inside the picture has been written. Several
contexts write their rows in parallel and their beats can be interleaved in
any way.

Positions of the CTU grid outside the picture are never written. The block
inserts a filler block (M = 0, R = 0, so BD bits of zero) for each of them.
The fillers that follow a real block in the order are inserted immediately
after it, before any later beat of any context is processed, and take pages by
the same rule as real blocks. The fillers after the last real block of a row
therefore come before its commit.

Rate
~~~~

The units behind the write port keep up with one beat per clock except where
the banks cannot take the words that the beats produce, because each bank
takes one word per clock. The data words of a picture go to its current
bank, and its address and trailer words go to the first bank of its chain,
so while a picture is written into its first bank that bank takes both.
Pictures written at the same time are in separate banks.

The rate that the banks allow for a run of N beats is N / max(N, W), where W
is the largest number of words that the run writes into one bank (data words,
row padding, address words and trailers). For full-range blocks it is:

.. list-table::
   :header-rows: 1

   * - Depth
     - Block size
     - First bank (data and table words)
     - Later banks (data words)
   * - 8 bit
     - 136 bits
     - 0.906 beats per clock
     - 0.941 beats per clock
   * - 10 bit
     - 170 bits
     - 0.730 beats per clock
     - 0.753 beats per clock

In the first bank every group of 24 blocks also brings one address word, so
the rate is 24 / (24 * 136 / 128 + 1) at 8 bits and 24 / (24 * 170 / 128 + 1)
at 10 bits. In a later bank it is 128 / 136 and 128 / 170. The padding and the
trailer of a CTU row add at most two words per row, which these figures leave
out.

With no read traffic, every bank awake in time, no pool stall and the
configuration error clear, N beats offered back to back are accepted within
max(N, W) + 32 clocks. The margin covers the clocks before the first words of
the run reach their bank.

Write errors
~~~~~~~~~~~~

A beat that breaks the rules is dropped and flagged. The context keeps its
state and waits for the position it expected. The error record (ERR_INFO and
ERR_POS) holds the dropped beat's own slot, context, plane, x and y fields,
also for a commit. For the row-start check a row is committed from the clock
its commit beat is accepted, whether or not the commit has been reported yet,
and a row that another context has open is refused as well. A CTU row is
therefore started at most once between the ALLOC and the RELEASE of its slot,
which the chain bound below relies on.

.. list-table::
   :header-rows: 1

   * - Case
     - Flag
   * - Beat or commit for a slot that is not ALLOCATED when it reaches the packer, including beats accepted before a release of their slot
     - write slot error
   * - Block at another position than the context's next one, row start for a row that is committed or open in another context, block other than a row start for a context with no open row
     - write order error
   * - Commit before the row is complete, or with another row than the open one, or for a context with no open row
     - write order error
   * - Beat or commit with a context number at or above NumCtx (checked after the slot)
     - write order error

Compressed layout
-----------------

The layout below is produced bit for bit by the reference model.

Block
~~~~~

M is the minimum of the 16 samples at the configured bit depth BD. R is 0
when the maximum equals the minimum, otherwise the bit width of maximum minus
minimum, so R is at most BD. A block is stored as M (BD bits) followed by the
16 deltas (sample minus M) of R bits each, in sample order. Its size is
BD + 16 R bits, from 8 to 170. Blocks over 128 bits are larger than the raw
block and are stored this way all the same.

Stream
~~~~~~

Every field is written least significant bit first. Bit 0 of a word is the
first bit of the word. Each context packs its own row into consecutive words
of its open page. A new row starts at the next word boundary of the context's
open page.

Pages
~~~~~

A context takes a new page from its picture's current bank before it places a
block (real or filler) at bit position p of its open page when one of these
holds:

* the context has no open page,
* its open page belongs to another slot,
* p + size > 32,768.

In the third case, when p < 32,768, the block is split. Its first
32,768 - p bits end the old page and the rest starts at bit 0 of the new page.
In every other case the block starts at bit 0 of the new page, and a context
that moves to another picture abandons the rest of its open page. Pages are
taken in the order the beats (and their fillers) are processed.

The first bank of a picture holds the address table in pages 0 to T - 1 (T
below), so its data pages start at page T. Each take gives the next page of
the picture's current bank. When that bank is full, the next bank of the chain
is used from page 0. Word w of page P is stored at bank word address
P * 256 + w.

Bit address
~~~~~~~~~~~

A bit address is 32 bits and chain-logical: the index of the bank within the
picture's chain (at most 8 banks) times 2^OffsetBits, plus the bit offset
within that bank (page * 32,768 + bit within the page). Upper bits are zero.
Physical bank numbers never appear in stored data.

Address table
~~~~~~~~~~~~~

With W CTUs across, H CTU rows, and G groups per CTU (1, 4 or 16 for CTU 16,
32 or 64), each CTU row has W * G group words followed by one trailer word, so
a row has RW = W * G + 1 table words. The table word of group (row, col, unit)
is row * RW + col * G + unit, and the trailer of row r is r * RW + W * G. The
table has H * RW words in T = ceil(H * RW / 256) pages, stored at word address
equal to the table index in the first bank of the chain.

.. list-table:: Address word
   :header-rows: 1

   * - Bits
     - Field
   * - [31:0]
     - bit address of the group's first block
   * - [32+4j+3 : 32+4j]
     - R of block j of the group, j = 0 to 23

The address word is written after the group's 24th block. The trailer word is
written at the commit: its bits [31:0] are the bit address just past the
row's last block (real or filler) as it was placed, and its R fields are zero.
When that block was split across two pages, this address is in the new page
(the new page's start plus the bits placed there). Otherwise it is the last
block's start address plus its size, so a block that ends exactly at a page
end gives the end of that page.

Block i of a group starts at i * BD + 16 * (R_0 + ... + R_(i-1)) bits after
the group's start in the stream. A group is at most 4,080 bits, so it crosses
at most one page boundary. Let o be the page offset of the group's start. Block
i lies wholly in the group's first page when o + offset(i) + size(i) is at most
32,768. Otherwise the stream continues at bit 0 of the page holding the
successor word's address (the next group word, or the trailer), and a bit at
distance d past the first page's end is at offset d of that page. A block
occupies one to three words, which can be in two pages of two banks.

Commit
~~~~~~

A commit beat pads the context's partial word with zeros to the word boundary
and writes it (when it holds any bit of the row), and writes the trailer word.
The row is reported committed only after every data and table write of the
row has been issued to its bank. The next row of the context starts at a new
word.

Committed rows and watermark
----------------------------

Rows can be committed in any order. The block keeps one committed bit per CTU
row per slot. The watermark of a slot is the number of leading CTU rows that
are all committed. It advances over set bits by at most one row per clock
after a commit. A picture is complete when its watermark equals H.

Read ports
----------

.. list-table:: ``pdl_rd_req_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``slot``
     - 4
     - picture slot
   * - ``plane``
     - 2
     - 0 luma, 1 Cb, 2 Cr
   * - ``x``, ``y``
     - 10 each
     - block column and row within the plane, in 4-sample units

.. list-table:: ``pdl_rd_rsp_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``err``
     - 1
     - 1 for an error response (samples are zero)
   * - ``samples``
     - 16 x 10
     - samples in raster order, sample 0 in the lowest 10 bits, upper bits zero for 8-bit content

Each port answers every accepted request exactly once, in the order the port
accepted them, with up to 32 requests in flight. A response carries the
samples last written at that position of that slot.

A request is checked when it is accepted, and a port accepts a request only in
the clock it can be checked:

* A request for a slot that is not ALLOCATED, or for a block outside the
  picture (x or y beyond the plane's size in blocks, or plane 3), is accepted
  and answered with an error response in its place.
* A request whose CTU row is at or beyond the slot's watermark is held: the
  port keeps ``rd_req_ready_o`` low until the watermark passes the row. The
  requests behind it on that port wait too. If the slot leaves ALLOCATED while
  the request is held, it is then accepted and answered with an error
  response.
* Other requests are accepted while the port has fewer than 32 in flight.
  A port with nothing in flight raises ready for a request only in the clock
  its lookup bank takes it.

A hit that is the oldest outstanding request of its port when accepted is
answered within 8 clocks of its acceptance.

Banks
-----

Access
~~~~~~

.. list-table:: ``pdl_bank_req_t`` (fields from most to least significant)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``en``
     - 1
     - access in this clock
   * - ``we``
     - 1
     - 1 for a write, 0 for a read
   * - ``addr``
     - 18
     - word address within the bank
   * - ``wdata``
     - 128
     - write data, bit 0 is the first bit of the word

Each bank takes at most one access per clock on ``bank_req_o[b]``: en = 1 and
we = 1 writes ``wdata`` at ``addr``, en = 1 and we = 0 reads ``addr`` and the
bank returns the word on ``bank_rdata_i[b]`` exactly two clocks later. The
small build uses address bits [14:0] and keeps the rest zero. The block
accesses a bank only while its power request and acknowledge are both high.

Issue and commit bounds
~~~~~~~~~~~~~~~~~~~~~~~

Word writes and word reads wait in the bank scheduler until their bank can
take them. Reads of a bank go ahead of its writes, except for writes that are
urgent: writes older than the age limit, writes of a context with a commit
waiting, and the writes of a bank or of a scheduler that has reached its drain
mark. Urgent writes leave oldest first, one per clock over all banks. Writes
to different addresses can reach one bank in any order. A full queue of one
bank never holds back writes to other banks.

A read is old once RdAgeLimit clocks have passed since the scheduler accepted
it. While a bank has an old read waiting, that bank's old reads and its urgent
writes take turns. A bank whose read went on its turn gets no turn in the next
clock, so its urgent writes can go then. Reads of one bank leave in the order
the bank received them.

The bounds below use these constants. All but the last two are the same in
both builds.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - PipeBeats
     - 10
     - beats the write path holds between the write port and the packer output queue
   * - PackOutDepth
     - 8
     - words in the packer output queue
   * - StageDepth
     - 4
     - words in the scheduler's write staging
   * - PoolDepth
     - 16
     - words in the scheduler's write pool, shared by all banks
   * - AgeLimit
     - 64
     - clocks from its acceptance by the scheduler after which a write goes ahead of reads
   * - RdAgeLimit
     - 16
     - clocks from its acceptance by the scheduler after which a read takes turns with urgent writes
   * - RdQueueDepth
     - 8
     - word reads queued per bank
   * - NumRdLanes
     - 4 small, 8 large
     - read lanes into the scheduler, two per lookup bank (table words and data words)
   * - NumBanks
     - 28 small, 32 large
     - banks

The bounds hold while every bank that holds or receives a write is on (power
request and acknowledge high), no page take waits for a bank, and the
configuration error is clear. Each filler block that the packer inserts after
a beat accepted before the one measured adds one clock. Times are counted in
clocks from the clock edge that accepts the beat on the write port.

* Every word written for a beat reaches ``bank_req_o`` within T_write =
  40 + 3 * PipeBeats + PackOutDepth + 2 * (StageDepth + PoolDepth) + AgeLimit
  clocks (182 in both builds).
* A write held while its bank was off, for any time, leaves within
  2 * (StageDepth + PoolDepth) + 2 clocks of the clock its bank turns on,
  once it has waited AgeLimit clocks, provided every other bank that holds a
  write is on.
* A commit beat is reported, that is its row's committed bit is set, within
  T_commit = 40 + 3 * PipeBeats + PackOutDepth + 2 * (StageDepth + PoolDepth)
  + NumCtx clocks (122 small, 126 large). This holds when the context's
  previous commit has been reported and the context sends no further beat
  before the report, whatever the other contexts write and read, including
  reads that keep another bank busy while its writes fill the write pool.

* Every word read that the read cache's locator or decompressor lanes hand to
  the bank scheduler is on ``bank_req_o`` within T_read = RdAgeLimit +
  (2 * NumRdLanes + RdQueueDepth) * (NumBanks + 1) + 2 clocks of the clock the
  scheduler accepts it, and its word is back at the lane 4 clocks after the
  access, so within T_read + 4 clocks (486 small, 814 large). This holds
  whatever the writes do, including writes at the full rate of the write port
  into the bank being read, while that bank is on.

The factor 2 on StageDepth and PoolDepth in the write bounds is the share of
clocks that old reads may take from a bank. T_read is a worst case in which
every bank has old reads for one return lane. The read lanes are inside the
block, so the read bound is checked at the scheduler's lanes by the
testbench.

Writes to an address are never reordered with reads of it, because a row's
blocks are read only after its commit has been reported.

Power handshake
~~~~~~~~~~~~~~~

Each bank has a four-phase handshake. The block raises ``bank_pwr_req_o[b]``
only while the acknowledge is low, and lowers it only after the acknowledge has
risen. The bank raises the acknowledge when it is powered and its contents can
be used, and lowers it after the request falls, once it is off. Contents are
lost while a bank is off. A bank returns to the free pool only when its
request and acknowledge are both low. Reset lowers every request at once, and
a bank may still be raising or lowering its acknowledge when reset ends.

Pool and chains
~~~~~~~~~~~~~~~

The block keeps a free pool and hands out the lowest-numbered free bank. A
bank belongs to at most one picture. Each slot has a chain of up to 8 banks.
Allocating a picture takes its first bank from the pool and raises its power
request at once. Software must allocate a picture at least WAKE_LATENCY clocks
before its first write.

While a picture is written, when the free pages of its current bank fall to
the wake threshold or below, the next bank is taken from the pool and powered,
so it is awake when the current bank fills. The threshold in pages is

   ceil((WAKE_LATENCY * FILL_RATE + D * 128) / 32,768) + NumCtx + 1

and is shown in WAKE_THRESHOLD. FILL_RATE covers the words that the bank
takes while the next one wakes. D is the run-ahead, the largest number of
words that can wait for one bank between the packer and the bank port. The
packer has placed their bits in pages already, so it can be D words ahead of
the bank. Every word in the packer output queue, the staging queue and the
write pool (see Write issue and commit bounds) can be for the bank that is
being filled, so

   D = PackOutDepth + StageDepth + PoolDepth = 8 + 4 + 16 = 28 words

in both builds. The NumCtx + 1 pages cover the other contexts, each of which
can take a page just after the crossing and leave it almost empty.

When the threshold is not smaller than the data pages of a picture's first
bank (bank pages minus T), when the sequence geometry is beyond the build, or
when its chain bound (below) is over 8 banks, the configuration error is
flagged and ``wr_ready_o`` is held low until the configuration is corrected.
No beat is lost.

A page take whose bank has not acknowledged stalls the writer and counts one
late wake. A page take that needs a bank while the pool is empty stalls the
writer and flags pool empty. Writing resumes by itself when the bank wakes or
a bank is freed. A bank taken ahead for a picture that completes without
using it is powered down, once its acknowledge has risen, and returned to the
pool.

Chain bound
~~~~~~~~~~~

The banks a picture can need follow from the geometry registers (SEQ_CFG.CTU,
SEQ_CFG.BD10, PIC_SIZE.WIDTH and PIC_SIZE.HEIGHT). With W, G, H and T as in
the address table and BD the sample depth, the picture needs at most

   P = T + H * ceil(W * G * 408 * BD / 32,768) pages

and at most ceil(P / bank pages) banks, its chain bound. A group of 24
full-range blocks is 408 * BD bits, and a row holds W * G groups. The bound
holds for every picture for these reasons:

* A filler is BD bits, less than any real block.
* A row is started once, and a context takes a fresh page (no open page, or
  an open page of another slot) only at a row start. Every other take follows
  a page that the context filled to its last bit, because blocks are split
  across pages.
* The pages a context takes between two fresh takes hold consecutive rows
  with nothing between them but the padding of each commit to a word, so
  they are at most the sum of ceil(row bits / 32,768) over those rows.

Summed over the picture, this covers the partial page at the end of every
row, every page abandoned when a context moves to another picture or is
cleared, and the padding. The block takes no further bank for a slot, ahead
of time or at a page take, once its chain holds the chain bound. When P is
more than 8 times the bank pages, the configuration error is flagged.

The bound is largest for the largest picture, so every geometry within a
build's maximum is covered by the table below. On both builds a chain bound
over 8 banks is therefore reached only by a geometry beyond the build, which
also sets GEOM_ERR (for example 1920x2176 at CTU 16 on the small build, with
P = 1,697). The 28 banks of the small build hold four pictures at the bound.

.. list-table:: Chain bound at the largest picture
   :header-rows: 1

   * - Build and depth
     - CTU
     - W * G, H
     - Pages per row
     - T
     - P
     - Banks
   * - small, 8 bit
     - 16
     - 120, 68
     - 12
     - 33
     - 849
     - 7
   * - small, 8 bit
     - 32
     - 240, 34
     - 24
     - 33
     - 849
     - 7
   * - small, 8 bit
     - 64
     - 480, 17
     - 48
     - 32
     - 848
     - 7
   * - large, 10 bit
     - 16
     - 240, 136
     - 30
     - 129
     - 4,209
     - 5
   * - large, 10 bit
     - 32
     - 480, 68
     - 60
     - 128
     - 4,208
     - 5
   * - large, 10 bit
     - 64
     - 960, 34
     - 120
     - 128
     - 4,208
     - 5
   * - large, 8 bit
     - 16, 32, 64
     - as above
     - 24, 48, 96
     - 129, 128, 128
     - 3,393, 3,392, 3,392
     - 4

Registers
---------

.. include:: registers.rst
   :start-line: 3

Picture lifecycle
-----------------

A slot is FREE, ALLOCATED or RELEASING. ALLOC makes a FREE slot ALLOCATED with
no committed rows and takes its first bank. RELEASE starts the release of an
ALLOCATED slot, which proceeds in this order:

1. The slot becomes RELEASING. Beats of the slot that were accepted earlier
   and are still inside the block are discarded, and a page take of the slot
   waiting for a bank is cancelled. A discarded beat may or may not be
   flagged as a write slot error, depending on how far it had gone. A beat
   discarded before it reached the packer has no effect on its context, so a
   row start of the released slot does not close the context's open page in
   another slot. A beat accepted after the release is always dropped as a
   write slot error. Every context bound to the slot (open row or open page in it) is
   cleared and then accepts a row start in any ALLOCATED slot. New reads of the
   slot, and reads held at its watermark, get error responses in order.
2. Reads of the slot accepted before the release complete normally. The
   write, cache and locator units each report that they hold no work for the
   slot.
3. The cache and the address-word cache invalidate the slot's entries.
4. The power manager waits until the bank queues of the chain are empty,
   lowers each power request, waits for each acknowledge to fall, and returns
   the banks to the pool.
5. The slot becomes FREE, its RELEASED bit is set and IRQ_STATUS.RELEASED
   rises.

Several slots can be RELEASING at once. They finish in the order of their
RELEASE commands.

Errors and conditions
---------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Flag and counter
   * - Beat or commit for a slot that is not ALLOCATED
     - dropped
     - IRQ_STATUS.WR_SLOT_ERR, ERR_INFO
   * - Beat out of order, beat for a committed row, early commit
     - dropped
     - IRQ_STATUS.WR_ORDER_ERR, ERR_INFO
   * - Threshold too large, geometry beyond the build, or chain bound over 8 banks
     - write port held, nothing dropped
     - IRQ_STATUS.CFG_ERR, GEOMETRY.CFG_ERR
   * - No free bank when one is needed
     - writer stalls
     - IRQ_STATUS.POOL_EMPTY
   * - Bank not awake at a page take
     - writer stalls
     - IRQ_STATUS.LATE_WAKE, CNT_LATE_WAKES
   * - Read of a slot that is not ALLOCATED, or outside the picture
     - error response in order
     - IRQ_STATUS.RD_ERR, ERR_INFO
   * - Read at or beyond the watermark
     - held at its port
     - CNT_HELD_CYCLES
   * - APB: unmapped address, ALLOC of a slot that is not FREE, RELEASE of a slot that is not ALLOCATED, sequence change while a slot is not FREE, CTU code 3
     - PSLVERR, no effect
     - none

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A read request and RELEASE of its slot in the same clock
     - The read is checked against the slot state before the APB write takes effect. It is accepted as a normal read and completes normally.
   * - A read request and ALLOC of its slot in the same clock
     - The read is checked against the slot state before the APB write takes effect. The slot is still FREE, so the read gets an error response.
   * - A read held at the watermark and the commit that passes its row
     - The read is accepted once the watermark register has passed the row, one or more clocks after the commit.
   * - Two ports asking for one block
     - Both are answered with the block. Their lookups are served in either order, and one can merge into the other's miss.
   * - A beat and RELEASE of its slot in the same clock
     - The beat is accepted by the port and discarded. It may or may not be flagged as a write slot error.
   * - A beat and a commit of another context for the same picture
     - Order is free. Each context's layout depends only on the order the beats were accepted.
   * - A row start for a row whose commit beat has been accepted but not yet reported
     - The beat is dropped as a write order error, as for a row whose commit has been reported.
   * - Row starts of two contexts for the same row
     - The first one accepted opens the row. The other is dropped as a write order error while the row is open or committed.
   * - Page takes of two contexts in the same picture
     - Served in beat order. Fillers of a block are served before any later beat.
   * - Two slots that need a bank from the pool in the same clock
     - One bank is handed out per clock, always the lowest-numbered free bank. A slot waiting for its first bank after ALLOC goes before a slot that needs the next bank of its chain, and among slots of one kind the lowest slot number goes first.
   * - ALLOC and a beat for that slot within a few clocks of each other
     - The slot state is checked when the beat reaches the packer, up to six clocks after it was accepted, so the beat may be written or dropped as a write slot error. Software must allocate a picture before its first beat, and in any case the wake latency before it.
   * - A write to CTRL.CACHE_EN during traffic
     - Applies to requests accepted after the write. Lines stay valid.
   * - A write to WAKE_LATENCY or FILL_RATE during traffic
     - The new threshold and configuration error apply once they have settled (see APB transfers). A bank already taken ahead stays in its chain. If the configuration error rises, the write port closes, and beats already accepted are written.
   * - Counter increment and CNT_CTRL clear in the same clock
     - The clear wins.
   * - An IRQ_STATUS write of one and a new event on that bit in the same clock
     - The event wins and the bit stays set.
   * - A RELEASED write of one and the end of that slot's release in the same clock
     - The end of the release wins and the bit stays set.
