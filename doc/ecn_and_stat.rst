Marking and statistics units
============================

bv_ecn turns every release into a response for bv_lanes and decides the ECN mark
of each compared release. It keeps the EWMA of every queue, the two LFSR lanes
and a copy of the curves aligned with the batch it is working on. bv_stat
counts drops, marks, XOFF cycles and headroom overflows in narrow accumulators
and folds them into one bank of 32-bit clear-on-read entries. Neither unit can
stall the pipeline.

bv_ecn
------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Source or use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock, synchronized active-low reset
   * - ``cfg_curve_k``
     - in
     - ``4*5*CNT_W``
     - bv_csr, breakpoint ``k`` of curve ``c`` at index ``5c + k``
   * - ``cfg_curve_p``
     - in
     - ``4*4*16``
     - bv_csr, index ``4c + i``
   * - ``cfg_curve_slope``
     - in
     - ``4*4*12``
     - bv_csr, index ``4c + i``
   * - ``csr_commit``
     - in
     - 1
     - bv_csr, first cycle of a new active set
   * - ``adm_rel_valid_s3``, ``adm_rel_ect_s3``, ``adm_rel_ecn_en_s3``,
       ``adm_rel_ewma_en_s3``
     - in
     - 2
     - bv_adm, per release lane
   * - ``adm_rel_error_s3``, ``adm_rel_curve_s3``
     - in
     - ``2*2``
     - bv_adm
   * - ``adm_rel_queue_s3``
     - in
     - ``2*QIDX_W``
     - bv_adm
   * - ``adm_rel_tag_s3``
     - in
     - ``2*16``
     - bv_adm
   * - ``adm_ewma_weight_s3``
     - in
     - 4
     - bv_adm, weight of the batch's set, at most 10
   * - ``acct_rel_depth_s3``, ``acct_rel_depth_end_s3``
     - in
     - ``2*CNT_W``
     - bv_acct, queue depth at the start and at the end of the batch
   * - ``ecn_rsp_valid_s5``, ``ecn_rsp_mark_s5``
     - out
     - 2
     - bv_lanes response FIFOs
   * - ``ecn_rsp_error_s5``
     - out
     - ``2*2``
     - bv_lanes
   * - ``ecn_rsp_tag_s5``
     - out
     - ``2*16``
     - bv_lanes
   * - ``ecn_mark_valid_s5``
     - out
     - 2
     - bv_stat, a marked release
   * - ``ecn_mark_queue_s5``
     - out
     - ``2*QIDX_W``
     - bv_stat
   * - ``ecn_q_ewma``
     - out
     - ``NQ*EWMA_W``
     - bv_csr, the EWMA registers

Pipeline
~~~~~~~~

Each release lane has its own pipeline. The EWMA registers are shared by both
lanes. For the batch accepted at edge ``n``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Logic
     - Loaded at the end of the cycle
   * - ``n + 3``
     - depth select, EWMA read and update, curve segment select
     - EWMA of each updated queue, segment offset, start probability and
       slope (``_s4``)
   * - ``n + 4``
     - slope shift-add and saturation
     - probability (``_s5``)
   * - ``n + 5``
     - LFSR compare, ``ecn_rsp_*_s5`` and ``ecn_mark_*_s5``
     - LFSR of each compared lane, response FIFO in bv_lanes

Tag, error code and queue ride along with every release, with or without an
error. A release is compared when it is valid, has no error, has ``ect`` set
and its profile has ``ECN_EN``. Only compared releases load the curve
registers, and only a compared release can be marked. ``ecn_mark_valid_s5``
equals ``ecn_rsp_mark_s5``.

Curve set of the batch
~~~~~~~~~~~~~~~~~~~~~~

The curve fields are used in cycle ``n + 3`` and must be those of the set
active in cycle ``n``. Two copies of the curve registers are kept. The pending
copy loads ``cfg_curve_*`` at the edge that ends a cycle with ``csr_commit``
high, and the batch copy loads the pending copy two edges later. The batch copy
in cycle ``t`` is then the active set of cycle ``t - 3``.

A single copy loaded three cycles after the commit would be overwritten too
early when a second commit follows two cycles after the first, which is the
shortest spacing an APB master can produce. The scheme needs ``csr_commit`` to
be low in the cycle after it is high, and the checker asserts this. Both copies
reset to the register defaults, which are zero for every curve field.

Depth and EWMA
~~~~~~~~~~~~~~

The depth ``D`` of a lane is ``acct_rel_depth_s3`` or, when the lane has
``EWMA_EN``, ``A >> 10`` of its queue as the register holds it in cycle
``n + 3``. That value includes every earlier batch and none of batch ``n``.

A lane asks for an update when it is valid, has no error and has ``EWMA_EN``.
Each lane computes the new average of its queue from the end-of-batch depth
``Dend`` and the weight ``w``. With ``s = 10 - w``:

.. code-block:: text

   keep = A - ((A >> 10) << s)
   A'   = keep + (Dend << s)

``keep`` does not depend on ``Dend``, which comes late out of the merge in
bv_acct, so only the last add and the queue select follow it. A queue asked for
by both lanes takes the result of lane 0. Both lanes read the same ``A`` and
the same ``Dend`` in that case, so the results are equal and the queue is
updated once. A queue that is not asked for keeps its register unchanged.

The EWMA register has ``EWMA_W = CNT_W + 10`` bits, and no result can wrap.
With ``a = A >> 10`` and ``f = A mod 1024``,

.. code-block:: text

   A' = a * (1024 - 2^s) + Dend * 2^s + f

Every term is non-negative, so the subtraction in ``keep`` never borrows. Both
``a`` and ``Dend`` are at most ``2^CNT_W - 1`` and ``f`` is at most 1023, so
``A'`` is at most ``(2^CNT_W - 1) * 1024 + 1023 = 2^EWMA_W - 1``.

Curve
~~~~~

In cycle ``n + 3`` the lane picks its curve from the batch copy and subtracts
each of the five breakpoints from ``D``. Each subtractor gives both the
comparison ``K_k <= D`` and the offset ``D - K_k``. The segment is the highest
``i`` of 0 to 3 with ``K_i <= D``, which skips zero-width segments.

.. list-table::
   :header-rows: 1

   * - Case
     - Start probability
     - Slope
     - Offset
   * - ``D < K0``
     - 0
     - off
     - 0
   * - ``D >= K4``
     - ``0xFFFF``
     - off
     - 0
   * - otherwise
     - ``P_i``
     - ``SLOPE_i``
     - ``D - K_i``

Because the two ends are loaded as a flat segment, cycle ``n + 4`` has a single
case. Each slope term shifts the offset left or right by 0 to 15 at
``CNT_W + 15`` bits, and the two terms and the start probability are added at
``CNT_W + 17`` bits. A sum at or above ``0x10000`` gives ``0xFFFF``. With
``K0 = K4`` every depth falls into one of the two flat cases, which gives the
step.

LFSR lanes
~~~~~~~~~~

Each lane's LFSR is compared in cycle ``n + 5`` and, when the release is
compared, advances 16 Galois steps at the next edge. The 16 steps are one XOR
network, so a lane leaps once per cycle at most. The register is enabled only
by a compared release, and it holds in every other cycle.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Count
     - Width
     - Reset
     - Loaded when
   * - EWMA ``A``
     - ``NQ``
     - ``EWMA_W``
     - 0
     - a lane asks for an update of the queue
   * - LFSR
     - 2
     - 16
     - ``0xACE1``, ``0x5EED``
     - the lane's release in cycle ``n + 5`` is compared
   * - pending curves
     - 1
     - ``4 * (5 * CNT_W + 112)``
     - 0
     - the edge after ``csr_commit``
   * - batch curves
     - 1
     - ``4 * (5 * CNT_W + 112)``
     - 0
     - three edges after ``csr_commit``
   * - lane valid and compare flags, ``_s4`` and ``_s5``
     - 2 per stage
     - 2
     - 0
     - a valid release in the previous stage, or the stage is valid
   * - lane tag, error and queue, ``_s4`` and ``_s5``
     - 2 per stage
     - ``18 + QIDX_W``
     - none
     - a valid release in the previous stage
   * - curve offset, start and slope (``_s4``), probability (``_s5``)
     - 2 per stage
     - ``CNT_W + 28``, 16
     - none
     - a compared release in the previous stage

bv_stat
-------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Source or use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock, synchronized active-low reset
   * - ``cfg_cg_force``
     - in
     - 1
     - bv_csr, ``CTRL.CG_FORCE``, for the gates inside the bank
   * - ``adm_drop_valid_s3``, ``adm_hovf_valid_s3``
     - in
     - 2
     - bv_adm, per enqueue lane
   * - ``adm_drop_queue_s3``
     - in
     - ``2*QIDX_W``
     - bv_adm
   * - ``adm_hovf_group_s3``
     - in
     - ``2*GIDX_W``
     - bv_adm
   * - ``ecn_mark_valid_s5``
     - in
     - 2
     - bv_ecn
   * - ``ecn_mark_queue_s5``
     - in
     - ``2*QIDX_W``
     - bv_ecn
   * - ``pfc_xoff``
     - in
     - ``NG``
     - bv_pfc, the registered XOFF states
   * - ``csr_stat_req``, ``csr_stat_index``
     - in
     - 1, ``STAT_IDX_W``
     - bv_csr, held until acknowledged
   * - ``stat_csr_ack``, ``stat_csr_data``
     - out
     - 1, 32
     - bv_csr, registered
   * - ``stat_init_done``
     - out
     - 1
     - bv_lanes, bv_top and bv_csr, registered

Entries use the numbering of the unit interfaces in the Belvedere-TM
microarchitecture. Every entry has an accumulator of ``ACC_W`` bits in flops
and a 32-bit word in a bank of ``NUM_STAT`` words behind bv_ram_1r1w.

Accumulators
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Entries
     - Source
     - Most events per cycle
   * - ``Q_DROPS``
     - ``adm_drop_*_s3``, two enqueue lanes
     - 2
   * - ``Q_MARKS``
     - ``ecn_mark_*_s5``, two release lanes
     - 2
   * - ``G_XOFF_CYCLES``
     - ``pfc_xoff``
     - 1
   * - ``G_HDRM_OVF``
     - ``adm_hovf_*_s3``, two enqueue lanes
     - 2

An accumulator asks for a flush while its top bit is set, which is half range
(``H = 2^(ACC_W-1)``). Each accumulator sits in its own always block and is
enabled only by an event or by its own clear.

Bank access
~~~~~~~~~~~

The bank takes one operation per cycle, either a flush or an APB read, and an
APB read goes first. An operation on entry ``e`` issued in cycle ``t`` runs as
follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Flush
     - APB read
   * - ``t``
     - bank read of ``e``, accumulator snapshot, the accumulator keeps only the
       events of cycle ``t``
     - the same
   * - ``t + 1``
     - bank write of ``e`` with the word plus the snapshot, saturated at
       ``0xFFFFFFFF``
     - bank write of zero to ``e``, the word plus the snapshot is registered
   * - ``t + 2``
     -
     - ``stat_csr_ack`` with ``stat_csr_data``

The snapshot and the clear of the accumulator happen at one edge, and the bank
word is cleared by the write that follows its read. A read therefore returns
every event counted before cycle ``t`` and clears exactly those, and events of
cycle ``t`` go to the next read. A request is taken when ``csr_stat_req`` is
high, the bank sweep has ended and no earlier request is still waiting for its
acknowledge, so APB reads are issued at least three cycles apart.

A flush pointer walks the entries in index order, one step in every cycle with
no APB read, and wraps after ``NUM_STAT - 1``. The entry under the pointer is
flushed when its accumulator asks. The pointer is the only arbiter, so no
request vector is searched.

Forwarding
~~~~~~~~~~

The write of an operation issued in cycle ``t`` happens in cycle ``t + 1``. An
operation issued in cycle ``t + 1`` on the same entry reads the bank in that
same cycle and would get the old word. The written word and a hit flag are
registered, and the hit replaces ``rd_data`` in cycle ``t + 2``. A write in
cycle ``t`` reaches the bank before any read issued in ``t + 1`` returns, so no
older write can be in flight. The result does not depend on the bank's
behaviour on a read and write of one address.

Reset sweep
~~~~~~~~~~~

After reset the write port writes zero to entries 0 to ``NUM_STAT - 1``, one
per cycle, starting in the first cycle after release. ``stat_init_done`` rises
``NUM_STAT`` edges after release, and no flush or APB read is issued before it.
The sweep runs through the write-back stage, whose valid and entry registers
reset to 1 and 0 and step through the entries, so the write enable and address
of the bank come straight from registers. Its zero word is selected on the data
path only.
The accumulators count during the sweep, though no event can occur while every
request ready is low and every group is empty.

Accumulator width
~~~~~~~~~~~~~~~~~

Let ``N = NUM_STAT`` and ``r = 2``, the most events that reach one accumulator
in a cycle. Between two visits of the flush pointer to one entry there are
``N`` free cycles and ``k`` APB cycles. APB reads are at least three cycles
apart and fall strictly between the visits, so ``k <= (N + 1) / 2`` and the
interval is at most

.. code-block:: text

   P = N + (N + 1) / 2

cycles, rounded down (``N`` is even in every build). An accumulator that is
not flushed at a visit holds less than ``H`` at that visit. Up to the next
visit it gains at most ``r * P``, so it never exceeds ``H - 1 + r * P``. A flush
leaves only the events of the flush cycle, at most ``r``, and an APB read of the
entry only lowers the value. From reset to the first visit after the sweep an
accumulator gains at most ``r * (N + P)``, which is below the same bound
because ``H > r * N``.

``ACC_W = $clog2(r * P + 1) + 1``, so ``H >= r * P + 1`` and the bound is at
most ``2H - 1``. No accumulator can overflow at the worst-case event rate.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_STAT``
     - ``P``
     - ``ACC_W``
     - ``H``
     - Largest value
   * - formal (2, 2, 32)
     - 16
     - 24
     - 7
     - 64
     - 111
   * - all-minimum (1, 4, 4096)
     - 16
     - 24
     - 7
     - 64
     - 111
   * - default (4, 8, 16384)
     - 128
     - 192
     - 10
     - 512
     - 895
   * - all-maximum (8, 8, 65536)
     - 256
     - 384
     - 11
     - 1024
     - 1791

An entry gains at most ``2^ACC_W - 1`` per flush and is added at 33 bits, so
its saturation needs only the carry.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Count
     - Width
     - Reset
     - Loaded when
   * - accumulator
     - ``NUM_STAT``
     - ``ACC_W``
     - 0
     - an event or a clear of the entry
   * - flush pointer
     - 1
     - ``STAT_IDX_W``
     - 0
     - a cycle with no APB read after the sweep
   * - sweep active flag
     - 1
     - 1
     - active
     - the last cycle of the sweep
   * - operation in flight (valid, read, entry, snapshot)
     - 1
     - ``STAT_IDX_W + ACC_W + 2``
     - valid 1, read 0, entry 0
     - every cycle of the sweep, an operation is issued, or one is in flight
   * - forward hit and word
     - 1
     - 33
     - hit 0
     - a bank read
   * - request taken, acknowledge
     - 1
     - 2
     - 0
     - every cycle
   * - read data
     - 1
     - 32
     - none
     - an APB read is written back

Timing
------

The curve is split over two cycles, with the breakpoint subtracts in one and
the slope shift-add in the other, to keep each half well inside the 3.0 ns
cycle at the slow corner. In bv_ecn
the longest path is the EWMA update: the queue select of ``A`` from
``adm_rel_queue_s3``, the ``keep`` subtract, the add of ``Dend << s`` and the
write select into every EWMA register. ``acct_rel_depth_end_s3`` enters only
that last add, so it can arrive later in the cycle than the other inputs. The
segment select has the most slack of the ``_s3`` paths, because the curve
select and the breakpoint reads come from registers.

In bv_stat the snapshot select (``NUM_STAT`` to one, ``ACC_W`` bits) and the
bank read are the only wide paths. The clear of an accumulator is decoded next
to it from the flush pointer and the request index, so it does not wait for the
select.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Checker
     - Property
     - Checked
   * - ``bv_ecn_checker``
     - configuration sets
     - ``csr_commit`` is never high in two consecutive cycles, and the curve
       inputs change only in a cycle with ``csr_commit`` high
   * - ``bv_ecn_checker``
     - curve alignment
     - the batch copy equals the ``cfg_curve_*`` inputs of three cycles
       earlier
   * - ``bv_ecn_checker``
     - LFSR
     - a lane is never zero, holds when not compared and leaps 16 steps when
       compared
   * - ``bv_ecn_checker``
     - idle EWMA
     - the EWMA of a queue with no update holds its value
   * - ``bv_ecn_checker``
     - response
     - ``ecn_rsp_valid_s5`` and the compare flag follow ``adm_rel_valid_s3``
       and the compare condition by two cycles, a mark needs a compared release
       without error, and ``ecn_mark_valid_s5`` equals ``ecn_rsp_mark_s5``
   * - ``bv_ecn_checker``
     - input fields
     - ``adm_ewma_weight_s3`` is at most 10 while a release is valid, and every
       error code is one of the three defined
   * - ``bv_stat_checker``
     - accumulator range
     - no accumulator exceeds ``H - 1 + r * P``, and one that is not cleared
       never decreases
   * - ``bv_stat_checker``
     - one bank operation
     - no flush and APB read in the same cycle, and neither during the sweep
   * - ``bv_stat_checker``
     - sweep
     - every entry is written during the sweep, ``stat_init_done`` rises within
       ``NUM_STAT + 8`` cycles of reset release and stays high
   * - ``bv_stat_checker``
     - bank words
     - a word changes only at an edge that ends a cycle with a bank write to
       it, in the flop and the array build of the bank
   * - ``bv_stat_checker``
     - request handshake
     - ``csr_stat_req`` and ``csr_stat_index`` hold until the acknowledge and
       the request falls after it, the index is inside the build, an
       acknowledge answers a request, and no request waits 6 cycles
