bv_sched formal verification
============================

The units of bv_sched and its top level are proven with SymbiYosys, each at a small size
and with its inputs free except for what the bv_sched interface specification
and the register block guarantee. Every harness is a module
``formal/bv_sched_*_formal.sv`` written with immediate assertions, and every
proof is a ``.sby`` file of ``formal/`` or one task of it. The proofs are listed
in ``FORMAL_PROOFS`` of ``formal/formal.mk`` and run with ``make formal`` under
the rules of the Belvedere-TM formal verification: only a PASS from SymbiYosys
passes, and an error, a time-out or an undecided induction step fails. Each
property also has a concurrent twin in a bound checker, so it runs in every
scheduler test. In one CI run on two cores (the final RTL, commit ef79e4e),
``make formal`` took 20.8 minutes for the 110 tasks of both blocks, 61 s of
them for the ten tasks of bv_sched.

Arbiter
-------

``formal/bv_sched_arb_formal.sv`` instantiates bv_sched_arb at
``NUM_PRIOS`` = 4, so both levels of the pick have four members.
``formal/bv_sched_arb.sby`` holds four tasks, and
``SCHED_ARB_PROOFS`` in ``formal/formal.mk`` names them for ``make formal``. One
task runs with
``make -f formal/formal.mk FORMAL_OUT=build/formal formal-bv_sched_arb.<task>``.
As in the engine's proofs, ``formal/bv_clk_gate_open.v`` replaces the clock gate
behind the outstanding list, so every gated flop clocks in every cycle and
loads under its own enable.

Harness
~~~~~~~

Reset is asserted in the first cycle only. Every other input is free in every
cycle, within these assumptions:

.. list-table::
   :header-rows: 1

   * - Input
     - Assumption
     - Source
   * - ``cfg_node_quantum``, ``cfg_queue_quantum``
     - 16,383 to 1,048,575
     - the quantum write check of the register block
   * - ``cfg_node_strict``, ``cfg_queue_strict``, ``cfg_queue_node``
     - a change at an edge only when ``cfg_enable`` was low in the cycle before
       it
     - locked registers are written only while the port is disabled
   * - ``backlog_nonempty``, ``pause_paused``, ``shaper_conform``
     - none
     -
   * - ``grant_ready``, ``rpt_valid``, ``rpt_len``
     - none, so reports with nothing outstanding, of length zero and at any
       distance from their grant are covered
     -

The packet counts are not modelled. A queue may become empty or fill in any
cycle, which covers every order of notices and picks that the backlog unit can
produce. The lock assumption allows a configuration change at the edge that
also sets ``cfg_enable``. The register block cannot do that, so the assumption
is slightly weaker than the design's environment. In one run outside
``make formal`` the ``pick``, ``list`` and ``deficit`` tasks also passed with
the lock assumption removed, so none of their properties depends on it.

Undefined values are driven freely. Variable part selects are mapped to gates
and their out-of-range bits, together with every other ``x``, become
``$anyseq`` before the netlist is optimized with ``opt -keepdc``, so no flop
without reset is given a constant start value. This matters for the list
storage, whose words have no reset.

Model
~~~~~

The harness applies the level rule of the specification (section Pick) to both
levels with its own node pointer and four queue pointers, which reset to 3 and
move at every DWRR pick of their level. It counts the grants outstanding by the
specification's rule (section Reports), and it computes the next deficit of
every member by the update rule of section Deficits in 24-bit arithmetic, so
the sum neither saturates nor wraps before the floor is applied.

The report order is shown with a tracked grant. A free harness input chooses
one pick to follow. The harness records its queue and the number of grants
ahead of it, counts that number down at each report, and checks the charge of
the report that finds it at the head. Because the choice is free, every grant
is followed in some trace.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine and depth
     - Time
   * - ``pick``
     - A pick is made only by an enabled port whose grant register is empty or
       taken, and it names an eligible queue (non-empty, not paused,
       conforming) of the node that the node-level rule picks. An enabled port
       with an eligible queue, a free or taken grant register and fewer than 32
       grants outstanding picks. At both levels the eligible strict member of
       highest index wins. A refill pick names a member whose deficit plus
       quantum is above zero whenever an eligible DWRR member has one. The
       picked queue equals the pick of the model, pointers included.
     - smtbmc yices, k-induction, depth 1
     - 3 s
   * - ``list``
     - The outstanding count stays at or below 32, no pick is made with 32
       outstanding, ``arb_outstanding`` equals the number of grants
       outstanding, and the list holds exactly that many entries (head plus
       store). A report with nothing outstanding sets the empty error only, a
       report of length zero sets the zero error only, and any other report
       charges. The tracked grant is charged by the report that finds it oldest.
     - smtbmc yices, k-induction, depth 1
     - 10 s
   * - ``deficit``
     - Every queue and node deficit is at most 1,048,575. Every deficit equals
       the update rule applied to its value in the cycle before, which holds it
       at -2\ :sup:`21` instead of wrapping and holds a strict member still.
     - smtbmc yices, k-induction, depth 1
     - 13 s
   * - ``cover``
     - Traces from reset reach a refill pick with a negative queue deficit, a
       DWRR pick by positive deficit at both levels, a strict pick at both
       levels, a full list with an eligible queue, the charge of a tracked grant
       with others outstanding, deficits of 1,048,575, and a change of
       ``cfg_queue_node`` allowed by the lock assumption.
     - smtbmc yices, cover, depth 36
     - 13 s

Times are the process times SymbiYosys reports, from one run of the four tasks
with ``-j2`` on a shared machine at a load average near 12. Together they took
39 s of process time and 25 s of wall time. The deepest cover, the full list, is
reached at step 33, and depth 36 leaves room for it.

A deficit of 22 bits cannot be below -2\ :sup:`21`, so the lower bound holds by
its width alone. The ``deficit`` task states the floor through the update rule
instead, which fails if a charge past the floor wraps to a positive value.

Helper assertions
~~~~~~~~~~~~~~~~~

The properties above are not inductive alone, because the pointers and the
list storage can hold values that no trace reaches. The harness asserts the
following helpers in the tasks that need them, and proves them with the
properties.

.. list-table::
   :header-rows: 1

   * - Helper
     - Tasks
   * - The node pointer and the four queue pointers of the model equal
       ``arb_node_ptr_q`` and ``g_node[n].queue_ptr``.
     - ``pick``, ``deficit``
   * - The count of the model equals ``arb_outstanding`` and the head plus
       store count of the list, and is at most 32. The head is valid whenever
       the store holds entries, both store pointers are below 31, the write
       pointer is the read pointer plus the store count modulo 31, and the head
       and every store word between the pointers hold a queue below
       ``NUM_PRIOS``.
     - ``list``, ``deficit``
   * - The tracked grant is fewer places from the head than the count, and the
       head or the store word at its place holds its queue.
     - ``list``

The ``pick`` task reads ``arb_outstanding`` for the rule of at most 32
outstanding, and the ``deficit`` task takes the charged queue from
``arb_charge_valid`` and ``arb_charge_queue``. The ``list`` task proves that
these outputs follow the specification, so each task rests on the others'
results.

Six faults were put into a copy of the RTL and run once, outside
``make formal``: the positive mask replaced by the boost mask in rule 2 of the
pick, the grant-register term dropped from the pick condition, a queue pointer
moved by strict picks, the floor removed from the charge-only sum, every DWRR
deficit enabled in every cycle, and a report popping an empty list. Each fails
its task in the induction step within 6 s.

Simulation twin
~~~~~~~~~~~~~~~

``bv_sched_arb_checker``, bound into every bv_sched_arb, states each property
above as a concurrent assertion (labels ``p_``), at any ``NUM_PRIOS``. It
keeps its own pointers and a shadow list of 32 entries, so it checks the charge
of every report against the oldest outstanding grant directly and needs no
tracked grant. The pointer and list-storage helpers are left out, because they
only exclude states that a simulation never enters. The floor is checked on the
next-deficit outputs of ``bv_sched_deficit``: a DWRR member whose sum falls
below -2\ :sup:`21` must be updated to exactly -2\ :sup:`21`. The rest of the
update rule is checked by the ``a_`` properties of the same checker.

The twin runs in every top-level scheduler test and in the unit testbench of
the arbiter, which compiles the same checker. That bench deposits deficits of
at most 1,048,575, and both of its cases pass with the twin.

Limits
~~~~~~

- The proofs cover ``NUM_PRIOS`` = 4 only. At 8 queues the queue level has eight
  members, and only the simulation twin checks it.
- A pick is checked within one cycle. Fairness over many cycles (the byte
  shares of DWRR) is not a property here.
- The register block is not part of the proof. The lock and quantum
  assumptions stand for its write checks.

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

The backlog and pause state is held in ``bv_sched_backlog_model`` and
``bv_sched_pause_model`` of ``dv/bv_sched/sva``. The harness and the bound
checker of the unit both instantiate the same model, so a proof and its
concurrent twin compare the design with one description of the specification,
and the ``.sby`` file reads the model from ``dv/``. The model flops take the
active-low asynchronous reset of the design. SymbiYosys turns them into
synchronous flops (``async2sync``) as it does the RTL, and because reset is
asserted in the first cycle only, every later cycle sees the same model state
as with a synchronous reset.

The shaper state stays written twice, in the harness and in
``bv_sched_shaper_checker``. It is a one-cycle history of five values per
queue, and a shared module would have to pass all five out as packed vectors
to both users, which takes more code than it saves. The harness also keeps
the charge flag of the cycle before without a reset, so the proof checks the
first cycle after reset as well, while the checker resets it.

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

Each property is restated as concurrent SVA in the bound checker of its unit
in ``dv/bv_sched/sva``, beside the checker's own properties, so it runs in
every scheduler test. Each twin waits for the first reset, as the other
properties there do.

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker, bound in
     - Twins
   * - ``bv_sched_backlog``
     - ``bv_sched_backlog_checker``, bv_sched_backlog
     - ``a_count_above_zero``, ``a_count_within_cells``,
       ``a_count_accepted``, ``a_count_nonempty``, ``a_range_error``,
       ``a_overflow_error``, and for the assumed pick rule
       ``a_pick_nonempty``
   * - ``bv_sched_shaper``
     - ``bv_sched_shaper_checker``, bv_sched_shaper
     - ``a_tokens_burst_max``, ``a_tokens_charge_no_lift``,
       ``a_tokens_floor``, ``a_conform``
   * - ``bv_sched_pause``
     - ``bv_sched_pause_checker``, bv_sched_pause
     - ``a_paused_while_timer``, ``a_timer_expected``
   * - ``bv_sched_top``
     - ``bv_sched_top_checker``, bv_sched_top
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
