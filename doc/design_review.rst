Design review
=============

The architecture was reviewed before design work began, by working concrete
cases through it. A second set of cases was raised later against the same
architecture. Each row gives the failing case, its severity, the change made
or the reason for none, and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The queue reserve is never charged. A queue far below its reserve
       loses a packet to the shared pool.
     - high
     - Two views. The egress view charges the queue reserve, then shared,
       with its own shared use count.
     - ``test_top_accounting`` (``both_views``, ``reserve_beside_threshold``)
   * - DR2
     - A lossless group that drains to zero stays in XOFF when its threshold
       is at or below the XON offset, because the clear level is below zero.
     - high
     - XOFF clears when headroom use is zero and shared use is zero or below
       the clamped XON level.
     - ``test_top_pfc`` (``empty_group``), bv_pfc checker
   * - DR3
     - Input skid registers regroup operations into other batches under
       backpressure, so the model and the RTL disagree.
     - high
     - No input skids. A lane's ready is a registered credit flag, and an
       accepted operation enters S0 at its accepting edge.
     - ``test_top_random`` (ready toggled on every output), the S0 to S3
       distance in the bv_commit checker, ``make formal`` (``bv_top_lanes``)
   * - DR4
     - The EWMA is read one batch stale.
     - medium
     - Read and update in the same stage, so each batch sees every earlier
       batch.
     - ``test_top_ecn`` (``back_to_back_ewma``)
   * - DR5
     - An integer EWMA never rises to a steady depth, since the increment
       truncates to zero.
     - high
     - The average is kept with fraction bits and the curve reads its integer
       part.
     - ``test_top_ecn`` (``ewma_converges``, ``sweep_ewma``)
   * - DR6
     - A statistics flush and a clear-on-read of one entry overlap in the
       bank pipeline and lose or double-count events.
     - medium
     - An in-flight write is forwarded to a read or flush of the same entry.
     - ``test_top_stat`` (reads in the cycles events land), bv_stat checker
   * - DR7
     - The marking depth of release lane 1 is ambiguous.
     - low
     - Both release lanes use the queue depth at the start of the batch.
     - ``test_top_ecn`` (``two_in_one_batch``)
   * - DR8
     - A commit that shrinks a pool below its use wraps the free count and
       admits everything, and a reserve cut with cells in it overcommits the
       buffer.
     - high
     - Every free, room and level difference clamps at zero. The software
       rule counts a shrinking reserve at its live use and moves cells by a
       shrink commit, a wait and a grow commit.
     - ``test_top_accounting`` (``pool_and_reserve_cut``, ``alpha_lowered``), commit-path unit test
   * - DR9
     - A group made lossy, or whose port's PFC is disabled, while in XOFF
       never leaves XOFF.
     - high
     - Such a group leaves XOFF at once and sends one XON.
     - ``test_top_pfc`` (``commit_lossy``, ``pfc_disabled``)
   * - DR10
     - XOFF waits behind a held PFC request while the MAC stalls for a jumbo
       frame, missing the 4-cycle bound.
     - high
     - The PFC stream payload is live and the MAC takes what it sees.
     - ``test_top_pfc`` (``incast``, ``change_during_stall``)
   * - DR11
     - A commit stage of three adds plus muxes misses 3.0 ns, and lossless
       lane 1 on the same group chains seven adder levels.
     - high
     - One-cycle commit loop of single carry-save compares against forwarded
       values, deltas added in the next stage, thresholds from the pool two
       batches back, lane 1 speculated on lane 0's split.
     - ``make synth-commit`` and ``make synth``, ``test_top_full_rate`` and the
       commit-path unit test, each at 2+2 for 200,000 cycles
   * - DR12
     - The ECN curve in one stage takes about 4 ns.
     - high
     - The curve is split over two stages and the LFSR compare sits in a
       third.
     - ``make synth``
   * - DR13
     - XOFF one cycle behind the crossing breaks the formal property, and a
       FIFO on the PFC stream breaks the latency bound.
     - medium
     - XOFF is combinational from registered counters and a hysteresis bit.
       No FIFO on the stream.
     - ``test_top_pfc`` (``incast`` latency), bv_pfc checker, ``make formal``
       (``bv_pfc_xoff``)
   * - DR14
     - Optional extra stages add up to 7 to 9 cycles from request to verdict.
     - medium
     - Stages fixed at 5 cycles, verdict FIFO falls through, the commit stage
       is never split.
     - ``test_top_latency``, ``test_top_full_rate`` (every verdict 5 cycles
       after its request)
   * - DR15
     - CI with seven simulation builds runs past ten minutes.
     - low
     - Three builds (default, all-minimum, all-maximum), built and run in
       parallel.
     - wall time printed by ``.ci/run``
   * - DR16
     - A release of a packet admitted before an engine reset hits empty
       counters.
     - medium
     - Reset contract: the buffer is flushed with the engine, and such
       releases are answered with an error.
     - ``test_top_random`` (``reset_under_load``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - Lossless cells past a group's threshold are charged to the queue's
       shared count, so with the threshold taken from the egress free pool a
       lossless incast clamps that pool to zero and every lossy queue drops
       past its reserve while physical shared cells are free.
     - high
     - Both thresholds use the ingress free shared pool. The egress shared
       count stays the value compared with the queue threshold.
     - ``test_top_accounting`` (``headroom_beside_lossy``)
   * - SR2
     - A packet that needs no headroom is dropped because its group is over
       a lowered headroom limit, and a packet that fits in its queue reserve
       is dropped because the queue's shared use is over a fallen threshold.
     - medium
     - The headroom checks apply only when the packet takes headroom, and
       the queue threshold check only when it takes shared cells.
     - ``test_top_accounting`` (``headroom_limit_lowered``, ``reserve_over_threshold``)
   * - SR3
     - A new EWMA weight rescales every stored average, which marks at 100%
       or stops marking for hundreds of releases at an unchanged depth.
     - medium
     - The average is always stored with 10 fraction bits, and the weight
       scales the update instead.
     - ``test_top_ecn`` (``weight_change``)
