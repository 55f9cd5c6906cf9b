bv_sched formal verification
============================

Backlog, shaper, pause and top level
------------------------------------

These proofs cover the per-queue state that decides eligibility (packet
counts, token buckets and pause timers) and the pick at the top level that
reads it. Every harness elaborates bv_sched at 2 ports, 4 queues
(``NUM_PRIOS`` = 4) and ``NUM_CELLS`` = 15, so every count is 4 bits wide. The
backlog proof also runs at ``NUM_CELLS`` = 12, where the count has room above
its limit. Both sizes are below the supported range, which the interface
specification allows for the formal build. The fixed widths (tokens, timers,
lengths) are those of every build.

Each proof is a task of a ``.sby`` file in ``formal/`` with its harness in
``formal/bv_sched_<unit>_formal.sv``, written with immediate assertions.
``SCHED_UNIT_PROOFS`` of ``formal/formal.mk`` lists them, and ``make formal``
runs them with the other proofs. One of them runs alone with
``make -f formal/formal.mk FORMAL_OUT=build/formal formal-<proof>``.

Harnesses
~~~~~~~~~

Reset is asserted in the first cycle of every harness and released after it.
All other inputs of the unit are free in every cycle, configuration included,
so a burst lowered below the tokens, a rate or overhead changed between a pick
and its report, and a disabled port are all covered.

.. list-table::
   :header-rows: 1

   * - Harness
     - Unit
     - Assumes
   * - ``bv_sched_backlog_formal``
     - bv_sched_backlog
     - A pick names a queue below ``NUM_PRIOS`` whose ``backlog_nonempty`` is
       set. This is the arbiter's pick rule, and ``bv_sched_top.picks``
       proves it inside the top level.
   * - ``bv_sched_shaper_formal``
     - bv_sched_shaper
     - nothing beyond reset
   * - ``bv_sched_pause_formal``
     - bv_sched_pause
     - nothing beyond reset
   * - ``bv_sched_top_formal``
     - bv_sched_top
     - nothing beyond reset in ``picks``. Every notice, report, grant ready,
       PFC frame and APB signal is free. In ``clear`` an APB access, once in
       its first access cycle, is held with its address, direction, data and
       strobes until ``pready``, as the APB4 protocol requires of the master.

The harnesses keep their own state, written from the interface
specification, and compare the design with it:

- The backlog harness keeps, for each queue, the accepted notices less the
  picks in a counter two bits wider than the count. It takes lane 0 first,
  ignores a notice whose port or queue is out of range, checks each lane
  against ``NUM_CELLS`` with the count after lane 0, and then takes the pick
  away.
- The pause harness keeps the pause-quantum accumulator of each port and the
  timer of each priority as the specification's Pause rules give them. A frame
  naming the priority loads its time, else a clear sets zero, else a tick
  counts down a timer above zero. The accumulator adds ``PAUSE_INCR`` in every
  cycle in which a timer of its port is above zero, and the carry is the tick.
- The shaper harness keeps only the tokens, rate and charge of the cycle
  before.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine and depth
   * - ``bv_sched_backlog.cells15``, ``.cells12``
     - Every count equals its accepted notices less its picks, the difference
       never goes below zero and never passes ``NUM_CELLS``, and
       ``backlog_nonempty`` is set when the count is above zero and only then.
       ``backlog_err_range`` is high when a valid lane is out of range, and
       ``backlog_err_overflow`` when an in-range lane is refused, and neither
       is high otherwise.
     - abc pdr, unbounded
   * - ``bv_sched_shaper``
     - The tokens never exceed 1,048,575 bytes (the largest burst). At an edge
       that charges a shaping queue with a report of non-zero length, the
       tokens rise by no more than the rate of the cycle before, and a charge
       that takes the refilled tokens to -2\ :sup:`37` or below leaves them at
       -2\ :sup:`37`. ``shaper_conform`` is high when shaping is off or the
       tokens are zero or more, and low otherwise.
     - smtbmc bitwuzla, k-induction, depth 1
   * - ``bv_sched_pause``
     - Every timer equals the timer of the specification, and
       ``pause_paused`` is high while that timer is above zero and low
       otherwise. A
       priority named by a frame with a non-zero time at edge ``t`` is
       therefore paused from cycle ``t`` until its time has run out in ticks,
       a later frame names it or a clear reaches it.
     - abc pdr, unbounded
   * - ``bv_sched_top.picks``
     - In every cycle in which a port picks, the picked queue is below
       ``NUM_PRIOS``, its count is above zero, its pause timer is zero, its
       shaping is off or its tokens are zero or more, and the port's
       ``CTRL.ENABLE`` is set. A PFC frame taken at edge ``t`` sets the timer
       of every priority below ``NUM_PRIOS`` whose class bit it carries to its
       time in cycle ``t``. ``backlog_nonempty`` and ``pause_paused`` follow
       the count and the timer.
     - smtbmc bitwuzla, k-induction, depth 1
   * - ``bv_sched_top.clear``
     - ``csr_pause_clear`` of a priority is high only in the cycle that ends
       at the completing edge of a write to ``PAUSE_CLEAR`` of its port with
       strobe 0 and its data bit set.
     - smtbmc bitwuzla, k-induction, depth 2

The shaper's properties read only its ports, and the tokens through
``shaper_tokens``, so they hold for any implementation of the unit with the
same ports and behaviour.

The floor of -2\ :sup:`37` is the lowest value of the 38-bit token format, so
it cannot be passed without a wrap, and a wrap past it lands at or above
2\ :sup:`37` - 2\ :sup:`30`. Both the largest-burst bound and the rise bound at
a charge exclude that. The rise bound applies only at charged edges, because
only a charge can reach the floor.

A pick property reads the current state only, so it proves at depth 1 once
the two flags that the arbiter reads are stated together with the count and
the timer they follow. ``clear`` needs depth 2 because the write decoded in
the first access cycle is applied one cycle later, in the cycle with
``pready``. The backlog and pause proofs use abc pdr, which finds the
relation between the design and the harness state (for the pause proof the
accumulator, which has no port) without helper assertions.

Together the proofs give the pause rule of the specification at this size. A
frame at the top-level ports loads the timer (``picks``), the timer then
follows the specification (``bv_sched_pause``), only a ``PAUSE_CLEAR`` write
clears it early (``clear``), and no queue is picked while its timer is above
zero (``picks``). In the same way ``picks`` discharges the assumption of the
backlog proof for the design as connected.

Run time
~~~~~~~~

Wall time of each proof in one run of the six with ``make -j2``, on a machine
at a load average near 14. Together they used 34 s of process time. In
earlier runs under the same load ``picks`` took up to 25 s and the shaper up
to 20 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Wall time
   * - ``bv_sched_top.picks``
     - 12 s
   * - ``bv_sched_top.clear``
     - 9 s
   * - ``bv_sched_shaper``
     - 9 s
   * - ``bv_sched_pause``
     - 4 s
   * - ``bv_sched_backlog.cells15``
     - 2 s
   * - ``bv_sched_backlog.cells12``
     - 2 s

The shaper proof with abc pdr did not finish in 300 s, and with yices or
boolector in place of bitwuzla it took about the same time or longer.

Concurrent twins
~~~~~~~~~~~~~~~~

Each property is restated as concurrent SVA in a bound checker of
``dv/bv_sched/sva``, so it runs in every scheduler test. Each twin waits for
the first reset, as the other checkers there do.

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker, bound in
     - Twins
   * - ``bv_sched_backlog``
     - ``bv_sched_backlog_props``, bv_sched_backlog
     - ``a_count_above_zero``, ``a_count_within_cells``,
       ``a_count_accepted``, ``a_count_nonempty``, ``a_range_error``,
       ``a_overflow_error``, and for the assumed pick rule
       ``a_pick_nonempty``
   * - ``bv_sched_shaper``
     - ``bv_sched_shaper_props``, bv_sched_shaper
     - ``a_tokens_burst_max``, ``a_tokens_charge_no_lift``,
       ``a_tokens_floor``, ``a_conform``
   * - ``bv_sched_pause``
     - ``bv_sched_pause_props``, bv_sched_pause
     - ``a_paused_while_timer``, ``a_timer_expected``
   * - ``bv_sched_top``
     - ``bv_sched_top_props``, bv_sched_top
     - ``a_pick_range``, ``a_pick_count``, ``a_pick_unpaused``,
       ``a_pick_conform``, ``a_pick_enabled``, ``a_frame_loads``,
       ``a_pause_clear_write``, ``a_nonempty_count``, ``a_paused_timer``

The APB hold assumed in ``clear`` has no twin, because it constrains the
testbench's master and not the design.

The saturation tests deposit into ``tokens``. A transition twin of the shaper
compares the tokens with those of the cycle before, so a deposit in the cycle
after a charge of the same queue would fail ``a_tokens_charge_no_lift`` or
``a_tokens_floor``. No test deposits there.

Limits
~~~~~~

- The proofs hold at 2 ports, 4 queues and ``NUM_CELLS`` of 15 and 12. The
  shipped builds are covered by the twins in simulation only.
- A frame offered while ``rxpfc_ready`` is low (the cycle after the reset
  synchronizer releases) is not checked to leave the timers alone.
- ``clear`` shows that no clear happens without its write. That a completing
  write does clear is checked by the tests, not by a proof.
- The shaper's floor property is checked only at charged edges. Edges without
  a charge are covered by the largest-burst bound.
