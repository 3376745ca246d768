pdl_mc interface specification
==============================

pdl_mc is the motion-compensation fetch and interpolation engine that goes
beside the frame store. It takes one inter-prediction command per prediction
unit (PU) from a decoder core, reads the reference windows as 4x4 blocks
through read ports of the frame store's read-port protocol, runs HEVC's
fractional-sample interpolation and weighted sample prediction (ITU-T H.265,
clauses 8.5.3.3.3 and 8.5.3.3.4) and returns the predicted samples in beats
of up to 8 samples. Motion-vector derivation, residuals and reconstruction
stay with the decoder core. Only 4:2:0 content is supported.

The engine drives any memory that honours the read-port protocol, and the
frame store is its first user.

Builds
------

One top module, ``pdl_mc``, takes one configuration struct
(``pdl_mc_cfg_t`` in ``pdl_mc_pkg``). Three wrappers are built and tested.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Read ports
     - Bit depths
     - Largest picture
     - Output sample width
   * - ``pdl_mc_small``
     - 4
     - 8
     - 1920 x 1088
     - 8
   * - ``pdl_mc_large``
     - 8
     - 8 or 10
     - 3840 x 2176
     - 10
   * - ``pdl_mc_dual``
     - 2
     - 8
     - 1920 x 1088
     - 8

Two ``pdl_mc_dual`` engines can share the four read ports of the small frame
store (see "Engines and decoder cores").

.. list-table:: ``pdl_mc_cfg_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``NumPorts``
     - read ports, even, 2 to 8; ports 0 to NumPorts/2-1 belong to pipe 0 and the rest to pipe 1
   * - ``SampleW``
     - largest bit depth and output sample width, 8 or 10
   * - ``MaxWidth``, ``MaxHeight``
     - largest picture, luma samples
   * - ``PortFifoDepth``
     - answers held per read port, at least 32
   * - ``OutFifoDepth``
     - output beats held per pipe, at least 8
   * - ``OrderDepth``
     - commands accepted and not yet finished
   * - ``JobDepth``
     - jobs queued per pipe

Clock and reset
---------------

The engine has one clock (``clk_i``, 333 MHz) and one active-low asynchronous
reset (``rst_ni``). No port takes a transfer while ``rst_ni`` is low or in
the first clock after it rises: ``cmd_ready_o``, ``rd_req_valid_o``,
``rd_rsp_ready_o``, ``out_valid_o``, ``pslverr_o`` and ``irq_o`` are low, and
an APB access in that time is ignored although ``pready_o`` is high. From the
second clock edge after reset every port works normally (a command also needs
CTRL.ENABLE set). Reset discards every command, fetched block and beat, and
returns the registers to their reset values.

The engine and the memory it reads share one reset. Resetting the engine
while the memory still has answers in flight for it, or the memory alone,
is outside this specification.

Top-level ports
---------------

P is ``Cfg.NumPorts``. The command, beat and read-port types are type
parameters of ``pdl_mc`` (``cmd_t``, ``beat_t``, ``rd_req_t``, ``rd_rsp_t``);
their defaults are ``pdl_mc_cmd_t``, ``pdl_mc_beat10_t`` and the frame store's
``pdl_rd_req_t`` and ``pdl_rd_rsp_t``. The 8-bit wrappers use
``pdl_mc_beat8_t``.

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
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - 1, 1, ``cmd_t``
     - one command per transfer
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - P, P, P x ``rd_req_t``
     - block read requests, one per port and clock
   * - ``rd_rsp_valid_i``, ``rd_rsp_ready_o``, ``rd_rsp_i``
     - in, out, in
     - P, P, P x ``rd_rsp_t``
     - answers, in request order per port
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out, in, out
     - 1, 1, ``beat_t``
     - predicted samples, one beat per transfer
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 requester signals
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 completer signals
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Every valid/ready pair transfers in a clock where both are high. A sender
keeps valid high and its payload unchanged until the transfer.

Commands
--------

.. list-table:: ``pdl_mc_cmd_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 8
     - returned on every beat of the command
   * - ``x``, ``y``
     - 12 each
     - PU position in luma samples
   * - ``w``, ``h``
     - 7 each
     - PU size in luma samples
   * - ``explicit``
     - 1
     - 1 for explicit weighted prediction, 0 for default weighting
   * - ``luma_denom``, ``chroma_denom``
     - 3 each
     - log2 weight denominators, 0 to 7
   * - ``list[0]``, ``list[1]``
     - ``pdl_mc_list_t`` each
     - reference lists L0 and L1

.. list-table:: ``pdl_mc_list_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``pred``
     - 1
     - the list predicts this PU
   * - ``slot``
     - 4
     - picture slot of the reference picture at the memory
   * - ``mv.x``, ``mv.y``
     - 16 each, signed
     - motion vector in quarter luma samples
   * - ``wt[0]``, ``wt[1]``, ``wt[2]``
     - ``pdl_mc_wt_t`` each
     - weighting of luma, Cb and Cr
   * - ``wt[c].weight``
     - 9, signed
     - final weight, -128 to 255
   * - ``wt[c].offset``
     - 12, signed
     - final offset, already scaled to the bit depth

A command is legal when all of these hold, with PIC_WIDTH and PIC_HEIGHT as
they are when the command is accepted:

* ``w`` and ``h`` are multiples of 4 from 4 to 64, and ``w * h`` is at least 32.
* ``x`` and ``y`` are multiples of 4, ``x + w`` is at most PIC_WIDTH and
  ``y + h`` at most PIC_HEIGHT.
* At least one list predicts. Both lists predict only when ``w * h`` is at
  least 64.
* With ``explicit`` set, every weight of a predicting list is at least -128.

Any motion vector is legal. Fields of a list that does not predict, and the
weights when ``explicit`` is clear, are ignored.

``cmd_ready_o`` is low while CTRL.ENABLE is clear, while OrderDepth commands
are unfinished, while the job queues of the pipes have no room for the next
command, and in the access phase of an APB write to BIT_DEPTH, PIC_WIDTH or
PIC_HEIGHT. A command is finished when its last beat has been
taken at the output.

Prediction
----------

Each predicting list gives a luma and two chroma predictions of the PU. The
chroma PU is ``w/2`` x ``h/2`` at (``x/2``, ``y/2``). BD is BIT_DEPTH.

Reference window
~~~~~~~~~~~~~~~~

Let T be 8 for luma and 4 for chroma. The window of a list and plane is
(W + T - 1) x (H + T - 1) samples, where W x H is the PU's size in that plane.
Its origin and fractions are:

.. list-table::
   :header-rows: 1

   * - Plane
     - Origin (ox, oy)
     - Fractions (fx, fy)
   * - luma
     - (x + (mv.x >> 2) - 3, y + (mv.y >> 2) - 3)
     - (mv.x & 3, mv.y & 3)
   * - chroma
     - (x/2 + (mv.x >> 3) - 1, y/2 + (mv.y >> 3) - 1)
     - (mv.x & 7, mv.y & 7)

``>>`` is an arithmetic shift. Window sample (c, r) is the reference
sample at column clamp(ox + c, 0, PW - 1) and row clamp(oy + r, 0, PH - 1)
of the plane, where PW x PH is the plane's size (PIC_WIDTH x PIC_HEIGHT for
luma, half of each for chroma). This is the standard's picture-edge padding,
and it holds for any vector, however far outside the picture.

Interpolation
~~~~~~~~~~~~~

Each output sample runs through a horizontal and a vertical stage. A zero
fraction uses the identity filter.

.. list-table:: Luma taps, k = 0 to 7
   :header-rows: 1

   * - Fraction
     - Taps
   * - 0
     - 0 0 0 64 0 0 0 0
   * - 1
     - -1 4 -10 58 17 -5 1 0
   * - 2
     - -1 4 -11 40 40 -11 4 -1
   * - 3
     - 0 1 -5 17 58 -10 4 -1

.. list-table:: Chroma taps, k = 0 to 3
   :header-rows: 1

   * - Fraction
     - Taps
   * - 0
     - 0 64 0 0
   * - 1
     - -2 58 10 -2
   * - 2
     - -4 54 16 -2
   * - 3
     - -6 46 28 -4
   * - 4
     - -4 36 36 -4
   * - 5
     - -4 28 46 -6
   * - 6
     - -2 16 54 -4
   * - 7
     - -2 10 58 -2

With shift1 = BD - 8, for output (i, j) of a W x H plane PU:

* horizontal, for window rows r = 0 to H + T - 2:
  t(i, r) = (sum over k of tapH(fx, k) * win(i + k, r)) >> shift1;
* vertical: p(i, j) = (sum over k of tapV(fy, k) * t(i, j + k)) >> 6.

t fits 16 bits signed. p is a 17-bit signed predSample (-16,830 to 33,150
at 8 bits and -16,880 to 33,247 at 10 bits at the extremes). For each fraction pair these equal the standard's results:
both fractions zero gives ref << (14 - BD), one zero fraction gives the
one-dimensional result, and two non-zero fractions the two-dimensional one.

Weighted prediction
~~~~~~~~~~~~~~~~~~~

Clip limits a result to 0 .. 2^BD - 1. p0 and p1 are the predSamples of L0
and L1 at one position, p the predSample of the one predicting list, and w,
o the weight and offset of that list and plane.

.. list-table::
   :header-rows: 1

   * - Mode
     - Result
   * - default, one list
     - Clip((p + 2^(13 - BD)) >> (14 - BD))
   * - default, both lists
     - Clip((p0 + p1 + 2^(14 - BD)) >> (15 - BD))
   * - explicit, one list
     - Clip(((p * w + 2^(log2WD - 1)) >> log2WD) + o)
   * - explicit, both lists
     - Clip((p0 * w0 + p1 * w1 + ((o0 + o1 + 1) << log2WD)) >> (log2WD + 1))

log2WD is ``luma_denom + 14 - BD`` for luma and ``chroma_denom + 14 - BD``
for chroma, so it lies between 4 and 13.

Output
------

.. list-table:: ``pdl_mc_beat8_t`` and ``pdl_mc_beat10_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 8
     - the command's id
   * - ``plane``
     - 2
     - 0 luma, 1 Cb, 2 Cr
   * - ``row``
     - 6
     - row within the PU's plane
   * - ``col``
     - 6
     - column of sample 0 within the PU's plane
   * - ``count``
     - 4
     - valid samples, 1 to 8 (0 on the beat of an illegal command)
   * - ``err``
     - 1
     - a block the beat's samples were computed from was answered with an error
   * - ``last``
     - 1
     - last beat of the command
   * - ``status``
     - 2
     - on the last beat: 0 done, 1 read error, 2 illegal command; 0 on other beats
   * - ``samples``
     - 8 x 8 or 8 x 10
     - predicted samples, sample 0 in the lowest bits; samples at and past ``count`` are zero

Beats leave in command order. The beats of a legal command are its luma
rows top to bottom, then its Cb rows, then its Cr rows. Each row is sent in
beats of up to 8 samples from column 0 left to right, so a row of width W
takes ceil(W / 8) beats with ``count`` = min(8, W - ``col``). Beats of two
commands never interleave.

An illegal command is answered with exactly one beat: its id, ``plane``,
``row``, ``col``, ``count`` and ``samples`` zero, ``err`` and ``last`` set and
status 2. Nothing is read for it.

Read errors
~~~~~~~~~~~

A block answered with the error flag is used as a block of zero samples. The
``err`` flag of a beat is set when any block holding a window sample that the
beat's outputs are computed from was answered with an error. For a beat at
(``col``, ``row``) with ``count`` samples these are the window samples in
columns ``col`` to ``col + count + T - 2`` and rows ``row`` to
``row + T - 1``, for each predicting list. The last beat's status is 1 when
any block read for the command was answered with an error. Because beats
leave while later blocks are still being read, beats before the first
flagged one may leave without the flag although the command ends with
status 1. The command still sends all of its beats.

Read ports
----------

The engine is a requester on the read-port protocol of the Pardalote-RFC
interface specification, section "Read ports". It relies on this:

* Each port answers every accepted request exactly once, in the order the
  port accepted them, with an error flag per answer.
* A port may hold ``rd_req_ready_i`` low for any time, for example while a
  read waits for its row to be committed.

The engine in turn:

* requests only blocks inside the reference plane (``x`` below PW / 4 and
  ``y`` below PH / 4, ``plane`` 0 to 2), with the predicting list's slot;
* keeps each request valid and unchanged until the port accepts it;
* has at most 32 requests in flight per port (accepted and not yet answered);
* keeps ``rd_rsp_ready_o`` high from the second clock edge after reset,
  because every request is made only when its answer has room in the
  engine.

For each list and plane, the engine reads the blocks of the clamped window
(block columns clamp(ox, 0, PW - 1) / 4 to clamp(ox + W + T - 2, 0, PW - 1) / 4
and the same for rows), each exactly once, in rows top to bottom and each row
left to right. A pipe reads its commands in command order, and the planes
of a command in the order luma, Cb, Cr. A bi-predicted command reads L0 on
pipe 0's ports and L1 on pipe 1's ports. A uni-predicted command is read whole on one pipe, chosen by
the engine. Within a pipe, the k-th block read since reset goes to the
pipe's port k mod (P / 2), so a port that is held delays later blocks of its
pipe, never reorders them.

Engines and decoder cores
-------------------------

Commands of one engine finish in command order. A read held at the memory
therefore holds every later command of that engine until the memory answers
it, and nothing is lost. The engine must never be given a command behind one
that waits for a row that a later command of the same engine would help
produce. Decoder cores that read each other's pictures while they are being
written must each have their own engine. The read ports of one frame store
can be split among engines built with fewer ports (``pdl_mc_dual``).

Registers
---------

The APB4 port has no wait states (``pready_o`` is high), 12-bit byte
addresses and 32-bit registers. A transfer takes a setup and an access phase.
A write with ``pstrb_i`` other than 4'b1111, a write to a read-only register,
an access to an address not listed, a write of a value outside a register's
range, and a write to BIT_DEPTH, PIC_WIDTH or PIC_HEIGHT while STATUS.IDLE is
clear, are refused. A refused access returns ``pslverr_o`` high in its access
phase and changes nothing; a refused read returns zero. ``pprot_i`` is
ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D43_0100
     - [31:16] 0x4D43, [15:8] major version 1, [7:0] minor version 0
   * - 0x004
     - CONFIG
     - RO
     - build
     - [3:0] NumPorts, [11:8] largest bit depth minus 8 (0 or 2)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE
   * - 0x00C
     - STATUS
     - RO
     - 1
     - [0] IDLE: no command accepted and unfinished
   * - 0x010
     - BIT_DEPTH
     - RW
     - 8
     - [3:0] 8, or 10 on a build whose largest bit depth is 10
   * - 0x014
     - PIC_WIDTH
     - RW
     - MaxWidth
     - [12:0] luma samples, a multiple of 8 from 8 to MaxWidth
   * - 0x018
     - PIC_HEIGHT
     - RW
     - MaxHeight
     - [12:0] luma lines, a multiple of 8 from 8 to MaxHeight
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] CMD_ERR, [1] READ_ERR
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - [0] CMD_ERR, [1] READ_ERR
   * - 0x028
     - FAIL_ID
     - RO, bit 8 W1C
     - 0
     - [7:0] id, [8] VALID, [10:9] status of the first failed command
   * - 0x030
     - CNT_COMMANDS
     - RO
     - 0
     - commands accepted
   * - 0x034
     - CNT_BLOCKS
     - RO
     - 0
     - read requests accepted by the ports
   * - 0x038
     - CNT_READ_ERRORS
     - RO
     - 0
     - answers with the error flag
   * - 0x03C
     - CNT_OUT_HELD
     - RO
     - 0
     - clocks with ``out_valid_o`` high and ``out_ready_i`` low
   * - 0x040
     - CNT_FETCH_WAIT
     - RO
     - 0
     - for each pipe, clocks its filter waited for a block that was not yet answered
   * - 0x044
     - CNT_CLEAR
     - WO
     - 0
     - writing 1 to bit 0 clears every counter

A write to FAIL_ID with bit 8 set clears VALID and keeps the id and status
fields, and a write with bit 8 clear changes nothing; neither is refused.
Writes to IRQ_STATUS clear the bits written as 1, and a bit whose event falls
in the clock of its clear stays set. A read of CNT_CLEAR returns zero. The
range of BIT_DEPTH, PIC_WIDTH and PIC_HEIGHT applies to the whole written
word, so a write with any bit set outside the field is refused.

Rules of the registers:

* CMD_ERR is set when the beat of an illegal command is taken at the output,
  and READ_ERR when the last beat of a command with status 1 is taken.
* FAIL_ID records the id and status of the first command whose last beat is
  taken with a status other than 0 while VALID is clear, and sets VALID.
* ``irq_o`` is high while any bit of IRQ_STATUS and the same bit of
  IRQ_ENABLE are both set. It follows IRQ_STATUS and IRQ_ENABLE with a
  delay of one clock.
* Counters are 32 bits and wrap. An event is counted one clock after it
  happens, so a read in an access phase at clock n returns the events up to
  clock n - 2. A clear written in an access phase at clock n sets every
  counter to zero at the end of clock n, and the events of clocks n - 1 and n
  are lost.
* A register read in an access phase returns the value the register holds
  during that clock, before any write of the same clock.
* A geometry or bit-depth write is taken only while STATUS.IDLE is set in
  its access phase; a command accepted in the setup phase clears IDLE.

Errors and conditions
---------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - Illegal command
     - one beat with status 2, CMD_ERR, FAIL_ID if VALID is clear; counted in CNT_COMMANDS
   * - Block answered with the error flag
     - zero samples, flagged beats, status 1 on the last beat, READ_ERR, FAIL_ID if VALID is clear
   * - Refused register access
     - ``pslverr_o`` high, nothing changes
   * - Read held at the memory
     - the command and every later one wait, nothing is lost
