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
``--x-initial unique``, and warnings stay fatal. The C++ model is compiled at
``-O1``. The simulation speed is set by the Python testbench, and ``-O1``
builds several times faster than the default ``-Os`` and simulated no slower
in the latency test. Every simulation starts from random register contents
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

The tests run under pytest from the repository root.

.. code-block:: text

   python3.11 -m pytest -n 4 dv/tests

``WAVES=1`` records a VCD trace, ``BV_MAX_ERRORS`` sets how many mismatches
end a test early (200 by default) and ``BV_PLUSARGS`` adds simulator
plusargs. A failing test writes every mismatch to ``scoreboard_errors.txt`` in
its run folder (``build/sim/<build>/run/<module>.<test>``), next to
``sim.log``. A mismatching live counter read also gives the model's value one
cycle earlier, to tell a timing offset from a wrong count.

Top-level test plan
-------------------

Every test has a fixed seed. The random tests use a random configuration that
obeys the configuration rule, random valid on every request lane and random
ready on every output.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - What it checks
     - Covers
   * - ``test_random_lossy``
     - default, min, max
     - 8,000 cycles of mixed lossy traffic with backpressure, malformed
       requests and releases answered ``COUNT``, counter sweeps and
       statistic reads under traffic, then every packet released, all
       counters zero and statistic totals
     - milestone 1 random traffic, DR3
   * - ``test_random_commits``
     - default, max
     - 12,000 cycles with lossless groups, PFC and marking enabled, and four
       configuration changes under traffic in the shrink, wait, grow order
     - commits under traffic, DR3
   * - ``test_reset_under_load``
     - default, min
     - reset in mid-traffic, an APB access held over the reset and all four
       request lanes valid through it, so that they complete in the first
       ready cycle, every packet admitted before the reset released again and
       answered ``COUNT``, conservation after it, then traffic again
     - DR16, reset under load
   * - ``test_latency``
     - default
     - every output ready, both enqueue lanes valid every cycle. Each verdict
       comes 5 cycles and each response 7 cycles after its request (at most 6
       to the verdict is required), request readies never fall, and two
       enqueues are accepted per cycle. The measured range is printed.
     - DR14
   * - ``test_directed[both_views]``
     - default
     - reserve and shared charges of a group and a queue with different
       reserves, returns in reverse order in both views, two enqueues of one
       batch, an enqueue and a release of one batch
     - accounting rules, DR1 model check
   * - ``test_directed[four_operations]``
     - default
     - two enqueues and two releases of one batch on one group and one queue
     - requests that meet
   * - ``test_directed[pool_exact]``
     - default
     - lane 1 gets only what lane 0 left in the pool, and a release frees
       cells for the next batch only
     - ordering rules 2 and 4
   * - ``test_directed[threshold_lag]``
     - default
     - thresholds of batch ``n`` leave out batch ``n - 1`` and include batch
       ``n - 2``, and both lanes share one threshold
     - ordering rule 3
   * - ``test_directed[reasons_and_errors]``
     - default, min
     - every verdict reason and release error, the three error counters, queue
       drop and group overflow statistics, ``IRQ_STATUS`` and ``irq``
     - codes and errors
   * - ``test_directed[commit_same_edge]``
     - default
     - a commit that completes at an edge where both enqueue lanes are accepted
       applies to both, not to the edge before, and a shadow write alone
       changes nothing
     - corner case of a commit between the lanes, ordering rule 5
   * - ``test_directed[alpha_lowered]``
     - default
     - alpha cut below a queue's occupancy drops until the queue drains under
       the new threshold
     - corner case of alpha lowered
   * - ``test_directed[headroom_release]``
     - default
     - a packet across reserve, shared and headroom, released before a later
       packet of its group, returns headroom first
     - corner case of a release partly in headroom
   * - ``test_directed[reserve_beside_threshold]``
     - default
     - a queue under its reserve is admitted while its neighbour sits at its
       threshold
     - DR1
   * - ``test_directed[pool_and_reserve_cut]``
     - default
     - shared pool size cut below its use, then group and queue reserves cut
       with cells in them, conservation after each step
     - DR8
   * - ``test_directed[headroom_beside_lossy]``
     - default
     - three lossless groups into one queue fill headroom, then a lossy packet
       to another queue is admitted on the free shared pool
     - headroom and shared pools kept apart
   * - ``test_directed[headroom_limit_lowered]``
     - default
     - a lossless packet that needs no headroom is admitted although its group
       is over a lowered headroom limit, and one that needs headroom is not
     - headroom check only when ``h > 0``
   * - ``test_directed[reserve_over_threshold]``
     - default
     - a lossy packet inside its queue reserve is admitted although the queue's
       shared use is over its threshold
     - ``thresh_ok`` when ``e = 0``
   * - ``test_apb_map``
     - default, min
     - reset value of every register, field widths written all ones, every
       byte strobe pattern, ``pslverr`` for unlisted, outside-the-build,
       misaligned and read-only addresses with nothing changed, W1C, read to
       clear, commit with bit 0 clear, shadow read back
     - register map
