Belvedere-TM verification
=========================

The block has one transaction-level reference model, written from the
interface specification. The top-level tests drive bv_top through its ports
with cocotb on Verilator, and the commit path has a unit testbench of its own.
Every test runs with the bound SVA checkers of dv/sva enabled, and every
expected value comes from the model or from the specification.

Reference model
---------------

The reference model is a transaction-level Python model of the whole engine in
``dv/model/bv_model.py``. It is written from the interface specification
alone, and every expected value in the top-level tests comes from it. Register
addresses, field positions, codes, seeds and widths are parsed from
``rtl/include/bv_defs.vh`` and ``rtl/include/bv_widths.vh`` by
``dv/model/bv_regs.py``, so no number of the register map is typed twice.

The model predicts every verdict and release response, every live counter
(group and queue counts, EWMA averages, port totals and pool uses), the XOFF
state, the payload of every PFC stream in every cycle, the statistics, the
three error counters, ``IRQ_STATUS``, ``irq`` and the read data and
``pslverr`` of every APB access. It runs any build of the supported range and
the formal build.

Interface
~~~~~~~~~

Time is counted in edges of ``clk_core``. For every edge, in increasing order
and with no edge skipped, the testbench first passes the APB access that
completes at that edge and then the batch accepted at that edge together with
the sampled ``pfc_ready`` bits. An empty edge is passed as an empty batch.

.. list-table::
   :header-rows: 1

   * - Call
     - Result
   * - ``BvModel(num_ports, num_prios, num_cells)``, ``reset()``
     - a model in the reset state of the specification
   * - ``apb_write(edge, addr, data, strb)``
     - ``pslverr``
   * - ``apb_read(edge, addr)``
     - ``(data, pslverr)``. A read-to-clear register returns the events the
       model has counted and clears them.
   * - ``rc_accept(edge, addr, value)``
     - takes the value the bus returned for a read-to-clear register instead,
       returns false when no counting point can give it, and clears exactly
       that many events
   * - ``step(edge, enq, rel, pfc_ready)``
     - two verdicts and two responses (``Verdict(tag, admit, reason)``,
       ``Response(tag, mark, error)``, or ``None`` for an empty lane)
   * - ``pfc_presented(port)``
     - ``(valid, class_en, quanta)`` presented in the cycle after the edge
   * - ``counter(name, index)``
     - a live counter as readable in the cycle after the edge
   * - ``stat(name, index)``, ``errors(name)``
     - event totals since reset, never cleared by reads
   * - ``irq_status()``, ``irq()``
     - the status bits and the interrupt level

Requests are ``EnqOp`` and ``RelOp`` dataclasses. Fields are cut to their port
widths before use, so a length of 64 is seen as 0 and answered ``MALFORMED``.

Ordering and lags
~~~~~~~~~~~~~~~~~

The model keeps two copies of every count. The exact copy is the state left by
the last batch and is the only one that decisions read. The releases of a
batch are checked against the exact copy first, with release lane 1 reduced by
what lane 0 returns. The enqueues are then charged one lane after the other,
and the returns are applied last, so enqueues and releases of one batch never
see each other. The marking depth is taken before any charge of the batch, and
each EWMA is updated once after all four operations.

The dynamic thresholds of batch ``n`` use the ingress shared use left by batch
``n - 2``, which the model keeps as one value shifted at every edge. The pool
checks read the exact copy. A commit replaces the decoded active set inside
``apb_write``, so the batch of the same edge already uses it.

Every batch leaves a list of counter changes, which is held for four edges and
then applied to the visible copy. Counters, ``QCNT_EWMA``, XOFF evaluation and
APB reads of live counters use the visible copy, which in cycle ``t`` holds
every batch up to ``t - 4``. XOFF is evaluated at the end of each edge from the
visible copy and the active set of that cycle, and becomes ``X`` at the next
edge. Pending bits and refresh timers follow the per-edge equations of the
specification, with the refresh interval of the previous cycle.

Per-edge work grows with the operations of the batch and with the groups whose
inputs change. A group is evaluated again only when its own counts, the
ingress shared use, the configuration or its ``X`` changed, and only pending
groups and running timers are stepped. ``G_XOFF_CYCLES`` is kept as a start
edge and a running sum. A run of 200,000 edges with two enqueues and two
releases at every edge took 13 to 31 seconds on one core of a shared machine,
the longer time with every group lossless and PFC enabled on every port.

Statistics and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

The specification does not fix the cycle in which an event reaches a
statistic, an error counter or ``IRQ_STATUS``. The model counts the events of
batch ``n`` in cycle ``n + 4``, together with the live counters, and counts a
cycle with ``X`` set in that cycle. A read completing at edge ``e`` returns
what was counted up to cycle ``e - 1``, and an event counted in cycle ``e``
goes to the next read. A status bit cleared at the edge where an event of the
same bit is counted stays set. Because the engine may count at another cycle,
read-to-clear values and status bits are exact only after the engine has
been idle for some cycles. In traffic, ``rc_accept`` checks that a value read
from the engine does not exceed the events not yet read and keeps the model in
step with the engine.

Not modelled
~~~~~~~~~~~~

The model has no notion of valid, ready or latency. The testbench queues the
model's verdicts and responses per lane and checks order and the minimum
latency itself. The reset sequence (readies low until the statistics bank is
cleared) and APB wait states are also left to the testbench, which passes
each access at its completing edge. ``CTRL.CG_FORCE`` is stored and read back
but changes nothing. Counts are unbounded integers, so a configuration that
breaks the configuration rule does not wrap as the engine may. The running
totals of ``stat`` and ``errors`` do not saturate, while the values returned
by reads do.

Self-tests
~~~~~~~~~~

``dv/model/test_model.py`` holds the self-tests of the model. Each directed
test sets up a small case whose expected values were worked out by hand from
the equations of the specification. Random tests on fixed seeds check the
accounting identities in every build, compare the visible copy with the exact
state of four batches earlier, and recompute ``X``, the pending bits and the
timers of every group from the specification equations in every cycle.

.. list-table::
   :header-rows: 1

   * - Area
     - Cases
   * - registers
     - reset values, ``BUILD`` of three builds, ``pslverr`` cases, field
       masks, byte strobes, commit with byte lane 0 off
   * - lossy admission
     - reserve and shared charges, counter lag of four edges, ``DROP_THRESH``,
       ``DROP_POOL``, ``MALFORMED`` of each field
   * - ordering
     - enqueue lane 1 after lane 0 in reserve and pool, release lane 1 after
       lane 0, enqueue and release of one batch, release freeing cells for the
       next batch, threshold lag of two batches, commit at the batch edge
   * - clamps
     - alpha codes 0 to 7 with the ``2^CNT_W - 1`` limit, pool and reserve
       shrunk below use, group threshold below the shared use
   * - lossless
     - split into reserve, shared and headroom, ``DROP_HDRM`` by group limit
       and by pool, headroom pool between lanes, return order, release partly
       from headroom
   * - marking
     - first words of both LFSR lanes at the mark boundary, curve segments,
       zero-width segment, shift-add slope and saturation, ``K0 = K4``,
       ``p = 0`` and ``p = 0xFFFF``, depth at batch start, EWMA updates,
       weight change and weight above 10, EWMA depth for marking
   * - PFC
     - XOFF timing, XON offset, empty group with ``TG`` at or below the
       offset, headroom use, loss of eligibility, take, change during a
       stall, take meeting a change, refresh expiry, expiry during a stall,
       take meeting an expiry
   * - statistics and reset
     - read-to-clear, a read meeting an event, W1C meeting an event,
       ``irq``, ``rc_accept``, reset under PFC and marking
   * - rate
     - 200,000 edges of two enqueues and two releases in under two minutes

The self-tests run from the repository root.

.. code-block:: text

   python3.11 -m pytest dv/model/test_model.py

Top-level testbench
-------------------

The top-level testbench drives ``bv_top`` through its ports only and checks
every verdict, response, PFC request, interrupt and register read against the
transaction-level reference model (``dv/model/bv_model.py``). It is a cocotb
testbench in ``dv/tb`` with its tests in ``dv/tests/test_top_*.py``.

Builds
~~~~~~

``dv/tb/runner.py`` builds ``bv_top`` with Verilator from ``rtl/bv.f`` and
every bound checker in ``dv/sva``. Each build has its own folder under
``build/sim`` and is rebuilt only when a source, an include file or an option
changes. A file lock around each build makes it safe for several pytest-xdist
workers to start tests of one build at once, and every test runs in its own
folder below the build.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_PORTS``
     - ``NUM_PRIOS``
     - ``NUM_CELLS``
   * - ``default``
     - 4
     - 8
     - 16384
   * - ``min``
     - 1
     - 4
     - 4096
   * - ``max``
     - 8
     - 8
     - 65536

Verilator runs with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``, and warnings stay fatal. The per-cycle C++ code is
compiled at ``-O1`` and the code that runs once at start-up (the ``__Slow``
files) at ``-O0``. The levels are passed to make as ``OPT_FAST``, ``OPT_SLOW``
and ``OPT_GLOBAL`` through ``MAKEFLAGS``, because a ``-CFLAGS`` option would
also reach the start-up files. The default build took 480 s of CPU time with
every file at ``-O1`` and about 220 s this way, and a marking run of 11,000
cycles took the same CPU time on both within the spread of a shared machine.
With every file at ``-O0`` the build took 117 s, but the same run was seven
times slower. Every simulation starts from random register contents
(``+verilator+rand+reset+2``) with the seed of its test, so a run is
repeatable.

The testbench drives ``rst_core_n`` high at time zero and low half a clock
phase later, before the first rising edge, so the asynchronous resets act at
once as they would at power-on. Note that Verilator can still see a rising
edge of ``clk_core`` at time zero when the clock starts from a random 1,
because cocotb applies its first writes after the first evaluation. Bound
checkers must therefore ignore what they sample before the first reset edge.

Structure
~~~~~~~~~

One coroutine per clock does all per-cycle work. At each falling edge of
``clk_core`` it hands the transfers of the rising edge just passed to the
model and the scoreboard, then drives every input for the next rising edge.
In the read-only phase that follows it samples every output and works out which
transfers the next rising edge will make. A transfer is counted when valid and
ready are both high at a rising edge, and the rising edges are numbered as in
the ordering model of the interface specification.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Function
   * - request lanes
     - ``env.py``
     - drive ``enqL_*`` and ``relL_*``, from a directed queue or at random with
       a set valid rate. Valid may drop while a request waits.
   * - output monitors
     - ``env.py``
     - drive ``vrdL_ready``, ``rspL_ready`` and ``pfc_ready`` at random with a set
       probability, and check that an untaken output holds its payload
   * - APB driver
     - ``env.py``
     - APB4 setup and access phases, waits for ``pready``, records ``pslverr``,
       optional idle cycles between accesses
   * - traffic generator
     - ``traffic.py``
     - random groups and queues with hot queues, mixed lengths, ECT flags and
       a small share of malformed requests
   * - buffer and scheduler
     - ``traffic.py``
     - store each packet when its admit verdict is taken, release the oldest
       packet of a randomly chosen queue
   * - configuration
     - ``config.py``
     - software view of the shadow set, random configurations that obey the
       configuration rule, and the shrink, wait, grow order of a change
   * - scoreboard
     - ``scoreboard.py``
     - calls the model for every edge and compares all outputs
   * - scenarios
     - ``scenarios.py``
     - random traffic, commits under traffic, reset under load and the end of
       test checks

Register addresses and fields are taken from ``rtl/include/bv_defs.vh``
through ``dv/model/bv_regs.py``.

Checks
~~~~~~

For every edge the scoreboard passes a completed APB access, then the batch of
accepted requests and the sampled ``pfc_ready`` bits, to the model. Verdicts
and responses are queued per lane and compared in order with what the outputs
hand over. A verdict taken fewer than 5 cycles after its request, or a
response fewer than 7, is an error.

.. list-table::
   :header-rows: 1

   * - Observed
     - Compared
   * - verdict and response
     - tag, admit and reason, or tag, mark and error, in request order per lane
   * - PFC streams
     - valid, class enables and quanta of every port in every cycle. Quanta
       are read in cycles with a class enabled and in every eighth cycle.
   * - APB
     - ``pslverr`` of every access, read data of every register except those
       that clear on read, and the wait states (at most 8 cycles out of reset)
   * - statistics and error counters
     - each read must not exceed the events not yet read. At the end of a
       test, with nothing in flight and PFC disabled, every entry is read once
       more and the reads of each must add up to the model's event total.
   * - ``IRQ_STATUS`` and ``irq``
     - compared with the model only after 12 edges without an error event,
       because the specification does not fix the cycle in which an error
       sets its status bit
   * - live counters
     - read through APB at checkpoints and at the end, each compared with the
       model, then checked for conservation
   * - reset
     - request readies, output valids, ``pfc_valid`` and ``pready`` low while
       ``rst_core_n`` is low, no output valid until ready, and ready within
       ``NUM_STAT + 8`` cycles of release

Conservation requires that the ingress view (``GR + GS + GH``), the egress
view (``QR + QS``), both sets of port totals and the cells held in the buffer
model agree, that the pool uses equal the sums of their counters, and that no
count exceeds ``NUM_CELLS``.

A random release that must fail is built on a group that random traffic never
uses, so it always answers ``COUNT`` and never takes cells from a stored
packet.

Scenarios
~~~~~~~~~

A scenario is a coroutine that takes the environment. ``scenarios.run``
resets the engine, waits for ready, runs the scenario and fails the test with
the first mismatches. The environment gives a scenario these calls:

.. list-table::
   :header-rows: 1

   * - Call
     - Effect
   * - ``enqueue``, ``release``, ``release_fields``
     - queue a directed request on a lane and return its ticket
   * - ``send``
     - enqueue one packet and wait for its verdict
   * - ``batch``
     - offer up to two enqueues and two releases that must be accepted at one
       edge
   * - ``set_traffic``, ``set_ready``
     - valid rates of the random request lanes, ready probabilities of the
       outputs
   * - ``read``, ``write``, ``submit``
     - APB accesses, waited for or queued
   * - ``apply``
     - write the registers of a configuration that changed, then commit
   * - ``sweep``, ``conservation``, ``statistics``
     - read and check live counters, or read every statistic
   * - ``cycles``, ``until``, ``done``, ``drain``
     - wait for cycles, a condition, outputs, or an idle engine
   * - ``reset``
     - assert ``rst_core_n`` for some cycles in mid-traffic

A ticket records the accepting edge, the model's outcome and the output seen.
New tests (PFC incast, marking and statistics) add scenarios in the same form.

Running
~~~~~~~

The tests run under pytest from the repository root. ``make test`` runs every
test of ``dv``, the model self-tests and the commit-path unit testbench
included, with one pytest-xdist worker per core.

.. code-block:: text

   python3.11 -m pytest -n 4 dv/tests

A test that fails on a known defect stays in the suite and is listed in
``dv/known_issues.txt``, one line per test: its node id from the repository
root (or a prefix of it), then `` | `` and a one-line reason. Every test that
an entry matches runs as a non-strict expected failure, so it reports XFAIL or
XPASS and never fails the run. An entry that matches no collected test fails
the run, unless the command line leaves out the file that the entry names.

The suite hands out one test at a time to the workers, longest first. The first
four tests need two different Verilator builds, so that two workers start by
building in parallel instead of one waiting on the other's build lock. The
suite was timed from an empty ``build`` folder on two cores of a machine that
other jobs kept busy at a load of 23 to 35 on eight cores.

.. code-block:: text

   taskset -c 0,1 python3 -m pytest -n 2 dv --durations=40

.. list-table::
   :header-rows: 1

   * - Suite
     - Tests
     - Wall time
     - CPU time
   * - before the full-rate and power tests, builds with every file at ``-O1``,
       tests in file order
     - 104 passed
     - 70 min 20 s
     - 62 min 39 s
   * - with the full-rate and power tests, the start-up C++ at ``-O0``, longest
       tests first
     - 106 passed, 3 expected failures
     - 43 min 54 s
     - 44 min 55 s

Half of the CPU time, about 23 minutes, is the least wall time that two
otherwise idle cores can reach. The longest tests of the second run were the
two marking sweeps (1,062 s and 680 s), the power tests of the all-maximum and
all-minimum builds, each with its build (847 s and 471 s), and the commit-path
``full_rate`` run with its build (712 s). A run with eight workers was not made,
because the machine was not otherwise idle.

``WAVES=1`` records a VCD trace, ``BV_MAX_ERRORS`` sets how many mismatches
end a test early (200 by default) and ``BV_PLUSARGS`` adds simulator
plusargs. A failing test writes every mismatch to ``scoreboard_errors.txt`` in
its run folder (``build/sim/<build>/run/<module>.<test>``), next to
``sim.log``. A mismatching live counter read also gives the model's value one
cycle earlier, to tell a timing offset from a wrong count.

Test plan
---------

The top-level tests are in ``dv/tests`` and the commit-path unit tests in
``dv/unit/commit``. Every test has a fixed seed. The random tests use a random
configuration that obeys the configuration rule, random valid on every request
lane and random ready on every output. A test whose environment or results
need more room is described in a section of its own below, which also gives
its results.

.. list-table::
   :header-rows: 1

   * - File
     - Test
     - Builds
     - What it checks
     - Covers
   * - ``test_top_random.py``
     - ``test_random_lossy``
     - default, min, max
     - 8,000 cycles of mixed lossy traffic with backpressure, malformed
       requests and releases answered ``COUNT``, counter sweeps and
       statistic reads under traffic, then every packet released, all
       counters zero and statistic totals
     - random traffic target, DR3
   * - ``test_top_random.py``
     - ``test_random_commits``
     - default, max
     - 12,000 cycles with lossless groups, PFC and marking enabled, and four
       configuration changes under traffic in the shrink, wait, grow order
     - commits under traffic, DR3
   * - ``test_top_random.py``
     - ``test_reset_under_load``
     - default, min
     - reset in mid-traffic, an APB access held over the reset and all four
       request lanes valid through it, so that they complete in the first
       ready cycle, every packet admitted before the reset released again and
       answered ``COUNT``, conservation after it, then traffic again
     - DR16, reset under load
   * - ``test_top_latency.py``
     - ``test_latency``
     - default
     - every output ready, both enqueue lanes valid every cycle. Each verdict
       comes 5 cycles and each response 7 cycles after its request (at most 6
       to the verdict is required), request readies never fall, and two
       enqueues are accepted per cycle. The measured range is printed.
     - DR14
   * - ``test_top_accounting.py``
     - ``test_directed[both_views]``
     - default
     - reserve and shared charges of a group and a queue with different
       reserves, returns in reverse order in both views, two enqueues of one
       batch, an enqueue and a release of one batch
     - accounting rules, DR1 model check
   * - ``test_top_accounting.py``
     - ``test_directed[four_operations]``
     - default
     - two enqueues and two releases of one batch on one group and one queue
     - requests that meet
   * - ``test_top_accounting.py``
     - ``test_directed[pool_exact]``
     - default
     - lane 1 gets only what lane 0 left in the pool, and a release frees
       cells for the next batch only
     - ordering rules 2 and 4
   * - ``test_top_accounting.py``
     - ``test_directed[threshold_lag]``
     - default
     - thresholds of batch ``n`` leave out batch ``n - 1`` and include batch
       ``n - 2``, and both lanes share one threshold
     - ordering rule 3
   * - ``test_top_accounting.py``
     - ``test_directed[reasons_and_errors]``
     - default, min
     - every verdict reason and release error, the three error counters, queue
       drop and group overflow statistics, ``IRQ_STATUS`` and ``irq``
     - codes and errors
   * - ``test_top_accounting.py``
     - ``test_directed[commit_same_edge]``
     - default
     - a commit that completes at an edge where both enqueue lanes are accepted
       applies to both, not to the edge before, and a shadow write alone
       changes nothing
     - corner case of a commit between the lanes, ordering rule 5
   * - ``test_top_accounting.py``
     - ``test_directed[alpha_lowered]``
     - default
     - alpha cut below a queue's occupancy drops until the queue drains under
       the new threshold
     - corner case of alpha lowered
   * - ``test_top_accounting.py``
     - ``test_directed[headroom_release]``
     - default
     - a packet across reserve, shared and headroom, released before a later
       packet of its group, returns headroom first
     - corner case of a release partly in headroom
   * - ``test_top_accounting.py``
     - ``test_directed[reserve_beside_threshold]``
     - default
     - a queue under its reserve is admitted while its neighbour sits at its
       threshold
     - DR1
   * - ``test_top_accounting.py``
     - ``test_directed[pool_and_reserve_cut]``
     - default
     - shared pool size cut below its use, then group and queue reserves cut
       with cells in them, conservation after each step
     - DR8
   * - ``test_top_accounting.py``
     - ``test_directed[headroom_beside_lossy]``
     - default
     - three lossless groups into one queue fill headroom, then a lossy packet
       to another queue is admitted on the free shared pool
     - headroom and shared pools kept apart
   * - ``test_top_accounting.py``
     - ``test_directed[headroom_limit_lowered]``
     - default
     - a lossless packet that needs no headroom is admitted although its group
       is over a lowered headroom limit, and one that needs headroom is not
     - headroom check only when ``h > 0``
   * - ``test_top_accounting.py``
     - ``test_directed[reserve_over_threshold]``
     - default
     - a lossy packet inside its queue reserve is admitted although the queue's
       shared use is over its threshold
     - ``thresh_ok`` when ``e = 0``
   * - ``test_top_apb.py``
     - ``test_apb_map``
     - default, min
     - reset value of every register, field widths written all ones, every
       byte strobe pattern, ``pslverr`` for unlisted, outside-the-build,
       misaligned and read-only addresses with nothing changed, W1C, read to
       clear, commit with bit 0 clear, shadow read back
     - register map
   * - ``test_top_full_rate.py``
     - ``test_full_rate``
     - default
     - 200,000 cycles with two enqueues and two releases accepted in every
       cycle and requests colliding on one group and queue, described under
       Full-rate test
     - DR14, requests that meet
   * - ``test_top_power.py``
     - ``test_enabled_fraction``, ``test_cg_force``
     - default, min, max
     - enabled-flop fraction of the whole block at 10% offered load, and the
       same outputs with ``CG_FORCE`` set, described in the clock gating
       document under Measurement
     - clock gating
   * - ``test_top_cg_toggle.py``
     - ``test_cg_toggle``
     - default (two seeds), min
     - random traffic on all four request lanes for 24,000 cycles (40,000 on
       the all-minimum build), with random ready on every output, MAC stalls
       on the PFC streams, lossless groups, commits of a few fields and two
       shrink, wait, grow commits, and statistic reads. ``CTRL`` is written
       every 1 to 200 cycles to set or clear ``CG_FORCE``, with random
       reserved bits and byte strobes, and now and then in a burst of 4 to
       16 flips on consecutive accesses. Some writes follow another on the bus,
       sit directly before or after a ``COMMIT`` access (one APB port cannot
       complete both at one edge), or complete within one edge of a predicted
       XOFF change. Every output is compared with the model in every cycle.
       In a quarter of the 400-cycle phases every output is held ready, and
       from 64 cycles in every request ready must stay high and every verdict
       and response must come at 5 and 7 cycles. The run needs each state in
       at least 10% of its cycles, at least 50 writes that change the bit,
       and a change at an edge where an XOFF state changes.
       ``BV_CG_TOGGLE_CYCLES`` overrides the length of the run.
     - clock gating, ``CG_FORCE`` changed under traffic
   * - ``test_top_stat_flush.py``
     - ``test_stat_flush``
     - min, default
     - one statistic or error counter (overflow, marks, drops of the three
       reasons on one queue, errors on all four lanes) is read over APB at
       every offset from its flush across a whole flush round while traffic
       hits it at full rate, including reads issued the cycle after its
       write-back and back-to-back reads. Every value read must equal the
       model's unread count in some cycle of the access, and ``irq`` is
       compared in every cycle while ``IRQ_STATUS`` is cleared at random.
     - statistics flush and read, the forward of a written bank word
   * - ``test_top_config_traffic.py``
     - ``test_config_traffic``
     - min, default, max
     - commits queued back to back under full traffic on all four lanes, with
       backpressure phases and PFC streams held or stalled. Pools, reserves,
       headroom limits and alphas are shrunk below their use and grown back,
       selects, PFC fields, curves at their extremes and ``CG_FORCE`` are
       changed, and commits land on XOFF changes. Every counter reads zero
       after the drain.
     - configuration changes under traffic
   * - ``test_top_ecn_extremes.py``
     - ``test_ecn_extremes``, ``test_ecn_unsorted``
     - min, default, max
     - every curve, slope, EWMA weight and enable field at its extremes, with
       the probability at, one below and one above the lane's LFSR word, and
       knees in any order. Every mark is compared with the model.
     - marking curve boundaries
   * - ``test_top_over_release.py``
     - ``test_over_release``
     - min, default
     - releases at, below and above the charged count, alone, paired in one
       batch and beside an enqueue of the same batch, under full traffic with
       random backpressure on every output. A release larger than its count
       is answered ``COUNT`` and changes nothing. Verdicts and responses of an
       empty, ready output lane come at exactly 5 and 7 cycles.
     - release rejected whole
   * - ``test_top_live_timing.py``
     - ``test_live_timing``
     - min
     - every live counter read with its setup edge 0 to 8 edges after the
       request that changes it, against the model's value in the cycles of
       the access
     - live counter timing
   * - ``test_top_apb_protocol.py``
     - ``test_apb_protocol``
     - default, min, max
     - an APB4 master with 0 to 5 idle cycles before each setup phase, psel
       held high between back-to-back transfers and random values on every
       other bus signal while psel is low, every ``pprot`` value, and every
       ``pstrb`` value on ``COMMIT``, ``IRQ_ENABLE``, ``IRQ_STATUS`` and the
       shadowed registers. Reads of every register kind, writes to read-only,
       read-to-clear and live counter registers, misaligned addresses,
       entries outside the build and register addresses with one more address
       bit set, under traffic, with statistics reads in the bursts for wait
       states. ``pslverr``, read data and statistics totals are compared with
       the model, ``IRQ_STATUS`` reads and ``irq`` in every cycle exactly.
     - APB4 protocol, register decode
   * - ``test_top_apb_protocol.py``
     - ``test_irq_sources``
     - min, default
     - each of the three interrupt sources raised by its own request, with a
       W1C write of its bit set up 0 to 8 edges after the request so that
       some completions meet the event at edge ``n + 4``, with the bit clear
       and already set, ``IRQ_ENABLE`` changed with byte strobes while bits
       are set, and all three sources at once under every enable value.
       Batches then carry up to four errors each, with the three error
       counters read around the edges where they count them, and each counter
       read after 8 idle cycles must return every event not yet read.
       ``irq`` is compared with the model in every cycle, and the run needs at
       least 3 W1C writes that meet their event per source.
     - interrupts, W1C race
   * - ``test_top_reset_phases.py``
     - ``test_reset_phases``
     - min, max
     - reset asserted for 1, 2 and 5 cycles in full traffic, in XOFF, at each
       of 5 edges around a ``COMMIT`` and a statistics read held by the
       master, and three times before the engine is ready. Accesses are set
       up soon after the release and at every other edge around the end of
       the bank sweep, and a pulse on ``rst_core_n`` inside one clock phase
       meets ``irq`` high. Request readies, output valids, ``pfc_valid``,
       ``pready`` and ``irq`` are checked in every cycle of the reset and up
       to ready, the readiness time against ``NUM_STAT + 8``, held accesses
       and requests in the first ready cycles, and all counters empty after
       traffic again.
     - reset in mid-operation, readiness time
   * - ``test_top_pfc_ports.py``
     - ``test_pfc_ports``
     - max, min
     - eight rounds of fill, hold and drain on the lossless groups of all 8
       ports, with one refresh interval on the refreshing ports. The PFC
       streams stall for whole frames at random per port with one stream
       held, or in every other round each port's ready is drawn anew in every
       cycle. Commits while groups are in XOFF move priorities to a lossy or
       another lossless profile, make a profile lossy, disable two ports and
       change quanta and refresh. PFC payloads are compared with the model in
       every cycle, and the run needs edges with 3 or more XOFF changes,
       changes on 2 or more ports (on the all-maximum build), and 3 or more
       refreshes falling due together. Drop and XOFF-time statistics are read
       back to back during the fill and hold, and ``IRQ_STATUS`` and
       ``IRQ_ENABLE`` are written every 10 to 80 cycles.
     - PFC on the all-maximum build
   * - ``test_top_dt_alpha.py``
     - ``test_dt_alpha``
     - min, default
     - lossy traffic at full enqueue rate with queue alphas 0 to 7 in four
       sets, with both lanes on one group, on two groups of one port and on
       every group, the shared pool within 64 cells of full. The pool is
       6,144 cells on the default build, so that alpha 7 meets the
       saturated threshold. Drop statistics are read back to back, and
       directed batches at the end pass a high threshold but not the exact
       pool check. The run needs
       an admit and a ``DROP_THRESH`` at every alpha and a ``DROP_POOL``.
     - dynamic threshold, every alpha
   * - ``test_top_pfc.py``
     - ``test_incast``
     - default
     - 20,000 cycles of the incast described under Incast. No lossless frame is dropped, every
       crossing is presented within 4 cycles of its update landing, at least
       10 crossings occur and a maximum-frame stall is seen. Counters are
       empty after the drain, and statistic reads add up to the model's
       totals with PFC disabled.
     - lossless incast target, DR10, DR13
   * - ``test_top_pfc.py``
     - ``test_directed[refresh_while_stalled]``
     - default
     - a refresh timer expires while the stream is held low. The request
       rises ``PFC_REFRESH`` cycles after the take and holds its payload
       through the stall, is taken at the first ready edge, and the timer
       reloads from that take.
     - corner case of a refresh under a stall
   * - ``test_top_pfc.py``
     - ``test_directed[change_during_stall]``
     - default
     - XOFF then XON, and XON then XOFF, under a stalled stream. The payload
       changes while valid stays high, and one take delivers only the newer
       state.
     - newer state replaces an older one, DR10
   * - ``test_top_pfc.py``
     - ``test_directed[commit_lossy]``
     - default
     - a commit that makes a group in XOFF lossy. Exactly one XON is taken,
       at the second edge after the commit, and no refresh follows.
     - DR9
   * - ``test_top_pfc.py``
     - ``test_directed[pfc_disabled]``
     - default
     - the same with ``PFC_CTRL.ENABLE`` cleared
     - DR9
   * - ``test_top_pfc.py``
     - ``test_directed[empty_group]``
     - default
     - with the whole pool taken by a lossy group, an empty lossless group
       with a threshold of 0 is not in XOFF. A group with 2 shared cells and
       an XON level of 0 stays in XOFF, and leaves it with one XON once
       empty, although its threshold is below its ``XON_OFFSET``.
     - DR2
   * - ``test_top_pfc.py``
     - ``test_directed[reset_in_xoff]``
     - default
     - reset while a group is in XOFF with a refresh pending on a held
       stream. An APB access and two enqueues held over the reset complete in
       the first ready cycle, no PFC request follows the reset, and the group
       crosses again once configured.
     - reset in mid-operation
   * - ``test_top_ecn.py``
     - ``test_marking[instantaneous-701-<depth>]``,
       ``test_marking[ewma-702-<depth>]``
     - default
     - mark fraction at 9 depths along one four-segment curve, one test per
       depth and mode, over 100,000 releases per depth, within 1 percentage point of the curve, checked
       with NumPy. Every mark is compared with the model. The queue is held
       at each depth with two enqueues and two releases of one cell in every
       batch, and in EWMA mode (weight 3) the average settles before the
       count starts.
     - marking accuracy target, DR5
   * - ``test_top_ecn.py``
     - ``test_directed[kmin_equals_kmax]``
     - default
     - ``K0`` to ``K4`` equal, releases at depths 42 down to 38 mark exactly
       at and above the step
     - corner case of Kmin equal to Kmax
   * - ``test_top_ecn.py``
     - ``test_directed[pmax_full]``
     - default
     - a segment that starts at ``0xFFFF`` and one that saturates to it mark
       every one of 4,000 releases each
     - corner case of Pmax at 100%
   * - ``test_top_ecn.py``
     - ``test_directed[never_marked]``
     - default
     - non-ECT releases, releases of an ECN-disabled queue and releases
       answered with an error are never marked, mixed with compared releases
       so that a lane that steps when it must hold still is caught
     - marking rules, LFSR lanes
   * - ``test_top_ecn.py``
     - ``test_directed[ewma_converges]``
     - default
     - a queue held at 100 cells from an average of 0. Every read of
       ``QCNT_EWMA`` lies on the path of the update formula, and the average
       settles at its fixed point.
     - DR5
   * - ``test_top_ecn.py``
     - ``test_directed[two_in_one_batch]``
     - default
     - two releases of one queue in one batch both mark at the start depth
       of a step, and in EWMA mode the average takes one update
     - DR7, requests that meet
   * - ``test_top_ecn.py``
     - ``test_directed[back_to_back_ewma]``
     - default
     - releases of one queue in three consecutive batches at weight 0 see
       the averages 21, 20 and 19 against a step at 20 and mark 1, 1 and 0
     - DR4
   * - ``test_top_ecn.py``
     - ``test_directed[weight_change]``
     - default
     - weights 7, 10, 0, 15 and 2 committed while a queue is held at a
       settled depth leave ``QCNT_EWMA`` unchanged
     - EWMA weight change
   * - ``test_top_mark_boundary.py``
     - ``test_mark_boundary``
     - default, min
     - ``P0`` of a flat curve set to the word the lane compares next, one
       below it and one above it, three times on each release lane. The
       release marks exactly when the word is at most ``p``.
     - marking rule at equality, LFSR lanes
   * - ``test_top_stat.py``
     - ``test_statistics``
     - default, min
     - 12,000 cycles of every request lane valid and every output ready with
       a configuration in which most operations count (drops of all three
       kinds, marks at probability ``0xFFFF``, headroom overflows, malformed
       requests, releases answered ``COUNT``, groups in XOFF). Statistics are
       read back to back under traffic, and every kind is read at an edge
       where one of its events lands. The reads of every statistic and error
       counter add up to the model's total.
     - clear-on-read, DR6
   * - ``test_top_cover.py``
     - ``test_directed[commits_two_apart]``
     - default
     - random traffic with marking, then four rounds of rotated curves and a
       new EWMA weight, each committed by two ``COMMIT`` writes with no idle
       cycle between them. The two commits must complete two edges apart.
     - ``c_commit_two_apart``
   * - ``test_top_saturation.py``
     - ``test_saturation[errors-<build>-<seed>]``,
       ``test_saturation[statistics-<build>-<seed>]``
     - min, default
     - ``HDRM_OVF_COUNT``, ``REL_ERR_COUNT`` and ``MALFORMED_COUNT``, then a
       queue drop and a group headroom overflow statistic. Each is set by a
       deposit a few counts below ``0xFFFFFFFF`` with the engine idle, which
       the model takes over, and events are then driven at the highest rate
       to stay below, reach and pass the limit, and once for several flushes
       of the statistics accumulator. Every read must equal the model's value
       and hold ``0xFFFFFFFF`` once the limit is passed, and after the read
       clears it the counter counts from zero again.
     - saturation of the error counters and statistics
   * - ``test_top_saturation.py``
     - ``test_saturation[traffic-<build>-<seed>]``
     - min, default
     - ``MALFORMED_COUNT`` and a queue drop statistic are set 5 counts below
       ``0xFFFFFFFF``, then driven at full rate for 160 cycles with two bursts
       of four back-to-back reads. Each read must match the model for a cut
       in one cycle of its access, the first must return ``0xFFFFFFFF``, and
       exactly the events past the limit before its cut are lost. A read after
       the drain fixes the cut.
     - saturated read under traffic
   * - ``test_top_saturation.py``
     - ``test_saturation[xoff-<build>-<seed>]``
     - min, default
     - ``G_XOFF_CYCLES`` of one group is set below, at and past the limit and
       driven by a held XOFF, then read exactly after a drain and cleared. A
       saturated read while XOFF is held is followed by back-to-back reads,
       each checked against the model in the same way.
     - saturation of the XOFF time statistic
   * - ``test_regs_header.py``
     - ``test_header_is_current``, ``test_first_line_names_the_generator``,
       ``test_header_compiles_and_matches``
     - none
     - the committed ``include/bv_regs.h`` equals what
       ``scripts/gen_regs_h.py`` writes and names it in its first line.
       Compiled with gcc, its macros give the values of ``bv_defs.vh``, the
       addresses of the register tables of the interface specification and
       the fields of ``BUILD``.
     - register header
   * - ``test_commit.py``
     - ``test_commit[<build>-<test>]``
     - default, min, max
     - ``full_rate``, ``mixed_lanes`` and ``reset_under_traffic`` on the
       commit path alone, described under Commit-path unit testbench
     - commit path, ordering rules, requests that meet

Lossless, marking and statistics tests
--------------------------------------

The PFC, marking and statistics tests (``dv/tests/test_top_pfc.py``,
``test_top_ecn.py`` and ``test_top_stat.py``) run on the top-level
environment without changes to it. The scoreboard checks every verdict,
response, register read and PFC payload against the reference model as in the
other top-level tests, and each test adds checks of its own that are worked
out from the interface specification.

MAC model
~~~~~~~~~

``dv/tb/mac.py`` replaces the random ``pfc_ready`` of the environment with a
model of the MAC of every port. ``MacEnv`` is the environment with this model
and with hooks that a test can run in every cycle. Line rate is 100 Gb/s at
333 MHz, which is 37.5 bytes per cycle, and a frame occupies the wire for its
length plus 20 bytes of preamble and gap.

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - request stream
     - ``pfc_ready`` of each port is open, held low, or stalled at random.
       A random stall starts in a ready cycle with a set probability and lasts
       the wire time of a whole frame of 64 to 9,216 bytes (up to 247 cycles).
       The first cycle after a stall is always ready, because a pause frame
       goes out between data frames. A take makes the stream busy for the
       3 cycles of a 64-byte pause frame.
   * - takes
     - every transfer is recorded with its edge, class enables and quanta
   * - link partner
     - each port and priority has a pause timer that acts on a taken payload
       a set delay after the take. Quanta ``q`` pause the priority for
       ``q`` times 512 bit times (1.71 cycles each), and quanta 0 end the
       pause.
   * - trace
     - on request, the presented payload of every cycle in which it changes

Incast
~~~~~~

Ports 0, 1 and 2 send on priority 3, whose group profile is lossless, to
queue 3 of port 3. Each link partner starts frames back to back at line rate
while its priority is not paused. Half of the frames are 64 bytes, and the
others are spread up to 9,216 bytes. Port 3 releases the oldest packet of the
queue at its own line rate. Every request stream stalls at random with a
probability of 0.02 per cycle, and every partner acts on a pause frame
100 cycles after the take.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``SHARED_POOL_SIZE``
     - 1,500
   * - group profile of the incast groups
     - reserve 8, alpha 1/4, ``XON_OFFSET`` 32, ``HDRM_LIMIT`` 197
   * - ``HDRM_POOL_SIZE``
     - 591 (three times the limit)
   * - ``PFC_QUANTA``, ``PFC_REFRESH``
     - ``0x0400`` (1,748 cycles), 600 cycles

The headroom of a group must hold every cell that can arrive between the
crossing and the moment the partner stops. The window is the sum of these
terms, 360 cycles in the incast:

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - batches already charged when the crossing lands
     - 4
   * - XOFF presentation bound of the requirements
     - 4
   * - longest stall of the request stream (one 9,216-byte frame)
     - 247
   * - pause frame in progress
     - 3
   * - reaction delay of the partner
     - 100
   * - wait for a free enqueue lane
     - 2

Minimum frames put the most cells on the wire, one cell per 2.24 cycles, so
the limit is the window times 0.446 cells per cycle, rounded up, plus one
maximum frame (36 cells) that is already on the wire. The quanta must outlast
a refresh interval, a stall, a pause frame and the delay, so that a partner
never resumes while its group stays in XOFF.

The test measures the XOFF latency from the counters alone. After each batch
it evaluates the set and clear conditions of the specification on the
counters as the model leaves them, which the engine shows 4 edges later. The
first cycle in which a group out of XOFF meets the set condition is the edge
where the crossing update lands. The latency runs from that edge to the first
cycle in which the port presents the priority with nonzero quanta. The XOFF
state derived this way is also compared with the model in every cycle.

Results
~~~~~~~

The figures below come from the default build unless noted.

.. list-table:: Incast
   :header-rows: 1

   * - Measure
     - Result
   * - frames and cells admitted
     - 528 frames, 3,792 cells in 24,467 cycles
   * - lossless drops
     - 0
   * - XOFF crossings
     - 41
   * - XOFF latency, worst and mean
     - 1 cycle, 1.00 cycle (bound 4)
   * - pause frames taken
     - 128, of which 87 XOFF
   * - peak headroom use per group
     - 41, 50 and 36 cells of 197
   * - longest stream stall
     - 247 cycles

.. list-table:: Mark fraction against the curve, 100,000 releases per depth
   :header-rows: 1

   * - Depth
     - Probability
     - Curve
     - Instantaneous
     - EWMA
   * - 64
     - ``0x0800``
     - 0.0313
     - 0.0312
     - 0.0312
   * - 90
     - ``0x1840``
     - 0.0947
     - 0.0945
     - 0.0946
   * - 128
     - ``0x3000``
     - 0.1875
     - 0.1874
     - 0.1875
   * - 150
     - ``0x4080``
     - 0.2520
     - 0.2522
     - 0.2523
   * - 192
     - ``0x6000``
     - 0.3750
     - 0.3755
     - 0.3755
   * - 230
     - ``0x8600``
     - 0.5234
     - 0.5234
     - 0.5234
   * - 256
     - ``0xA000``
     - 0.6250
     - 0.6250
     - 0.6250
   * - 280
     - ``0xD00C``
     - 0.8127
     - 0.8130
     - 0.8130
   * - 300
     - ``0xF816``
     - 0.9691
     - 0.9689
     - 0.9689

The largest error is 0.049 percentage points (depth 192, instantaneous), and
0.048 in EWMA mode. These figures come from the ``make test`` step of the
``.ci/run`` that the README reports. Each sweep takes about 450,000 cycles
with both release lanes busy in every cycle, and its run time is given under
Running. Every other test of the three files finishes within 20 s.

.. list-table:: Statistics under full event rate, 12,000 cycles
   :header-rows: 1

   * - Build
     - Operation events per cycle
     - Cycles in XOFF, summed over groups
     - Statistic reads under traffic
   * - default
     - 2.83
     - 11,984
     - 3,330
   * - min
     - 3.08
     - 8,358
     - 3,593

Full-rate test
--------------

``test_full_rate`` (``dv/tests/test_top_full_rate.py``) holds both enqueue lanes
and both release lanes valid and every output ready in every cycle of a
200,000-cycle window on the default build. Every verdict, response and PFC
output is compared with the reference model.

Configuration
~~~~~~~~~~~~~

The group profiles alternate between lossy and lossless, and the priorities of
each port select them in turn, so half of the groups are lossless. Every queue
profile but one has marking enabled, every second one on the EWMA, and the four
curves start at 64, 128, 256 and 512 cells. The shared pool holds half of
``NUM_CELLS`` and the headroom pool one eighth. PFC is enabled on every port
with a refresh interval of 150 cycles.

Traffic
~~~~~~~

Each batch takes one of three shapes.

.. list-table::
   :header-rows: 1

   * - Shape
     - Share
     - Enqueues
     - Releases
   * - one counter
     - 35%
     - both on one group and one queue
     - both from the cells that the same group holds in that queue
   * - same queue
     - 45%
     - both on one queue, from different groups
     - both from one queue
   * - spread
     - 20%
     - any group and queue
     - any stored cells

Requests go to four hot flows (a group and a queue), of which at least one
group is lossless and one lossy, and two share their queue. The flows change
with each phase of 2,000 to 8,000 cycles, and each phase sets a buffer level
between 2% and 130% of ``NUM_CELLS``.

An admitted packet is stored 6 cycles after its acceptance, once its verdict is
taken. A release returns the oldest stored cells of a flow, 1 to 3 cells while
the buffer holds less than the level of the phase and 32 to 63 cells above it,
across packets of the flow where needed. Both request streams stay full
whatever share of the enqueues is dropped. The window starts after 32 cycles of
enqueues alone, which fill the buffer.

Running ahead of the simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test replaces the per-cycle calls of the environment for the window. The
model runs up to 2,000 edges ahead: the test draws the requests of each edge,
steps the model, and stores the expected verdicts, responses and PFC outputs.
In each cycle the testbench writes the request fields that changed and reads
the request readies, both output lanes of each kind and the PFC valid and class
enables. The PFC quanta are read only in cycles where a class is enabled. Every
2,000 cycles the stored outputs are compared with the expected ones. After the
window the environment takes the clock loop back, releases every stored cell,
checks that every counter is zero and reads every statistic.

.. list-table::
   :header-rows: 1

   * - Observed
     - Compared
   * - request readies
     - high in every cycle. A planned request that is not accepted ends the
       test, because nothing after it can be compared.
   * - verdicts and responses
     - tag, admit and reason, or tag, mark and error, in request order per
       lane, exactly 5 and 7 cycles after acceptance (at most 6 to the verdict
       is required)
   * - PFC
     - valid and class enables in every cycle, quanta where a class is enabled
   * - traffic
     - two enqueues and two releases accepted in every cycle of a window of
       at least 200,000 cycles, every release of stored cells answered
       without an error, same-queue pairs in more than half of the batches,
       at least one batch with all four requests on one group and queue, and
       at least one admit, drop, mark, lossless enqueue and PFC request
   * - end of test
     - every counter zero, conservation, and the reads of every statistic
       adding up to the model's totals

``BV_FULL_RATE_CYCLES`` overrides the length of the window for a quick run,
which then fails on the length of its window.

.. list-table:: Full-rate test, seed 901
   :header-rows: 1

   * - Measure
     - Result
   * - batches by shape
     - 69,850 one counter, 90,194 same queue, 39,988 spread
   * - batches with all four requests on one group and queue
     - 29,223 of the 200,000 in the window. A one-counter batch releases
       from another flow when the drawn one holds no cells old enough.
   * - enqueues
     - 400,064, of which 207,737 lossless, 276,476 admitted
   * - drops
     - 78,210 ``DROP_THRESH``, 205 ``DROP_POOL``, 45,173 ``DROP_HDRM``
   * - releases
     - 400,000, all answered without an error, 16,214 marked
   * - cycles with a PFC request
     - 10,492
   * - latency
     - every verdict 5 cycles and every response 7 cycles after its request
   * - window
     - 181 s of wall time and 116 s of CPU time, with two cores shared by
       other jobs. The model and the traffic took 45 s of it, the comparison
       4 s.

Commit-path unit testbench
--------------------------

The commit path (``bv_commit``, which holds ``bv_adm`` and ``bv_acct``) is the
only unit with a testbench of its own. The testbench drives the four S0 lanes
and the active configuration buses directly and compares the verdicts, release
results, events and every counter of the unit with the transaction-level
reference model (``dv/model/bv_model.py``) in every cycle. It is written from
the interface specification and the unit's port list, and it lives in
``dv/unit/commit``.

.. list-table::
   :header-rows: 1

   * - File
     - Function
   * - ``test_commit.py``
     - pytest entry. Builds ``bv_commit`` with Verilator from the file list
       that holds it (``rtl/commit.f``) and, when present, the bound checker
       ``dv/sva/bv_commit_checker.sv``, then runs each test with its seed
   * - ``commit_bench.py``
     - clock and reset, the per-cycle coroutine, all checks, coverage counts
       and the three cocotb tests
   * - ``commit_cfg.py``
     - configuration in field form, its register writes and ``cfg_*`` buses,
       random sets and random changes under traffic
   * - ``commit_stim.py``
     - batch shapes, admitted packets per flow and the releases taken from
       them

Each build has its own folder under ``build/unit_commit`` and is rebuilt only
when a source changes. Verilator runs with ``--assert``, ``--x-assign unique``
and ``--x-initial unique``, warnings stay fatal, and every simulation starts
from random register contents (``+verilator+rand+reset+2``) with the seed of
its test.

Driving the unit
~~~~~~~~~~~~~~~~

Cycles are numbered as the edges of the ordering model. One coroutine runs at
every falling edge of ``clk``. In cycle ``n`` it first samples every output,
then places batch ``n`` on the ``top_*_s0`` lanes, so the unit takes it at edge
``n + 1`` exactly as it would take its S0 registers. Lanes without an operation
carry random payloads. The coroutine then hands the APB access completing at
edge ``n`` and batch ``n`` to ``apb_write`` and ``step`` of the model.

The testbench keeps the configuration twice: as software writes it, one APB
write per access with two to four cycles between accesses, and as the active
set it drives on the ``cfg_*`` buses. A ``COMMIT`` write at edge ``n`` changes
the buses in cycle ``n``, so batch ``n`` uses the new set, as rule 5 of the
ordering model in the interface specification requires. Random sets keep every
reserve at or below ``NUM_CELLS / 4`` divided by the number of groups (at most
256), the shared pool at or below half of ``NUM_CELLS`` and the headroom pool
at or below a quarter. The configuration rule then holds through any sequence
of commits, including a cut while cells still sit in a reserve, and no count
can exceed ``NUM_CELLS``.

Checks
~~~~~~

All values for batch ``n`` are compared in cycle ``n + 3``, except the end
depth, which needs the model's counts of cycle ``n + 4`` and is compared one
cycle later from the value sampled in cycle ``n + 3``.

.. list-table::
   :header-rows: 1

   * - Output
     - Expected value
     - Checked
   * - ``adm_vrd_valid_s3``, ``adm_rel_valid_s3``
     - the lanes of batch ``n``
     - every cycle
   * - ``adm_vrd_admit_s3``, ``adm_vrd_reason_s3``, ``adm_vrd_tag_s3``
     - the model's verdict
     - valid lanes
   * - ``adm_rel_error_s3``, ``adm_rel_tag_s3``, ``adm_rel_ect_s3``
     - the model's response error, the request's tag and ECT bit
     - valid lanes
   * - ``adm_rel_queue_s3``, ``adm_rel_curve_s3``, ``adm_rel_ecn_en_s3``,
       ``adm_rel_ewma_en_s3``
     - dense queue index and its queue profile in the batch's set
     - valid lanes without ``MALFORMED``
   * - ``adm_ewma_weight_s3``
     - the batch's weight, limited to 10
     - cycles with a release
   * - ``adm_drop_valid_s3``, ``adm_hovf_valid_s3``, ``adm_relerr_valid_s3``,
       ``adm_malformed_s3``
     - from the verdict reason and the response error
     - every cycle
   * - ``adm_drop_queue_s3``, ``adm_hovf_group_s3``
     - dense queue or group of the request
     - lanes with the event
   * - ``acct_rel_depth_s3``
     - ``QR + QS`` of the release's queue from ``counter()`` in cycle ``n + 3``
     - valid lanes without ``MALFORMED``
   * - ``acct_rel_depth_end_s3``
     - the same from ``counter()`` in cycle ``n + 4``
     - valid lanes without ``MALFORMED``
   * - every ``acct_*`` counter bus
     - ``counter()`` after ``step`` of the same cycle, which includes batches
       up to ``n - 4``
     - every cycle, whole bus
   * - flags and counter buses during reset
     - zero
     - every cycle in reset

The model has no port-level view of the unit, so part of the expected values
comes from the specification. The event flags follow from the verdict reason
and response error (a drop is every reason but ``ADMIT`` and ``MALFORMED``),
the queue and group indices follow the dense encoding of the microarchitecture,
and the profile bits and weight are taken from the active set the testbench
drives. The depths are read from ``counter()`` at the lag of the pipeline. The
counter buses are repacked each cycle from the entries the batch four cycles
back can change, and every entry is read again from the model every 64 cycles.

A failure is logged with the cycle, the batch, the expected and the seen value,
the batch's four operations and the counts and profiles of its groups and
queues at the start of the batch. A test stops after 200 failures.

Traffic
~~~~~~~

Every batch takes one of five shapes: all four operations on one group and one
queue, both enqueues on one group, both enqueues on one queue, enqueue and
release lane 0 on one flow, or spread. Most operations go to one to three hot
groups and queues, which change with each phase of 500 to 5,000 cycles.
Lengths run from 1 to 63 cells. Admitted packets are kept per flow in arrival
order, and a release takes a whole packet, part of one, or the whole flow. Each
phase sets a target occupancy between zero and 1.5 times the configured
capacity, and releases are small while the buffer is below it. About 5% of the
releases ask for more cells than the group or queue holds, and 2% of all
operations are malformed (length 0, or a port, priority or queue outside the
build). ``mixed_lanes`` doubles both shares.

Configuration changes arrive at random edges while traffic runs. The first
change after a reset writes a whole random set. Each later one cuts the shared
or headroom pool below its current use, changes alphas, reserves, headroom
limits or the lossless bit, moves groups and queues between profiles, or
changes the marking fields, and some change nothing. A change starts with a
probability of 1/150 in every cycle without APB traffic (1/60 in
``mixed_lanes``), its writes follow in random order, and the commit comes 1 to
40 cycles after the last write.

Tests and seeds
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Seed
     - Cycles
     - Traffic
   * - ``full_rate``
     - default, min, max
     - 11, 12, 13
     - 200,000, 60,000, 40,000
     - two enqueues and two releases in every cycle
   * - ``mixed_lanes``
     - default, min, max
     - 21, 22, 23
     - 40,000, 20,000, 20,000
     - every lane valid at 10 to 90%, idle stretches and more frequent
       configuration changes
   * - ``reset_under_traffic``
     - default, min, max
     - 31, 32, 33
     - 30,000, 15,000, 15,000
     - full rate, four resets asserted at random points in a cycle, and
       releases of packets admitted before each reset

The default ``full_rate`` run must also reach every split of enqueue lane 0
while lane 1 is on the same group: for a lossy group, reserve only, reserve and
shared, and shared only, each admitted, and the threshold and pool drops; for
a lossless group, every combination of reserve, shared and headroom parts that
is admitted, and a headroom drop after a headroom or shared and headroom split.
It must also see lane 1 dropped behind an admitted lane 0 and admitted behind a
dropped lane 0. The split is worked out from the counts at the start of the
batch and the shared use of batch ``n - 2``. ``BV_COMMIT_CYCLES`` overrides the
cycle count of every run.

Not covered
~~~~~~~~~~~

The unit testbench does not cover the register block, APB decoding or byte
strobes (the testbench drives the active set itself), request backpressure,
marking, the EWMA and the LFSR lanes (``bv_ecn``), PFC, the statistics bank
and the clock enables. Configurations that break the configuration rule are
not generated, because their behaviour is undefined. These are left to the
top-level testbench.

Mutants
-------

The mutant table, ``dv/mutants/mutants.tsv``, holds deliberate one-line faults
in the RTL. They are test bugs kept to measure the tests and none of them is a
fault of the design. Each row is applied to a copy of the design and run
against the one test case that must fail on it, and the sources are never
changed. ``make mutants`` runs every row that stands, and CI runs it after
``make test``.

.. list-table:: Columns
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - ``m`` and a three-digit number, which is also the row's selector value
   * - ``unit``
     - the unit that owns the file
   * - ``file``, ``line``
     - the source file and the line the old text had when the row was drawn
   * - ``old``, ``new``
     - the line as drawn, trimmed and without its comment, and the line with
       the fault
   * - ``test``
     - the pytest node that kills the row, or the eqy script of an
       equivalent row
   * - ``state``
     - ``stands``, ``equivalent``, ``waived``, ``gone`` or ``nobuild``
   * - ``reason``
     - why a row is equivalent, waived, gone or does not build

.. list-table:: States
   :header-rows: 1

   * - State
     - Meaning
     - Run as
   * - ``stands``
     - the fault must be killed by its test
     - the test, which must fail
   * - ``equivalent``
     - the fault cannot change the design's behaviour, and a proof in
       ``dv/mutants/`` shows it
     - the proof, which must pass
   * - ``waived``
     - a survivor accepted for the reason given. At most two rows may be
       waived.
     - the test, either outcome
   * - ``gone``
     - the old text is no longer in the file, and the row has left the table
     - not run
   * - ``nobuild``
     - the mutated design does not build, and the row has left the table
     - not run

Drawing
~~~~~~~

``scripts/mutants.py draw`` draws the rows. The candidates are the lines of
the unit files in ``rtl/bv.f`` outside ``rtl/common/`` to which at least one
operator applies. Declarations, port lists, loop headers and lines that name a
reset are left out, and so are lines that only load a constant, which are
reset and default values. A line is control logic when it holds a condition
(``if``, ``case``, ``?:``) or names a valid, ready, enable, state or select
signal, and data otherwise. The candidates are put in order by ``shuf``, whose
random source is ``openssl enc -aes-256-ctr`` keyed by the seed
``belvedere-tm``, and rows are taken from the front of that order by class.

.. list-table:: Operators, in the order they are tried
   :header-rows: 1

   * - Operator
     - Fault
   * - ``eq_ne``
     - ``==`` and ``!=`` swapped
   * - ``lt_le``
     - ``<`` and ``<=`` swapped, likewise ``>`` and ``>=``
   * - ``and_or``
     - ``&`` and ``|`` swapped, likewise ``&&`` and ``||``
   * - ``add_sub``
     - ``+`` and ``-`` swapped
   * - ``invert_cond``
     - the condition of an ``if`` or ``?:`` inverted
   * - ``stuck_enable``
     - an enable, valid, ready, load, push or pop term tied to 0 or 1
   * - ``off_by_one``
     - a constant moved by one

Row ``k`` takes the first operator that applies, starting at position
``k mod 7``. Only the expression side of a line is touched, and never an
index, a part-select or a replication count.

The first draw took 30 rows, half of them control logic. A row leaves the
table only when its old text is gone from its file or the mutated design does
not build. It keeps its line with the state and the reason, so the table
records every row ever drawn. A later draw uses the same script and the same
seed, skips every line whose text is already in the table, and adds just
enough rows of each class to bring the rows that stand back to 15 control and
15 data. The header of the table records each draw with its seed and command,
and the table is committed before its new rows are run.

Finding a row
~~~~~~~~~~~~~

The RTL keeps changing under the table, so a row is found by its old text and
not by its line number. The old text must match a whole line of the named
file exactly, after trimming and without its comment. When it matches more
than one line, the one nearest to the recorded line is taken. When it matches
none, the row is reported ``gone``, which fails the run until the row is
marked and replaced by a new draw. After a change to the RTL the table is run
again as it is, and rows that left are replaced in four steps, each committed
before the next.

#. ``scripts/mutants.py run --prune`` marks the rows that are gone or no
   longer build, with a plain reason that can be edited.
#. ``scripts/mutants.py draw`` adds the rows that bring the table back to 30.
   Each new row names a suggested test case.
#. ``scripts/mutants.py run --ids <new rows> --tests <test cases>`` runs the
   new rows against every candidate test case, and the fastest that kills each
   row goes into its ``test`` column.
#. A row that no candidate kills gets a new test case, an eqy proof or, within
   the limit of two, a waiver.

Running
~~~~~~~

``make mutants`` runs ``scripts/mutants.py run`` with ``JOBS`` parallel jobs
(``UNITS`` limits it to some units, ``--ids`` to some rows). A top-level
Verilator build of the all-minimum configuration takes three to four minutes
on two cores, so one build per row is out of reach and the rows share one
build per testbench. A run has these steps.

#. Every row that stands is applied to its own copy in
   ``build/mutants/<id>/`` and linted by Verilator with the sources,
   parameters and arguments of its test's own build. The script gets them by
   calling the testbench's build function with cocotb's runner replaced by one
   that records its arguments. A warning or error makes the row ``nobuild``.
#. In the guarded copy ``build/mutants/schema/`` every row that builds is
   written in place as ``((bv_mutant_sel == 16'd<n>) ? (<new>) : (<old>))``
   around the smallest whole operand that holds the change, and every module
   with a row gets a ``bv_mutant_sel`` register loaded from the plusarg
   ``+bv_mutant=<n>``. Without the plusarg the copy computes what the design
   does. A row whose operand is signed, overlaps another row or spans more
   than one expression, or at whose line the guarded copy fails lint, is built
   alone in its own copy instead.
#. Each test case named by a row runs once on the guarded copy with no row
   selected and must pass. The first such run of each build compiles it,
   through the test's own build function.
#. Each row runs its test case on the guarded copy with
   ``SIM_CMD_SUFFIX=+bv_mutant=<n>``. Runs of one test case wait for each
   other, because they share a run folder.
#. An equivalent row runs its eqy script in its copy. Gold is read through
   ``rtl/bv.f`` and gate through ``mutant/bv.f``, the same list with the
   mutated copy of the row's file in its place. A script may cut both sides
   down to the cone of the register the row changes, and then says why that
   covers the row.

A row is killed when pytest reports its test case as failed and the test's
executable exists after the run. A build error is therefore never a kill, and
neither is the wall-clock limit of 600 s per row, after which the run is
stopped and reported ``timeout``. The testbench's own cycle limits and the
bound checkers fail the test case and do count as kills.

.. list-table:: Outcomes
   :header-rows: 1

   * - Outcome
     - Meaning
     - Fails ``make mutants``
   * - ``killed``
     - the test case failed
     - no
   * - ``survived``
     - the test case passed
     - unless the row is waived
   * - ``proved``
     - the eqy script of an equivalent row passed
     - no
   * - ``not proved``
     - the eqy script failed or could not decide
     - yes
   * - ``nobuild``
     - the mutated copy does not pass lint, or its executable is missing
       after the run
     - yes
   * - ``gone``
     - the old text is not in the file
     - yes
   * - ``timeout``
     - the run passed the wall-clock limit
     - yes
   * - ``baseline failed``
     - the test case fails on the guarded copy with no row selected
     - yes
   * - ``not in the test's build``
     - the build of the named test case does not hold the mutated file
     - yes
   * - ``error``
     - pytest, the lint probe or eqy stopped without a result
     - yes

The run also fails when more than two rows are waived or, on a run of the
whole table, when other than 30 rows stand. The results are written to
``build/mutants/results.tsv``.

Results
~~~~~~~

Draw 1 took 30 rows from an earlier state of the RTL. On the RTL of its first
run, six of them were gone (the address decode had moved to
``bv_csr_decode.v``, the headroom return to ``bv_adm_operands.v``, and two
lines had been rewritten). Six more tied a multi-bit port or signal to a
one-bit constant, or an output port to a constant, which Verilator rejects
(``WIDTHEXPAND``, ``PORTSHORT``). Draws 2 and 3 replaced them. The clock-gating
merge then removed six rows that stood: five in ``bv_csr_cfg.v`` and
``bv_csr.v``, whose registers became ``bv_csr_reg`` instances, and one whose
credit count moved to ``bv_credit.v``. Draws 4 to 6 replaced them, and two of
their rows did not build for the reasons above. Of the 30 rows that stand, 15
are control logic and 15 data, and none is waived.

The test case of each row is the one that killed it fastest in a run of the
row against every test case of the all-minimum build and of the unit
testbench's ``min`` build. Kill times within about two seconds of each other
are within the noise of a shared machine, and among those the test case that
other rows already use, or that has the shortest baseline, was taken. Rows of
``bv_adm`` and ``bv_acct`` use the unit testbench.

Three rows survived every test case of that search.

* ``m006`` clamps the EWMA weight at ``>= WEIGHT_MAX`` instead of
  ``> WEIGHT_MAX``, which gives ``WEIGHT_MAX`` either way. It is proved
  equivalent by ``dv/mutants/m006.eqy`` on ``bv_csr_cfg`` at the default
  build, cut to the cone of ``cfg_ewma_weight`` with the shadow register as a
  free input. The proof fails, as it should, when the clamp is moved to 9.
* ``m037`` marks a release when the lane's word is below ``p`` instead of at
  most ``p``, which differs only when the two are equal. No test set ``p`` to
  the word itself, so ``test_mark_boundary`` was added, written from the
  marking rule of the interface specification with its expected marks from
  the model.
* ``m040`` dropped the write qualifier of the PFC registers of one port, so
  the register addressed by the last access reloaded its own value merged
  with the access's strobed bytes in every cycle. Only a read with ``pstrb``
  set, which APB4 forbids, or the load of a write before its access completes
  could show this, and the second is not visible to software. It could not be
  proved equivalent either, because the register changes a cycle earlier. It
  was waived until the clock-gating merge removed its line.

For ``m037`` and ``m040`` the guarded build was checked against builds of each
mutated design alone (``--alone``, before the clock-gating merge), which gave
the same results.

.. list-table:: Results of ``taskset -c 0,1 make mutants JOBS=2``
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test case
     - Result
     - Seconds
   * - ``m006``
     - bv_csr
     - control
     - ``m006.eqy``
     - proved
     - 4
   * - ``m007``
     - bv_csr
     - control
     - ``test_top_apb.py::test_apb_map[min-602]``
     - killed
     - 5
   * - ``m008``
     - bv_adm
     - control
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m010``
     - bv_adm
     - control
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m011``
     - bv_pfc
     - control
     - ``test_top_random.py::test_reset_under_load[min-302]``
     - killed
     - 2
   * - ``m015``
     - bv_acct
     - control
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 4
   * - ``m018``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m019``
     - bv_ecn
     - data
     - ``test_top_random.py::test_reset_under_load[min-302]``
     - killed
     - 2
   * - ``m020``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 5
   * - ``m021``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m022``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m024``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m026``
     - bv_csr
     - data
     - ``test_top_random.py::test_reset_under_load[min-302]``
     - killed
     - 2
   * - ``m027``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m031``
     - bv_stat
     - data
     - ``test_top_apb.py::test_apb_map[min-602]``
     - killed
     - 2
   * - ``m032``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m033``
     - bv_pfc
     - data
     - ``test_top_stat.py::test_statistics[min-802]``
     - killed
     - 2
   * - ``m035``
     - bv_top
     - control
     - ``test_top_accounting.py::test_directed[reasons_and_errors-min]``
     - killed
     - 2
   * - ``m036``
     - bv_csr
     - data
     - ``test_top_apb.py::test_apb_map[min-602]``
     - killed
     - 4
   * - ``m037``
     - bv_ecn
     - data
     - ``test_top_mark_boundary.py::test_mark_boundary[min-902]``
     - killed
     - 3
   * - ``m038``
     - bv_csr
     - control
     - ``test_top_random.py::test_random_lossy[min-102]``
     - killed
     - 3
   * - ``m039``
     - bv_pfc
     - control
     - ``test_top_stat.py::test_statistics[min-802]``
     - killed
     - 2
   * - ``m043``
     - bv_pwr
     - control
     - ``test_top_random.py::test_reset_under_load[min-302]``
     - killed
     - 2
   * - ``m044``
     - bv_acct
     - control
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m046``
     - bv_adm
     - control
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m047``
     - bv_csr
     - control
     - ``test_top_accounting.py::test_directed[reasons_and_errors-min]``
     - killed
     - 3
   * - ``m048``
     - bv_stat
     - control
     - ``test_top_accounting.py::test_directed[reasons_and_errors-min]``
     - killed
     - 3
   * - ``m049``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 3
   * - ``m050``
     - bv_adm
     - data
     - ``test_commit.py::test_commit[min-reset_under_traffic]``
     - killed
     - 4
   * - ``m052``
     - bv_pwr
     - control
     - ``test_top_accounting.py::test_directed[reasons_and_errors-min]``
     - killed
     - 2

The run took 7 minutes 4 seconds of wall-clock time with
``taskset -c 0,1 make mutants JOBS=2`` and exited 0, with 12 minutes 37 seconds
of CPU time. The rest of the machine carried other jobs at the same time (load
average about 25 on 8 cores). The test builds collect coverage, as in
``make test``. The 29 lint runs took 138 s. The first baselines, which include
the builds, took 215 s for the top level and 120 s for the unit testbench, and
the eqy proof of ``m006`` 4 s. Each kill time is the wall-clock time of the
whole pytest run, start-up included.

Coverage
--------

Line, branch and cover-point coverage of ``rtl/`` is collected by the
top-level tests of ``make test`` in the same simulations that check the
design, and ``make coverage`` only merges and checks the counts. No test runs
twice for coverage.

Collection
~~~~~~~~~~

``dv/tb/runner.py`` builds ``bv_top`` with ``--coverage-line`` and
``--coverage-user``, and each test writes its counts when the simulation ends
to ``build/coverage/top/<build>/<module>.<test>.dat``. The configuration file
``dv/coverage.vlt`` turns line and branch coverage off in the bound checkers
of ``dv/sva`` and in ``dv/tb``, while their cover properties still count, so
the line and branch figures cover ``rtl/`` alone. ``make test`` deletes
``build/coverage`` before pytest starts, so the files of one run never mix
with an earlier one. ``BV_COVERAGE_ROOT`` moves the data of a local run, and
``BV_COVERAGE=0`` builds without coverage and leaves no data.

Counting starts at the first release of ``rst_core_n``. Before the first
reset the flops hold random values, and an arm reached only from them would
otherwise count as hit. The testbench module ``bv_cov_zero``
(``dv/tb/bv_cov_zero.sv``) is bound into ``bv_top`` in every coverage build
and zeroes every count of the model through ``VerilatedCovContext::zero()``
when ``rst_core_n`` first rises after a fall. A rise alone is not enough,
because the input can already rise at time zero from its random start value.
The port reset is used rather than the synchronized reset inside, because the
two synchronizer edges after the release still hold every unit in reset from
known values. Counting them keeps the release of the synchronizer and the
reset arms of the first reset in the figures.

The module leaves two cover points in every data file.
``c_count_before_release`` counts falls of ``rst_core_n`` before the first
release and must read 0, and ``c_count_after_release`` counts clock edges
after it and must be above 0. ``make coverage`` fails on every data file in
which either is wrong or missing.

The coverage builds add ``-fno-split``. With Verilator's split optimization,
the body of a function called from a continuous assignment, and some
combinational ``always`` blocks with a loop, count only at their first
evaluation at time zero, which the zeroing then removes. A reduced case
counted such a function once in ten cycles with the optimization and in every
cycle without it. On the all-minimum build, ``test_apb_map`` and
``test_directed[reasons_and_errors]`` reached 20 more line points with
``-fno-split`` and left every other point as it was. ``test_statistics`` took
8.3 s with it and 7.6 s without, in one run each.

The commit-path unit testbench is built without coverage, so it has no counts
to zero and adds nothing to the figures.

Coverage costs little simulation time, because the Python testbench sets the
pace. The 450,000-cycle instantaneous marking sweep, then one test, took 777 s
with coverage and 706 s without (1.10 times), both run side by side on one
shared machine. Short tests were 1.1 to 1.4 times slower under the same load.
The build times with and without coverage have not been compared under equal
load.

Measures
~~~~~~~~

Every figure is counted by ``verilator_coverage`` in coverage points, as
Verilator places them. Points belong to a module specialization, so a
parameterized module elaborated with different parameter values, in one build
or in different builds, has one set of points per set of values, and its
instances with equal values share one set. The figures are taken over the
points of the three builds together, and a point counts as hit when a test of
its own build reached it.

.. list-table::
   :header-rows: 1

   * - Measure
     - Points (``verilator_coverage`` type)
     - Target
   * - lines
     - ``line``: the body of every ``always`` block and function of
       ``rtl/``, every arm of an ``if``-``else if`` chain and every ``case``
       item. Continuous assignments carry no line point.
     - at least 90%
   * - branches
     - ``branch``: both arms of every other ``if`` and of every ``?:``,
       including those of continuous assignments
     - at least 90%
   * - cover points
     - ``user``: every SVA cover property of ``dv/sva``, listed below
     - every one hit

The figures are given for each build and for the three builds together, and
``report.txt`` adds the figures of every module specialization.

Checks
~~~~~~

``make coverage`` runs ``scripts/coverage.py``. The script leaves all
counting to ``verilator_coverage``. It merges the data files with
``--write``, takes the line and branch figures from ``--report summary``
with ``--filter-type line`` and ``--filter-type branch``, and takes the cover
points from the hierarchy report of ``--filter-type user``. The script itself
only compares these figures with the targets and the table of cover points
below.

``make coverage`` fails in each of these cases:

* no data file exists, one of the three shipped builds has none, or a data
  file is older than a file of ``rtl/`` or ``dv/sva``, than
  ``dv/tb/bv_cov_zero.sv`` or than ``dv/coverage.vlt``
* ``verilator_coverage`` is missing, is of another version than
  ``verilator``, exits with an error, prints an error or a warning, gives an
  empty report or a line that the script cannot read
* a data file does not show the zeroing at the first reset release
* line or branch points of a module that no file of ``rtl/`` defines reach the
  figures
* an exclusion of ``rtl/`` code has no reason
* a target is missed, or a cover point of the table is absent from the data,
  never hit, or not a cover property of the checker that the table names
* a cover property in the data is missing from the table, which must therefore
  be kept up to date with the checkers

Results go to ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``report.txt``
     - the printed figures and cover points, then the summary and hierarchy
       reports of ``verilator_coverage`` for lines, branches and cover points
   * - ``annotated/``
     - the sources annotated by ``verilator_coverage``, with every point
       that no test reached marked ``%00``
   * - ``coverage.info``
     - the merged counts in lcov format
   * - ``merged.dat``
     - the merged counts

Exclusions
~~~~~~~~~~

Exclusions are made where Verilator takes them, in ``dv/coverage.vlt``,
which every coverage build reads before the sources. An excluded point is
never created, so it leaves both the count and the total. The file holds no
exclusion of ``rtl/`` code. Such an exclusion (``coverage_off -file
"*/rtl/<file>" -lines <first>-<last>``) must follow a comment that gives its
reason, and it names line numbers, so it must move with the code.

Cover points
~~~~~~~~~~~~

``bv_top_cover`` and ``bv_curve_cover`` (``dv/sva/bv_cover.sv``) hold the
cover points of the test plan, and the unit checkers hold their own. A checker
bound inside a generate loop or to several instances with equal parameters
has one point per cover property, and every specialization and build has its
own. A cover point is hit when any of its points was hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Reached when
   * - ``c_enq_one_group``
     - ``bv_top_cover``
     - both enqueues of a batch go to one group
   * - ``c_rel_one_queue``
     - ``bv_top_cover``
     - both releases of a batch go to one queue
   * - ``c_enq_rel_one_group``
     - ``bv_top_cover``
     - enqueue and release lane 0 of a batch go to one group
   * - ``c_four_ops_one_flow``
     - ``bv_top_cover``
     - all four operations of a batch go to one group and one queue
   * - ``c_lane1_drop_behind_admit``
     - ``bv_top_cover``
     - lane 1 is dropped behind an admitted lane 0 of the same group
   * - ``c_lane1_admit_behind_drop``
     - ``bv_top_cover``
     - lane 1 is admitted behind a dropped lane 0 of the same group
   * - ``c_drop_thresh``
     - ``bv_top_cover``
     - a verdict ``DROP_THRESH``
   * - ``c_drop_pool``
     - ``bv_top_cover``
     - a verdict ``DROP_POOL``
   * - ``c_drop_hdrm``
     - ``bv_top_cover``
     - a verdict ``DROP_HDRM``
   * - ``c_enq_malformed``
     - ``bv_top_cover``
     - a verdict ``MALFORMED``
   * - ``c_rel_count``
     - ``bv_top_cover``
     - a release answered ``COUNT``
   * - ``c_rel_malformed``
     - ``bv_top_cover``
     - a release answered ``MALFORMED``
   * - ``c_mark_both_lanes``
     - ``bv_top_cover``
     - both responses of a batch marked
   * - ``c_ewma_two_releases``
     - ``bv_top_cover``
     - two releases of one batch update the average of one queue
   * - ``c_commit_meets_enqueues``
     - ``bv_top_cover``
     - a commit completes at an edge where both enqueue lanes are accepted
   * - ``c_shared_pool_cut``
     - ``bv_top_cover``
     - a commit leaves the shared pool smaller than its use
   * - ``c_weight_change``
     - ``bv_top_cover``
     - a commit changes the EWMA weight
   * - ``c_alpha_lowered``
     - ``bv_top_cover``
     - a commit lowers the alpha of a queue profile
   * - ``c_return_hdrm_and_shared``
     - ``bv_top_cover``
     - a group returns headroom and shared cells in one cycle
   * - ``c_xoff_set``, ``c_xoff_cleared``
     - ``bv_top_cover``
     - a group enters or leaves XOFF
   * - ``c_pfc_change_stalled``
     - ``bv_top_cover``
     - a PFC payload changes while its stream is held low
   * - ``c_enq_backpressure``, ``c_rel_backpressure``
     - ``bv_top_cover``
     - a request lane is valid and not ready after the statistics bank is
       cleared
   * - ``c_apb_wait``
     - ``bv_top_cover``
     - an APB access phase with ``pready`` low
   * - ``c_apb_error``
     - ``bv_top_cover``
     - an APB access completes with ``pslverr``
   * - ``c_apb_partial_strobe``
     - ``bv_top_cover``
     - an APB write with some byte strobes off
   * - ``c_irq``
     - ``bv_top_cover``
     - ``irq`` rises
   * - ``c_reset_under_load``
     - ``bv_top_cover``
     - ``rst_core_n`` is low with all four request lanes valid
   * - ``c_apb_over_reset``
     - ``bv_top_cover``
     - ``rst_core_n`` is low with ``psel`` high
   * - ``c_step_at_knee``
     - ``bv_curve_cover``
     - a release sits on the step of a curve with ``K0`` equal to ``K4``
   * - ``c_segment_starts_full``
     - ``bv_curve_cover``
     - a release falls in a segment that starts at ``0xFFFF``
   * - ``c_slope_saturates``
     - ``bv_curve_cover``
     - the shift-add of a segment saturates
   * - ``c_commit_two_apart``
     - ``bv_ecn_checker``
     - two commits two cycles apart
   * - ``c_mark``
     - ``bv_ecn_checker``
     - a response is marked
   * - ``c_compared_unmarked``
     - ``bv_ecn_checker``
     - a compared response is not marked
   * - ``c_xoff_meets_take``
     - ``bv_pfc_checker``
     - an XOFF change meets the take of the pending request
   * - ``c_expire_while_stalled``
     - ``bv_pfc_checker``
     - a refresh timer expires while the stream is held low
   * - ``c_expire_meets_take``
     - ``bv_pfc_checker``
     - a refresh timer expires at a take
   * - ``c_leave_ineligible``
     - ``bv_pfc_checker``
     - a group in XOFF stops being eligible
   * - ``c_gated``
     - ``bv_pwr_checker``
     - a clock group is gated after reset
   * - ``c_enabled``
     - ``bv_pwr_checker``
     - a clock group updates with its enable on
   * - ``c_read_meets_flush``
     - ``bv_stat_checker``
     - an APB statistic read follows a flush of the bank by one cycle

Results
~~~~~~~

The figures below come from the ``make test`` and ``make coverage`` steps of
the ``.ci/run`` that the README reports. All 173 tests passed and 104
top-level test runs left coverage data.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
   * - default
     - 302 of 302 (100%)
     - 368 of 368 (100%)
   * - min
     - 300 of 300 (100%)
     - 366 of 366 (100%)
   * - max
     - 302 of 302 (100%)
     - 362 of 368 (98.4%)
   * - all builds
     - 786 of 786 (100%)
     - 938 of 944 (99.4%)

Every one of the 43 cover points was hit. ``c_four_ops_one_flow`` and
``c_reset_under_load`` were hit in the default and all-minimum builds but not
in the all-maximum build.

.. list-table:: Points not reached
   :header-rows: 1

   * - Code
     - Points
     - Reason
   * - saturation of ``HDRM_OVF_COUNT``, ``REL_ERR_COUNT`` and
       ``MALFORMED_COUNT`` in ``bv_csr``, and of the statistics write-back in
       ``bv_stat``
     - 4 branch points of the all-maximum build
     - ``test_top_saturation.py`` runs on the all-minimum and default builds
       only, because the all-maximum build keeps the statistics bank in an
       array with no word register to deposit into
   * - forward of a written bank word in ``bv_stat`` (``if (fwd_next)`` and
       the ``fwd_hit`` select of ``wb_base``)
     - 2 branch points of the all-maximum build
     - ``test_stat_flush`` runs on the all-minimum and default builds only

An earlier run of the suite, before ``test_top_saturation.py`` and
``-fno-split`` were added, left 20 line points of each build unreached: the
bodies of functions called from continuous assignments and the combinational
``always`` blocks with a loop, which the split optimization counted only at
time zero, before the zeroing.

The previous coverage script, on the 96 data files of that earlier run, gives
437 of 553 lines (79.0%), 442 of 442 branches with the 4 saturation arms
excluded (446 with them), and 43 of 43 cover points. Before the zeroing at
reset, the same script gave 555 of 555 lines and 446 of 446 branches. The
figures differ for these reasons:

* The blocks named in the previous paragraph were counted as hit from time
  zero before the zeroing. The previous script counted every source line of a block, so
  the multi-line function bodies weigh more in its line figure.
* ``verilator_coverage`` counts every point of every module specialization
  and build, while the previous script merged the points of one source line
  over specializations, builds and instances. The totals are therefore larger
  (786 line and 944 branch points against 553 lines and 446 arms), and a
  point must be reached in its own build.
* The arms of an ``if``-``else if`` chain and the ``case`` items are points
  of type ``line`` for the tool, while the previous script counted them as
  branch arms.
* The saturation arms are no longer excluded.
