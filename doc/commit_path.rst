Commit path
===========

The commit path decides every enqueue and release and keeps the cell counters.
``bv_commit`` contains ``bv_adm``, which runs the four lanes from S1 to S3, and
``bv_acct``, which holds the counter bank, merges the updates of a batch in S4
and supplies the counter values that the lanes read. Nothing in the path stalls,
so a batch accepted at edge ``n`` always commits in cycle ``n + 2`` and is
counted from cycle ``n + 4``.

Ports
-----

``bv_commit`` has the parameters ``NUM_PORTS``, ``NUM_PRIOS`` and ``NUM_CELLS``
and the port names of the unit contract in Belvedere-TM microarchitecture (Unit
interfaces), so ``bv_top`` connects it by name.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
   * - clock and reset
     - ``clk``, ``rst_n`` (asynchronous, active low)
   * - configuration
     - ``cfg_shared_size``, ``cfg_hdrm_size``, ``cfg_ewma_weight``,
       ``cfg_gprof_reserve``, ``cfg_gprof_hdrm_limit``, ``cfg_gprof_alpha``,
       ``cfg_gprof_lossless``, ``cfg_qprof_reserve``, ``cfg_qprof_alpha``,
       ``cfg_qprof_ecn_en``, ``cfg_qprof_ewma_en``, ``cfg_qprof_curve``,
       ``cfg_gsel``, ``cfg_qsel``
   * - S0 registers
     - ``top_enq_*_s0`` and ``top_rel_*_s0``, driven by the
       ``lanes_enq_*_s0`` and ``lanes_rel_*_s0`` signals of the contract from
       bv_lanes
   * - clock enables
     - ``pwr_enq_s1_en`` to ``pwr_rel_s3_en``, ``pwr_batch_s1_en`` to
       ``pwr_batch_s3_en``, ``pwr_group_en``, ``pwr_queue_en``,
       ``pwr_in_total_en``, ``pwr_out_total_en`` and ``pwr_pool_en`` from bv_pwr
   * - outputs
     - every ``adm_*_s3`` signal and every ``acct_*`` signal of the contract,
       and for bv_pwr the lane valids at S1 and S2 (``adm_enq_valid_s1``,
       ``adm_rel_valid_s1``, ``adm_enq_valid_s2``, ``adm_rel_valid_s2``) and
       the release lane groups at S3 (``adm_rel_group_s3``)

The configuration is read in S1 from the set active in cycle ``n`` and carried
with the batch, so ``csr_commit`` is not needed.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``bv_adm``
     - S3 registers and outputs, the two S3 lane pairs
   * - ``bv_adm_operands``
     - S1 and S2 of all four lanes
   * - ``bv_adm_dec``
     - index decode and range check of one lane
   * - ``bv_adm_enq``
     - S3 of both enqueue lanes, with the lane 1 cases
   * - ``bv_adm_rls``
     - S3 of both release lanes
   * - ``bv_adm_grp``, ``bv_adm_que``, ``bv_adm_ret``
     - group side, queue side and release split of one length
   * - ``bv_adm_fwd``
     - a room or count with the deltas of one batch, as a carry-save pair
   * - ``bv_acct``
     - counter bank, S4 merge, prefetch, forwarding and release depths

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - S1
     - ``n``
     - index decode and range check, configuration read from the set active in
       cycle ``n``, counter prefetch from the S4 adder outputs (batches up to
       ``n - 3``), shared and headroom pool room before the batch ``n - 2``
       deltas
   * - S2
     - ``n + 1``
     - forwarding of batch ``n - 2``, thresholds, rooms and counts, the
       match masks against batch ``n - 1`` and between the two lanes of the
       batch
   * - S3
     - ``n + 2``
     - forwarding of batch ``n - 1`` as carry-save operands, verdicts,
       release checks, per-lane deltas, depth at the start and end of the
       batch
   * - S4
     - ``n + 3``
     - counter add, up to four updates on one counter

The S3 registers are the unit outputs (``adm_*_s3``, ``acct_rel_depth_s3`` and
``acct_rel_depth_end_s3``) and the delta registers below. The delta registers of
batch ``n - 1`` are read by the S3 logic of batch ``n``, by the S2 logic of
batch ``n + 1`` and by the S4 adders, which the S1 prefetch of batch ``n + 2``
reads.

.. list-table:: Delta registers, per lane
   :header-rows: 1

   * - Register
     - Enqueue lane
     - Release lane
   * - ``eff``
     - admitted
     - returned without error
   * - ``grp``, ``que``, ``in_port``, ``out_port``
     - dense indices
     - dense indices
   * - ``len``
     - length
     - length
   * - ``gr``, ``gs``, ``gh``
     - ``a``, ``r`` or ``s``, ``h``
     - ``gr``, ``gs``, ``gh``
   * - ``qr``, ``qs``
     - ``b``, ``e``
     - ``qr``, ``qs``

The payload registers load only when their lane is valid. Every reader masks them
with ``eff``, which is reset and loaded in every cycle.

Counter bank
------------

``bv_acct`` keeps ``GR``, ``GS`` and ``GH`` per group, ``QR`` and ``QS`` per
queue, both port totals per port, and ``US``, the egress shared use and ``UH``.
The four lanes of the batch in S4 are its update slots. For each slot and
counter kind the net change of the counter that the slot targets (the charges
of both enqueue slots less the returns of both release slots on that counter)
is summed once at 8 bits. Each counter then adds the sign-extended total of a
slot that targets it, so four updates on one counter merge into a single add.
The registers of one group, one queue, one port and the pools each sit behind
their own update condition, which is true when an effective slot targets them.

The S1 prefetch reads the S4 adder outputs, so it already holds every batch up
to ``n - 3``. In S2 the slot totals of batch ``n - 2`` are added to give the
values up to ``n - 2`` that the rooms and thresholds are built from. The release
depth at the start of the batch adds the lengths of batch ``n - 1`` on the
same queue. The depth at the end of the batch is formed for each of the four
admit outcomes of the two enqueue lanes and picked by them, so the late verdicts
only drive a multiplexer.

Rooms and thresholds
--------------------

Every enqueue condition is written against a room, which is a limit less a use.

.. list-table::
   :header-rows: 1

   * - Room
     - Value
   * - ``room_gr``
     - ``GP.RESERVE - GR``
   * - ``room_gs``
     - ``TG - GS``
   * - ``room_gh``
     - ``GP.HDRM_LIMIT - GH``
   * - ``room_qr``
     - ``QP.RESERVE - QR``
   * - ``room_qs``
     - ``TQ - QS``
   * - ``room_us``
     - ``SHARED_POOL_SIZE - US``, the free shared pool
   * - ``room_uh``
     - ``HDRM_POOL_SIZE - UH``, the free headroom pool

The release lanes use counts instead: the group total, ``GH``, ``GS``, the
queue total and ``QS``.

S2 builds the thresholds from ``SHARED_POOL_SIZE`` of the batch's set and ``US``
up to batch ``n - 2`` through one shift multiplexer per lane and profile. The
free pool for the thresholds is clamped at zero, and the free pool room is kept
signed.

Rooms and counts leave S2 saturated to the window -128 to 256 and travel as
13-bit values. Batch ``n - 1`` moves a room by at most 126 cells, and no verdict
or split depends on a room beyond 126 cells (two lanes of 63) or below zero, so
a saturated room gives the same verdicts and deltas as the exact one. This keeps
S3 at 13 bits in every build.

S3 evaluation
-------------

At the start of S3 each room is reduced with its forwarded deltas to a
carry-save pair, which every compare of that room then shares. A compare is a
sum of pairs and lengths against zero, so each condition costs one carry-save
tree and one carry chain, and no condition waits for another sum.

For one lane of length ``n`` the group side is decided by these compares, each
taken in the two forms of the remainder ``r`` (``n`` when the reserve is full,
``n - room_gr`` when it is partly free):

* reserve: ``n <= room_gr`` (all in reserve) and ``room_gr <= 0`` (full)
* shared: ``r <= room_us`` and ``r <= room_gs``, and the order of ``room_gs``,
  ``room_us`` and zero
* headroom, for ``h`` equal to ``r``, ``r - room_gs`` or ``r - room_us``:
  ``h <= room_gh`` and ``h <= room_uh``

The queue side uses ``n <= room_qr``, ``room_qr <= 0`` and ``e <= room_qs`` in
both forms of ``e``. A lossy lane is admitted on the queue threshold and the
shared pool, a lossless lane on the headroom checks. The split values ``a``,
``r``, ``s``, ``h``, ``b`` and ``e`` are picked from 7-bit sums that run beside
the compares.

Lane 1 never waits for lane 0:

* When both enqueues hit one group and lane 0 is admitted, lane 1 is the
  difference between the split of ``n0 + n1`` and the split of ``n0``, both
  taken on lane 0's rooms. The same holds for one queue and for two releases of
  one group or queue.
* On different groups lane 1 shares only the two pools with lane 0. Lane 1 is
  evaluated for each of the nine ways lane 0 can take from them: nothing,
  ``r0`` from the shared pool, ``room_gs`` or the whole free pool from the
  shared pool with the rest in headroom, or everything in headroom, each with
  ``r0`` in both forms. Lane 0's outcome picks one of the nine at the end.

The release lanes check ``n`` against both totals, take ``gh`` then ``gs`` then
``gr`` and ``qs`` then ``qr``, and use the same two-length scheme for lane 1.

Clock gating
------------

Each lane has its own clock gates in every stage, enabled by the lane's valid in
the stage before. The lane's registers in bv_adm and in bv_acct have a gate
each on the same enable (the S1 registers and the counter prefetch, the S2
registers and the S2 depth, the S3 registers and both S3 depths). The registers
that the lanes of a batch share in a stage (the pool rooms, the pair terms and
the EWMA weight) have one gate per stage, enabled when any lane is valid in the
stage before. In the counter bank the three counters of a group, the two of a
queue, each port total and the three pool counters each sit behind their own
gate, enabled when a lane of the batch at S3 names them. The enables come from
bv_pwr and are listed in Clock gating (Enables).

Every register keeps its load condition, so a group that is clocked without an
update holds its value. The valids and the event flags at S3 stay on ``clk``.
The per-lane registers of a stage are declared in the lane's generate block and
gathered into the packed buses, so that no bus is written from two clocks.

Assertions
----------

The bound checker ``bv_commit_checker`` holds these properties:

* The sum of ``GR + GS + GH`` over all groups, the sum of ``QR + QS`` over all
  queues and the sums of both port totals are equal. Each port total equals the
  sum over its own groups or queues, ``US`` equals the sum of ``GS``, ``UH`` the
  sum of ``GH`` and the egress shared use the sum of ``QS``.
* No counter update takes a counter below zero or above ``NUM_CELLS``.
* Every lane's S3 outputs follow its S0 inputs by exactly three cycles.
* A charge or return is made only by an effective lane, and its parts add up to
  its length in both views.
* The drop, headroom overflow, count error and malformed events agree with the
  verdict and error codes of the same lanes.

The properties use implication and ``$past`` only, and they are disabled until
the first edge after reset.

Timing
------

S3 is the only loop. Its longest path runs from the delta registers through the
room pairs, a lane 0 compare, the case select, the lane 1 multiplexers and the
subtraction of lane 0's split from the pair split, back into the delta
registers.

``make synth-commit`` synthesizes bv_commit alone at the default build and
times it at the slow corner, with the port budget of a unit laid out alone.
The run, its pass rule and its figures are given in Belvedere-TM sign-off
(Synthesis of the commit path). The clock enables are ports of bv_commit, so
their decode in bv_pwr is not part of that run.
