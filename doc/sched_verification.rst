bv_sched verification
=====================

bv_sched has one transaction-level reference model, written from the
bv_sched interface specification. The top-level tests drive ``bv_sched_top``
through its ports with cocotb on Verilator, and the arbiter, the hardest unit,
has a unit testbench of its own. Every test runs with the bound SVA checkers of
``dv/bv_sched/sva`` and the checker of the shared FIFO enabled (``--assert``).
Every expected value comes from the model or from the specification.

Reference model
---------------

``dv/bv_sched/sched_model.py`` models the whole block edge by edge. Each call
of ``edge()`` takes the transfers of one rising edge of ``clk_core`` (notices
lane 0 first, the ports whose grant is taken, reports, PFC frames and an APB
write completing at that edge), makes the picks of the cycle that ends there
from the state held before it, and then applies every update of the edge, in
the order the specification's rules give. Register addresses are typed from the
specification's register tables.

.. list-table::
   :header-rows: 1

   * - Call
     - Result
   * - ``SchedModel(num_ports, num_prios, num_cells)``, ``reset()``
     - a model in the reset state, pause timers at ``0xFFFF``
   * - ``edge(enq, take, rpt, pfc, write)``
     - ``pslverr`` of the write, or ``None``
   * - ``grant_valid[p]``, ``grant_queue[p]``, ``irq``
     - outputs in the cycle after the last edge
   * - ``read(addr)``
     - ``(data, pslverr)`` of a read whose first access cycle is the current
       cycle
   * - ``count``, ``deficit``, ``node_deficit``, ``tokens``, ``timer``,
       ``outstanding``, ``status``, ``eligible``
     - state for the tests, with no effect on the model

``dv/bv_sched/test_sched_model.py`` checks the model against values worked out
by hand from the specification: both pick levels, refill and fallback,
pointers, deficit charge, refill, saturation and forfeit, the outstanding list,
counts and enqueue errors, tokens, pause, and every register rule.

Testbench
---------

``dv/bv_sched/sched_env.py`` drives every input and samples every output from
one coroutine per cycle. Inputs change after the falling edge and are sampled
in the read-only phase before the rising edge, so each transfer is given to the
model at the edge that takes it. The scoreboard compares ``grant_valid``,
``grant_queue`` and ``irq`` of every port in every cycle, and the data and
``pslverr`` of every APB read, with the model.

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - notices
     - a queue of packets, each with its length, sent on both lanes at a
       chosen rate
   * - buffer and MAC
     - ``grant_ready`` from a take probability or from a line-rate MAC that
       spends length plus 20 bytes of credit per grant; reports in grant order
       after a latency drawn per grant, with an optional override of the
       reported length
   * - PFC
     - frames at chosen cycles, storms and zero-time frames
   * - APB
     - one access at a time, idle cycles between accesses, byte strobes
   * - reset
     - ``rst_core_n`` asserted at any point, with every pending transfer
       dropped and an action in the cycle the readies rise
   * - idle skipping
     - with the model off, ``grant_ready`` held high and nothing else driven,
       the bench sleeps until ``grant_valid`` rises or a report is due, so
       long shaping runs cost no Python time while the port waits

The builds come from ``dv/bv_sched/sched_runner.py``, through the same runner
as the engine's, into ``build/sim_sched/<build>``, with the coverage
instrumentation described under Coverage below unless ``BV_COVERAGE=0``.

Bound checkers
--------------

Each checker waits for the first reset, because flops start from random values
in simulation.

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``bv_sched_arb_checker``
     - a pick only when the port can pick, and only of an eligible queue; an
       eligible strict member is never passed over at either level; a DWRR
       pick goes to a member with a positive deficit when one is eligible, and
       in a refill to one whose deficit plus quantum is positive when one is;
       at most 32 outstanding and no pick at 32; the outcome of every report;
       the grant holds until taken; each deficit update against an independent
       sum held at the floor; idle deficits hold still
   * - ``bv_sched_backlog_checker``
     - a pick only of a queue above zero; each count steps by its notices less
       its pick and never passes ``NUM_CELLS``; the range and overflow errors
   * - ``bv_sched_shaper_checker``
     - each token update against the specification's equation computed three
       bits wider; tokens hold with shaping off; tokens never above the burst
       after the edge that lowers it
   * - ``bv_sched_pause_checker``
     - the accumulator adds only while a timer is above zero; a frame loads
       exactly its time; a clear, a tick and a zero timer behave as specified;
       timers reset to ``0xFFFF``
   * - ``bv_sched_csr_checker``
     - ``pready`` exactly once per access, in its second cycle; ``pslverr``
       only with ``pready``; a rejected write changes no register, clears no
       status bit and clears no pause timer
   * - ``bv_sched_top_checker``
     - readies, ``pready`` and grants low in reset; every input ready high
       from the third edge after ``rst_core_n`` rises, counted from that port,
       which the testbench releases at a falling edge of ``clk_core``; the
       grant payload holds until taken
   * - ``bv_fifo_checker``
     - the outstanding list of each arbiter never written while full or read
       while empty, and its head held until read

The arbiter, backlog, shaper, pause and top checkers also hold the concurrent
twins of their unit's formal properties, which bv_sched formal verification
lists.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - What it checks
   * - ``test_sched_random``
     - default, all-minimum, all-maximum
     - about 20,000 cycles of random traffic compared with the model in every
       cycle: mixed strict and DWRR nodes and queues, shaping, backpressure on
       every grant stream, report latency from 1 to 64 cycles, PFC frames,
       storms and zero-time frames, pause clears, quanta, rates, bursts,
       overheads and increments changed under traffic, node and strict flags
       changed on a disabled port and a locked write on an enabled one, ports
       disabled and enabled, status reads of every kind, and a reset under
       traffic with an APB read and a notice in the cycle the readies rise
   * - ``test_sched_errors``
     - as listed in the file
     - every row of the error behaviour (range on each lane, overflow, a
       report with nothing outstanding, a zero-length report in mid-traffic),
       every ``pslverr`` case, 32 outstanding grants, ``irq``, a W1C write
       meeting a new error, deficit and token saturation from deposited
       values, and fields of an idle notice lane
   * - ``test_sched_targets``
     - as listed in the file
     - the targets in the README: notice-to-grant latency, work conservation,
       line rate with reports 64 cycles late, DWRR byte shares with a
       zero-length report in the run, shaped wire rate, pause timing with a
       reset in mid-pause, strict order
   * - ``test_sched_bounds``
     - default, all-minimum, all-maximum
     - every deficit and token floor reached through the ports by rounds of
       32 outstanding grants of 16,383 bytes reported after a queue became a
       DWRR member, after a queue moved to another node, after a node became
       a DWRR member and after shaping was switched on, each read back and
       held, the queue floor and the moved queue's node floor then recovered
       under traffic and the token floor refilled, and a deficit and a bucket
       of exactly 1,048,575 bytes
   * - ``test_sched_scenarios``
     - as listed in the file
     - refill picks at both levels, fallback picks, two notices meeting a
       pick of one queue, a PFC frame on a stalled grant stream, every port
       picking in one cycle, and a strict queue beside DWRR queues in one
       node
   * - ``test_sched_regs_header``
     - none
     - the generated C header is current and its addresses equal those typed
       from the specification
   * - ``test_sched_arb`` (unit)
     - ``NUM_PRIOS`` 8 and 4
     - the arbiter alone against an independent Python implementation of the
       pick rules, with quanta near the smallest allowed, full lists, report
       errors, deposits near both reachable deficit bounds and a reset

The deficit and token floors are reached through the ports only by the
configuration sequences that the interface specification names (Deficits and
Shaping), so ``test_sched_bounds`` drives those sequences, with every report
inside 64 cycles of its take. The model fails a run in which a deficit or a
bucket passes 1,048,575 bytes, a bound that the specification states and the
formal proofs of bv_sched_arb and bv_sched_shaper show. The deposit tests of
``test_sched_errors`` remain, next to the floors only.

Coverage
--------

The top-level tests of bv_sched collect line, branch and cover-point coverage
in the same simulations that check the design, as the engine's tests do, and
``make coverage`` checks the counts in a report of their own beside the
engine's. The rules of collection, zeroing and checking are those of the
Coverage section of Belvedere-TM verification. This section gives what differs.

Collection
~~~~~~~~~~

``dv/bv_sched/sched_runner.py`` builds ``bv_sched_top`` with the engine's
coverage options, and each test writes its counts to
``build/coverage/sched/<build>/<module>.<test>.dat``. The reset hook
``bv_cov_zero`` is bound into ``bv_sched_top`` as well and zeroes every count
at the first release of ``rst_core_n``. The arbiter's unit testbench is built
without coverage and adds nothing to the figures.

The configuration file ``dv/bv_sched/coverage.vlt`` is read by the scheduler's
builds only. It turns line and branch coverage off in the checkers of
``dv/bv_sched/sva``, in the FIFO checker and in ``dv/tb``, so their cover
properties still count. The engine's ``dv/coverage.vlt`` is not read.

Measures
~~~~~~~~

Lines and branches are counted over the modules of the files of
``rtl/sched.f``, which are the bv_sched units and the shared reset
synchronizer, FIFO and clock gate that they instantiate. A line or branch point of any other module fails
the check. Both figures must be at least 90%, taken over the points of the
three builds together.

A cover point must be hit on every build that its row below names. The report
gives the points hit of each build and of the three builds together.

Exclusions
~~~~~~~~~~

An exclusion of ``rtl/`` code in ``dv/bv_sched/coverage.vlt`` must follow a
comment that gives its reason, and ``make coverage`` fails on one that does
not. A point that a test at the ports can reach is never excluded. The file
holds one such exclusion, which names a line number and must move with the
code.

.. list-table::
   :header-rows: 1

   * - Code
     - Points
     - Reason
   * - the loop ``g_class`` over the ignored PFC classes in ``bv_sched_pause``
     - 1 line point in each build of eight priorities (default and
       all-maximum)
     - with ``NUM_PRIOS`` at 8 the loop has no iteration, and Verilator still
       places a line point on it that nothing executes

Report
~~~~~~

``make coverage`` writes the report of bv_sched to ``build/coverage/sched``
(``report.txt``, ``annotated/``, ``coverage.info`` and ``merged.dat``, as
for the engine). Besides the engine's checks, it fails when a build has no
data file, when a data file is older than a file of ``rtl/sched.f``, a checker,
the reset hook or ``dv/bv_sched/coverage.vlt``, and when a row of the table
below gives no builds.

Cover points
~~~~~~~~~~~~

``bv_sched_cover`` is bound into ``bv_sched_top``. The arbiter's points sit in
``bv_sched_arb_checker``, bound into each arbiter, beside the level rule that
they read, so they have one set per port. A cover point
is hit on a build when any of its points was hit in a test of that build.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Builds
     - Reached when
   * - ``c_outstanding_full``
     - ``bv_sched_arb_checker``
     - all
     - a port has 32 grants outstanding
   * - ``c_outstanding_drained``
     - ``bv_sched_arb_checker``
     - all
     - the outstanding count of a port returns to zero after it reached 32,
       with no reset between
   * - ``c_refill_node``
     - ``bv_sched_arb_checker``
     - all
     - a node-level refill pick: no eligible node is strict or has a deficit
       above zero, and one has a deficit plus quantum above zero
   * - ``c_refill_queue``
     - ``bv_sched_arb_checker``
     - all
     - a queue-level refill pick in the chosen node, under the same rule
   * - ``c_fallback_node``
     - ``bv_sched_arb_checker``
     - all
     - a node-level pick in which no eligible node is strict or has a deficit
       plus quantum above zero
   * - ``c_fallback_queue``
     - ``bv_sched_arb_checker``
     - all
     - a queue-level pick in the chosen node under the same rule
   * - ``c_rpt_zero``
     - ``bv_sched_arb_checker``
     - all
     - a report of length zero with a grant outstanding
   * - ``c_rpt_empty``
     - ``bv_sched_arb_checker``
     - all
     - a report with no grant outstanding
   * - ``c_strict_beside_dwrr``
     - ``bv_sched_arb_checker``
     - all
     - a pick from a node in which a strict and a DWRR queue are both eligible
   * - ``c_enq_lanes_meet_pick``
     - ``bv_sched_cover``
     - all
     - both notice lanes name one queue at the edge that ends a pick of it
   * - ``c_enq_refused_full``
     - ``bv_sched_cover``
     - all
     - a notice to a queue whose count is ``NUM_CELLS``
   * - ``c_bucket_at_burst``
     - ``bv_sched_cover``
     - all
     - a shaped queue with a burst above zero holds exactly its burst
   * - ``c_bucket_below_zero``
     - ``bv_sched_cover``
     - all
     - a shaped queue holds fewer than zero tokens
   * - ``c_pfc_grant_stalled``
     - ``bv_sched_cover``
     - all
     - a PFC frame naming a priority of the build is taken while the port's
       grant is presented and not taken
   * - ``c_pfc_zero_time``
     - ``bv_sched_cover``
     - all
     - a PFC frame loads time zero into a priority whose timer is above zero
   * - ``c_pause_clear_frame``
     - ``bv_sched_cover``
     - all
     - a ``PAUSE_CLEAR`` write clears a priority paused by a frame, with no
       frame for it at that edge
   * - ``c_reset_in_pause``
     - ``bv_sched_cover``
     - all
     - ``rst_core_n`` falls while a priority paused by a frame is still paused
   * - ``c_apb_err_misaligned``
     - ``bv_sched_cover``
     - all
     - ``pslverr`` for ``paddr[1:0]`` not zero alone
   * - ``c_apb_err_unlisted``
     - ``bv_sched_cover``
     - all
     - ``pslverr`` for a word address that names no register
   * - ``c_apb_err_absent``
     - ``bv_sched_cover``
     - default, min
     - ``pslverr`` for a register of a port or queue outside the build
   * - ``c_apb_err_read_only``
     - ``bv_sched_cover``
     - all
     - ``pslverr`` for a write to a read-only register
   * - ``c_apb_err_locked``
     - ``bv_sched_cover``
     - all
     - ``pslverr`` for a write to ``NODE_CFG`` or ``QUEUE_CFG`` of an enabled
       port
   * - ``c_apb_err_quantum_low``
     - ``bv_sched_cover``
     - all
     - ``pslverr`` for a quantum write below 16,383
   * - ``c_apb_err_quantum_high``
     - ``bv_sched_cover``
     - all
     - ``pslverr`` for a quantum write above 1,048,575
   * - ``c_all_ports_pick``
     - ``bv_sched_cover``
     - default, max
     - every port picks in one cycle

A priority counts as paused by a frame from the edge at which a frame loads a
time above zero into it until its timer reaches zero, a frame loads zero, a
``PAUSE_CLEAR`` write clears it or the logic is reset. The checker decodes
the address from the specification's register map. The misaligned point needs
an access that its word address would have made without error, and the
read-only, locked and quantum points need an aligned address of a register
inside the build, so each of these has exactly one cause. The unlisted and
absent points need an aligned address.

The all-maximum build has eight ports of eight queues, so every port and queue
field of the register map lies inside it and ``c_apb_err_absent`` cannot be
reached there. The all-minimum build has one port, where every pick is a pick
of every port, so ``c_all_ports_pick`` says nothing on that build and is not
required there.

Gate-level run
--------------

``make gls-sched`` runs the engine's gate-level script, ``dv/gls/run.py``, with
``--top bv_sched_top``. The all-minimum build is synthesized by the synthesis
step of the OpenROAD flow with ``syn/config.mk`` into ``build/gls/`` and the
netlist is simulated in Icarus under cocotb with the ASAP7 cell models, every
flop and latch starting at X. The script and its failure rules are those of
the engine, described in Belvedere-TM sign-off, under Gate-level simulation.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``from_x``
     - every input known with ``grant_ready`` high, ``rst_core_n`` low for 8
       cycles with the clock running, then 203 cycles after the release
     - every state bit X at time 0, every ready, ``grant_valid``, ``pready``
       and ``irq`` low through reset, every control output known in every
       cycle from the release on, every ready high at exactly the third edge
       after the release, and ``grant_valid``, ``pready`` and ``irq`` low
       throughout
   * - ``traffic``
     - the environment and model of the RTL tests: the configuration and
       segments of ``test_sched_random`` for 6,000 cycles, with every grant
       stream stalled half of the time until a segment changes it, a reset
       under traffic halfway, then a drain and a read of every count and of
       ``OUTSTANDING``
     - every comparison of the RTL tests' scoreboard, every control output known
       in every cycle, ``grant_queue`` known while ``grant_valid`` is high and
       ``prdata`` known at the end of each read, and at least one grant taken,
       one stalled grant cycle, one report, one read and one write in the run

The control outputs are ``enq0_ready``, ``enq1_ready``, ``rpt_ready``,
``rxpfc_ready``, ``grant_valid``, ``pready``, ``pslverr`` and ``irq``. The
environment reads outputs through the simulator's integer value, which gives
X as 0, so the gate-level test checks every output it reads for X before the
environment samples it. Flops without a reset, such as the slots of the
outstanding list, may stay X after reset, and only the outputs are checked.

Mutants
-------

bv_sched has 30 rows of its own in the mutant table, ``dv/mutants/mutants.tsv``,
drawn by ``scripts/mutants.py draw --block sched`` across its units and run
by ``make mutants`` with the engine's rows. Four rows of the first draw did not
build and left the table with their reasons, and a second draw added four.
When the shaper formed its charge once per port and the refill sum of a
deficit lost its limits, the lines of two rows (``m077`` and ``m084``) were
gone, so those rows left the table and a third draw added two (``m087`` in
the register block, ``m088`` in the arbiter). Every standing row is killed by
the test named in its row.

Formal proofs
-------------

The properties of the scheduler's plan are proven with SymbiYosys at 2 ports,
4 queues and narrow counts, as described in bv_sched formal verification, and
``make formal`` runs them with the engine's proofs. Each property also has a
concurrent twin in ``dv/bv_sched/sva``, so it is checked in every scheduler
test on the shipped builds.
