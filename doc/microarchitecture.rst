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

``pdl_pwr_thresh`` computes the chain bound of the geometry in three register
stages: the pages of a full-range row (a constant multiply by 3,264 or 4,080
and a round-up to pages), then those times the CTU rows plus the table pages,
then the bank count and the configuration error. The row count and table
pages are registered alongside the row pages, so a geometry change never
combines two geometries. A slot grows its chain only below the bound, so a
bank is never taken ahead for a picture that cannot use it, and an assertion
checks that no take ever needs a bank past the bound.

The wake threshold has three register stages of its own: the product of
WAKE_LATENCY and FILL_RATE, the threshold in pages, and then the prefetch page
and the configuration error. Its run-ahead term comes from
``run_ahead_words`` in ``pdl_pkg``, the packer output queue plus
``WriteStageDepth`` and ``WritePoolDepth``, which ``pdl_rfc`` also passes to
``pdl_bsch`` as its StageDepth and PoolDepth. The threshold resets to zero,
so no false configuration error is raised while the stages fill after reset.
The interface specification gives the resulting delays as seen over APB.

Bank scheduler
--------------

``pdl_bsch`` takes two write lanes from the packer, with one ready for both,
and ``2 * NumLookupBanks`` read lanes. Read lanes 0 to L - 1 carry table reads
of ``pdl_loc`` and lanes L to 2L - 1 carry data reads whose words go to the
``pdl_dcmp`` lane of the same lookup bank. Each read lane has its own return
lane, which takes at most one word per clock. Words of one lane can come back
in any order across banks and carry the request's tag.

Each bank issues at most one access per clock, and every read return lane
takes at most one bank per clock.

Writes
~~~~~~

Accepted words enter a staging queue of StageDepth (4) words in flops, and one
per clock moves on into the write pool whatever its bank, so the staging queue
waits only for a free pool entry. ``wr_ready_o`` is high while the staging
queue has room for two words, which is a function of its registered count.

The pool holds PoolDepth (16) words for all banks. Their data sits in one
``pdl_ram_1r1w``, with one write a clock from the staging queue and one read a
clock for the write being issued. Bank, address, context and age of each entry
are in flops, with an age matrix that records which entries arrived earlier.
Ages count from acceptance and saturate at AgeLimit (64), so a write that has
waited behind reads or a late wake stays old.

A pool entry is urgent when it is old, when its context has
``commit_pending_i`` set (in that same clock), when its bank holds DrainMark (6)
or more entries (until it falls to LowMark, 2), or when the pool holds 14 or
more entries. Each clock one entry is issued: the oldest urgent entry of a bank
that is on and has no read turn (below), and when there is none, the oldest
entry of a bank that is on and takes no read in that clock. The data is read from the RAM in the issue clock
and is on the bank port in the next clock, together with the bank's access
register.

Writes of one bank can leave in any order. This is safe because the packer
writes every word address once between a picture's allocation and its
release, and a bank is drained before it is released.

Reads
~~~~~

Each bank has a read queue of RdQueueDepth (8) entries fed from the read lanes
one request a clock. The head of a bank's queue asks for its return lane. A bank
without urgent writes asks at normal priority. A bank with urgent writes asks
at low priority, after the pool has chosen its write, and only for a lane that
no bank asks for at normal priority. So a bank whose read loses its lane can
still issue a write in that clock, and a bank whose urgent write loses the pool
choice can still read. The low-priority requests take the pool's urgent choice
(the oldest urgent write of a powered bank), not its final pick. The two are
the same whenever a bank with urgent writes could lose, and the urgent choice
depends on registered state only, so the low-priority grants do not wait for
the normal read grants. Read data comes back two clocks after the access and is
carried to its lane through two multiplexer stages.

Reads have ages as writes do. Each lane skid entry and each bank queue entry
counts the clocks since the scheduler accepted the read and stops at
RdAgeLimit (16). The bank queue keeps its ages in flops beside the queue, with
pointers of its own. A bank is old when its queue holds an old read or a lane
skid has an old read for it at its head, which lets a full queue drain for a
read that waits outside it. Old banks take turns on the return lanes. Per lane,
a round-robin arbiter picks one old bank whose head read is for that lane and
which has no turn in this clock, and the pick is registered as the lane's turn
for the next clock. In that clock the turn bank's head read takes the lane
ahead of every other request, no other bank asks for the lane, and the pool
leaves that bank's writes out of both of its choices. A turn whose bank no
longer asks for that lane (its head read left by another path) is dropped. A
bank never has turns in two clocks in a row, so old reads and urgent writes of
a bank alternate, and a turn read never loses its lane, so a turn never
leaves its bank idle. Everything that decides a turn is registered. In the
clock of the turn it masks request vectors that the arbiters and the pool
already read and adds one OR to each lane grant, so the issue path grows by
about one gate. No synthesis has been run on this change yet.

The pool's pick does not wait for the urgency mask of the read requests either.
While an urgent write of a powered bank without a turn waits, the pick is the
urgent choice. When none waits, every powered bank with urgent writes has a
turn, whose lane no other bank asks for, so the masked requests equal the
unmasked ones. Each normal lane arbiter therefore also grants the
unmasked requests on trial, against the same round-robin state, and the pool
takes the banks that read from these trial grants. An assertion checks that
the trial grants equal the real ones whenever every powered bank with urgent
writes has a turn. The arbiters find the lowest request after the last winner with a
log-depth prefix OR, for the masked and the plain request vector side by
side, because a linear chain over 28 or 32 banks does not fit the clock.

``ctx_wr_pending_o`` tells the packer when a context has no write left to
issue, which is when its commit may be reported. A write counts until the
clock it is on its bank port.

Bounds
~~~~~~

An entry becomes urgent at most AgeLimit clocks after its acceptance, and an
urgent entry of a bank that is on waits only for older urgent entries, which
are fewer than PoolDepth, and for the read turns of its bank, which take at
most every other clock. The staging queue moves one word a clock whenever the
pool is not full, and a full pool issues at least one word in two clocks. A
word in the scheduler is therefore on its bank port within
2 * StageDepth + AgeLimit + 2 * PoolDepth + 2 clocks while its bank is on. A
context's words are urgent from the clock its commit waits, so its commit
waits only for the words ahead of its own in the write path and the read
turns of their banks.

A read becomes old at most RdAgeLimit clocks after its acceptance. From then
on its bank, or the bank of the read ahead of it in its lane skid, which is
older, is old until the read issues. An old bank gets a turn on the lane of
its head read within NumBanks clocks, because the lane's arbiter grants one
bank a clock in round-robin order, and the turn read issues in the next
clock. Each turn removes one read from the queue. The read ahead of it in the
skid enters its queue within NumRdLanes of these removals, because the queue
takes its lanes in round-robin order, then the read itself does, and then at
most RdQueueDepth reads leave its queue, so it is on its bank port within
RdAgeLimit + (2 * NumRdLanes + RdQueueDepth) * (NumBanks + 1) + 2 clocks. The
interface specification gives the resulting bounds.

Known limits
~~~~~~~~~~~~

* The read bound is a worst case for every bank holding old reads for one
  return lane. The turn arbiter is round-robin over all banks rather than
  oldest first, so a read can wait for a turn behind banks whose reads are
  younger.
* While a bank has old reads, its urgent writes get at most every other
  clock, so the write and commit bounds count twice the words of the staging
  queue and the pool.
* A bank whose head read loses its return lane does not issue a later read of
  its queue that is for another lane.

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
