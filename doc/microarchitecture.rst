Microarchitecture notes
=======================

These notes describe how the units of ``pdl_rfc`` divide the work and what
passes between them. The ports and registers seen by a user are in the
interface specification. Unit ports are fixed by the instances in
``rtl/pdl_rfc.sv`` and the types in ``rtl/pdl_pkg.sv``.

Units
-----

.. code-block:: text

             write port                                    read ports
                 |                                             |
            +----v----+     +-----------+  page take   +-------v--------+
            | pdl_cmp |---->| pdl_pack  |------------->| pdl_rc         |
            +---------+     | per-ctx   |   pdl_pwr    | ingress, ROBs, |
                            | state     |              | tags, data,    |
                            +-----+-----+              | MSHRs          |
                   data and table |                   +---+--------^---+
                   word writes    |              miss     |        | refill
                            +-----v----------------+  +---v----+ +-+--------+
   APB --> pdl_regs         |       pdl_bsch       |<-| pdl_loc| | pdl_dcmp |
   irq <-- table, counters, | per-bank queues,     |  | AW     | | gather,  |
           watermarks       | drain mark, returns  |->| cache, |->| shift,   |
                            +-----+----------------+  | resolve| | expand   |
   pdl_pwr: pool, chains,         |                   +--------+ +----------+
   thresholds, req/ack ---------->| bank interfaces

Write path
----------

``pdl_cmp`` is a five-stage pipeline with one global stall: mask to the bit
depth, min and max trees, range width and deltas, one delta layout per R, and
placement of M and the deltas. Commit beats pass through it in order. Its
``hold_i`` input closes the write port while the configuration error is set.

The stall chain runs from the packer's output queue and the power manager's
take queue back through every packer stage and every compressor stage, about
twelve gate levels. We end it at a one-beat skid register in front of stage A
rather than at ``wr_ready_o``. The port's ready is then ``run_q``, the
configuration error and the skid's valid bit, all flops. A beat accepted while
stage A is stalled waits in the skid register, the port closes for the next
clock, and stage A takes the skid beat ahead of the port. Beats arrive at
stage A without a gap, so the rate stays one per clock.

Every beat in the compressor, the skid register included, carries a live bit
that is set once its slot has been ALLOCATED while the beat was there. A live
beat whose slot is no longer ALLOCATED is discarded at the next clock edge.
The compressor therefore reports no busy slots to the release sequencer. The
sequencer looks at the packer's idle report no earlier than the clock after
the slot left ALLOCATED, when the compressor no longer holds a live beat of
the slot, and the beat that leaves stage E in the first clock is counted by
the packer's own input.

``pdl_pack`` keeps every context's packing state in flops and runs one shared
datapath. A sequencer expands each beat into the beat itself and the fillers
that follow it, and decides page takes in that order. Page numbers come back
from ``pdl_pwr`` through an in-order response queue, so several takes can be
outstanding. Completed words leave through an output queue on two write lanes.

The sequencer checks a row start against three sources:

* the committed bit from ``pdl_regs``, read when the beat enters the
  sequencer and set afterwards by any commit report for the same row while
  the beat waits there, because the register read does not yet see a report
  made in the clock of the read;
* the open row of every context;
* a record per context of the commits it has accepted and not yet reported,
  two entries each. An entry is cleared by the matching report or when its
  slot leaves ALLOCATED.

A context cannot hold a third unreported commit. The first one waits in
stage 4 for its writes to issue, a second one stalls stage 4 behind it, and a
row has at least 24 steps, more than the three stages behind stage 4 can hold.

Page takes
~~~~~~~~~~

``pdl_pack`` sends ``{slot, ctx}`` on ``take_valid_o``/``take_ready_i`` at most
once per clock. ``pdl_pwr`` answers every take in request order on
``take_rsp_valid_o`` with ``{cancel, chain, bank, page}``, at least one clock
later and without backpressure. It holds back an answer while the page's bank
is not awake (late wake) or while a bank is needed and the pool is empty. A
take of a slot that is no longer ALLOCATED is answered at once with
``cancel`` set, and the packer drops its beat.

``pdl_pwr_thresh`` computes the chain bound of the geometry in two more
register stages: the pages of a full-range row (a constant multiply by 3,264
or 4,080 and a round-up to pages), then those times the CTU rows plus the
table pages. A slot grows its chain only below the bound, so a bank is never
taken ahead for a picture that cannot use it, and an assertion checks that no
take ever needs a bank past the bound.

Bank scheduler
--------------

``pdl_bsch`` takes two write lanes from the packer, with one ready for both,
and ``2 * NumLookupBanks`` read lanes. Read lanes 0 to L - 1 carry table reads
of ``pdl_loc`` and lanes L to 2L - 1 carry data reads whose words go to the
``pdl_dcmp`` lane of the same lookup bank. Each read lane has its own return
lane, which takes at most one word per clock. Words of one lane can come back
in any order across banks and carry the request's tag.

Each bank issues at most one access per clock. Reads go first, oldest first,
until the bank's write queue reaches the drain watermark, and then writes go
first until it falls to the low mark. A write older than the age limit, or one
of a context with a commit waiting, goes ahead of reads. ``ctx_wr_pending_o``
tells the packer when a context has no write left to issue, which is when its
commit may be reported.

Release handshakes
------------------

``pdl_regs`` runs the release of one slot at a time, in command order. It
waits for ``pdl_pack``, ``pdl_rc`` and ``pdl_loc`` to report the slot idle,
then raises ``inval_valid_o`` with the slot and holds it until it has seen
``inval_done`` from both ``pdl_rc`` and ``pdl_loc``. Each of them pulses its
done exactly once per request, while ``inval_valid`` is high (the first clock
is allowed, and both may answer in the same clock). ``inval_valid_o`` falls in
the clock after the later done, and a new request starts no earlier than one
clock later. The power manager then drains and powers down the chain and
answers ``release_done``.
