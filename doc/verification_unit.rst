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
