Formal verification
===================

We prove with SymbiYosys at small sizes what simulation misses most easily.
Yosys reads the RTL with ``read_slang`` and ``-D SYNTHESIS``, so the design's
own assertions are left out, and every property is a clocked assertion of one
expression over helper state in a harness. A harness can also run in
Verilator with random stimulus, where the same properties are checked as
concurrent SVA. ``make -C formal`` runs the proofs that have converged. A proof
that is undecided or times out fails its target.

Read cache
----------

The harness ``pdl_rc_formal`` instantiates pdl_rc with the configuration
below. Parameters that the RTL does not let us shrink keep their build values.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Harness
     - Note
   * - Read ports
     - 2
     -
   * - Lookup banks
     - 1
     - the per-port write arbiter over several banks is not in the proof
   * - Sets per lookup bank
     - 2
     -
   * - Ways
     - 4
     - pdl_rc_bank supports four ways only
   * - MSHRs per lookup bank
     - 2
     - MSHR ids stay 3 bits wide, as in the package
   * - Reorder buffer per port
     - 2
     -
   * - Output queue, bank write queues, install buffer
     - 4 each
     - fixed in the RTL
   * - Samples per line
     - 16 x 10 bits
     - only the tag bits of sample 0 are observed

The environment is free within these rules:

- Slot 0 is ALLOCATED with every CTU row committed, and there is no
  invalidation, so no request is held or answered with an error.
- A request reads luma block (x, 0) of slot 0, with x a free 3-bit tag. Five of
  the eight blocks map to one set, so evictions are reached.
- A request is held until it is accepted. A response is taken at the latest
  two clocks after it is first offered, and a miss likewise.
- A refill answers an open miss of its lane at the latest four clocks after the
  miss handshake, one refill per clock, and carries the tag of the missed block
  in sample 0.
- The cache enable can change in any clock.
- Reset is asserted in the first clock only.

Per port, the harness keeps the tags of the accepted and unanswered requests in
acceptance order. Their count is the accepted requests minus the responses. The
properties are:

- ``p_rsp_in_order``: a response comes only while the count is not zero, is not
  an error, and carries the tag of the oldest unanswered request. Together
  with progress this gives exactly-once, in-order responses.
- ``p_port_limit``: the count never passes the reorder depth, and no request is
  accepted that would make it pass.
- ``p_progress``: while a port has requests in flight, its oldest request is
  answered within 40 clocks of becoming the oldest.

Cover statements reach a park (step 8), a retry (step 7) and a clock in which
both ports answer with two requests in flight (step 12).

.. list-table::
   :header-rows: 1

   * - Property
     - Task and engine
     - Depth
     - Result
     - Run time
   * - ``p_port_limit``
     - ``prove_limit``, abc pdr
     - unbounded
     - proved in 9 s before the install buffer was added; undecided after 10 minutes on the current RTL, so the task moved to ``rc-open``
     - over 10 min
   * - all three
     - ``bmc``, abc bmc3
     - 16 steps
     - no counterexample
     - 30 s
   * - covers
     - ``cover``, smtbmc yices
     - 20 steps
     - all reached
     - 7 s
   * - ``p_rsp_in_order``
     - ``prove_order``, abc pdr
     - unbounded
     - undecided, stopped at frame 11
     - 29 min
   * - ``p_progress``
     - ``prove_progress``, abc pdr
     - unbounded
     - undecided, stopped at frame 24
     - 35 min

``make -C formal rc`` runs the bmc and cover rows and the simulation. The
three unbounded proofs are kept out of it and run by ``make -C formal
rc-open``, which fails on the time limit of one hour each. Until one of them converges,
order is proved for the first 16 steps after reset only, and progress is
checked only in simulation, because a wait of 40 clocks is beyond the bmc
depth. The undecided runs were made on a machine shared with other jobs.

We checked that the properties can fail by running two deliberate test bugs on
copies in the build folder, never in the product:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Caught by
   * - The reorder RAM is read at the entry after the head
     - ``p_rsp_in_order`` at step 14 (bmc3), and ``a_rsp_in_order`` in simulation
   * - The progress bound is cut to 4 clocks
     - ``p_progress`` at step 8 (bmc3)

``make -C formal rc-sim`` builds the harness with ``tb_pdl_rc_formal`` and runs
200,000 clocks at seed 7101. Every port offers random tags, responses and misses
are taken at random within the rules above, refills come back in random order,
the cache enable toggles, and reset is applied in mid-traffic every 40,000
clocks. The assumptions are checked as assertions there, so stimulus that
breaks them fails the run. A watchdog fails the run when a port with requests
in flight sees no response for 2,000 clocks. In that run the oldest request of
a port waited 33 clocks at most, against the bound of 40.

The proof leaves out the invalidation walk, release of a slot, watermark holds,
error responses, reset in mid-traffic (simulation only), more than one lookup
bank, and the build sizes.
