Belvedere-TM interface specification
====================================

Belvedere-TM decides, accounts and signals for the shared packet buffer of one
switch pipeline. The packet buffer asks for two enqueue verdicts and two
releases per cycle. The engine answers each enqueue with admit or drop, answers
each release with an ECN mark or an error, keeps the cell counts of every
ingress priority group and egress queue, and sends priority flow control (PFC)
requests to each MAC. It never sees packet data.

This page specifies what is seen at the ports and registers. A reference model
written from it alone must predict every verdict, response, counter, PFC request
and statistic.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Supported range
     - Meaning
   * - ``NUM_PORTS``
     - 4
     - 1 to 8
     - ingress and egress ports
   * - ``NUM_PRIOS``
     - 8
     - 4 to 8
     - priorities per port, one group and one queue each
   * - ``NUM_CELLS``
     - 16384
     - 4096 to 65536
     - 256-byte buffer cells

The group of a packet is (ingress port, priority) and its queue is (egress port,
queue). ``CNT_W`` is ``$clog2(NUM_CELLS + 1)`` (15 in the default build). Every
cell count, pool size, reserve, limit and breakpoint is ``CNT_W`` bits wide and
unsigned. The formal harness elaborates below the supported range (2 ports,
2 priorities, ``NUM_CELLS`` = 32, so 6-bit counts). The shipped builds are the
default, the all-minimum build (1, 4, 4096) and the all-maximum build
(8, 8, 65536).

Ports
-----

All streams use valid/ready. A transfer happens at a rising edge of
``clk_core`` where valid and ready are both high. Once an output raises valid,
its payload holds until the transfer, except on the PFC streams. Inputs may
raise and drop valid freely.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_core``
     - in
     - 1
     - the only clock, 333 MHz
   * - ``rst_core_n``
     - in
     - 1
     - asynchronous active-low reset, released internally through a
       two-stage synchronizer
   * - ``irq``
     - out
     - 1
     - level, OR of ``IRQ_STATUS & IRQ_ENABLE``

.. list-table:: Enqueue request, lane ``L`` = 0 or 1 (``enq0_*``, ``enq1_*``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``enqL_valid``
     - in
     - 1
     -
   * - ``enqL_ready``
     - out
     - 1
     -
   * - ``enqL_in_port``
     - in
     - 3
     - ingress port
   * - ``enqL_prio``
     - in
     - 3
     - ingress priority
   * - ``enqL_out_port``
     - in
     - 3
     - egress port
   * - ``enqL_queue``
     - in
     - 3
     - egress queue
   * - ``enqL_len``
     - in
     - 6
     - packet length in cells, 1 to 63
   * - ``enqL_tag``
     - in
     - 16
     - returned unchanged with the verdict

.. list-table:: Enqueue verdict, lane ``L`` (``vrdL_*``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``vrdL_valid``
     - out
     - 1
     -
   * - ``vrdL_ready``
     - in
     - 1
     -
   * - ``vrdL_tag``
     - out
     - 16
     - tag of the request
   * - ``vrdL_admit``
     - out
     - 1
     - 1 when admitted
   * - ``vrdL_reason``
     - out
     - 3
     - reason code, see below

.. list-table:: Release request, lane ``L`` (``relL_*``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``relL_valid``
     - in
     - 1
     -
   * - ``relL_ready``
     - out
     - 1
     -
   * - ``relL_in_port``
     - in
     - 3
     - ingress port the packet was charged to
   * - ``relL_prio``
     - in
     - 3
     - its ingress priority
   * - ``relL_out_port``
     - in
     - 3
     - its egress port
   * - ``relL_queue``
     - in
     - 3
     - its egress queue
   * - ``relL_len``
     - in
     - 6
     - cells returned
   * - ``relL_ect``
     - in
     - 1
     - packet is ECN-capable
   * - ``relL_tag``
     - in
     - 16
     - returned unchanged with the response

.. list-table:: Release response, lane ``L`` (``rspL_*``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rspL_valid``
     - out
     - 1
     -
   * - ``rspL_ready``
     - in
     - 1
     -
   * - ``rspL_tag``
     - out
     - 16
     - tag of the request
   * - ``rspL_mark``
     - out
     - 1
     - set CE on this packet
   * - ``rspL_error``
     - out
     - 2
     - error code, see below

.. list-table:: PFC request streams, one per port ``p``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``pfc_valid``
     - out
     - ``NUM_PORTS``
     - bit ``p`` for port ``p``
   * - ``pfc_ready``
     - in
     - ``NUM_PORTS``
     - bit ``p`` for port ``p``
   * - ``pfc_class_en``
     - out
     - ``8 * NUM_PORTS``
     - bits ``[8p+7:8p]``, one per priority
   * - ``pfc_quanta``
     - out
     - ``128 * NUM_PORTS``
     - priority ``i`` of port ``p`` at ``[16(8p+i)+15:16(8p+i)]``

.. list-table:: APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     -
   * - ``paddr``
     - in
     - 16
     - byte address
   * - ``pwdata``
     - in
     - 32
     -
   * - ``pstrb``
     - in
     - 4
     - byte write strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     -
   * - ``pready``
     - out
     - 1
     -
   * - ``pslverr``
     - out
     - 1
     - valid with ``pready``

Codes
~~~~~

.. list-table:: Verdict reason
   :header-rows: 1

   * - Code
     - Name
     - Admit
     - Meaning
   * - 0
     - ``ADMIT``
     - 1
     - admitted and charged
   * - 1
     - ``DROP_THRESH``
     - 0
     - lossy packet over its queue's dynamic threshold
   * - 2
     - ``DROP_POOL``
     - 0
     - lossy packet within its threshold, but the shared pool cannot hold it
   * - 3
     - ``DROP_HDRM``
     - 0
     - lossless packet overflows its group's headroom limit or the headroom
       pool (an error)
   * - 4
     - ``MALFORMED``
     - 0
     - length 0, a port at or above ``NUM_PORTS``, or a priority or
       queue at or above ``NUM_PRIOS``

.. list-table:: Release error
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``NONE``
     - cells returned
   * - 1
     - ``MALFORMED``
     - length 0, a port at or above ``NUM_PORTS``, or a priority or
       queue at or above ``NUM_PRIOS``
   * - 2
     - ``COUNT``
     - more cells than the group or the queue holds

A release with an error changes nothing and is never marked.

Timing
~~~~~~

Edges of ``clk_core`` are numbered, and cycle ``t`` is the period that starts at
edge ``t``. A value "in cycle ``t``" is the value a register holds after edge
``t``.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge, for a request accepted at edge ``n``
   * - verdict first valid
     - after ``n + 4``, taken at ``n + 5`` at the earliest
   * - response first valid
     - after ``n + 6``, taken at ``n + 7`` at the earliest
   * - counters include the operation
     - ``n + 4``

Verdicts and responses of one lane come out in request order. The latency above
holds when the lane's output is empty and ready. The request ready of a lane is
a registered flag that falls only when its output is backpressured, and a
transfer accepted by it is never stalled inside the engine. With every output
ready held high, every request ready stays high in every cycle after reset, so
two enqueues and two releases can be accepted at every edge.

Ordering model
--------------

Operations accepted at the same edge form a batch, numbered by that edge. A
batch holds up to two enqueues and up to two releases, in any combination of
lanes. Every empty edge is an empty batch.

1. Every operation of batch ``n`` sees the state left by all batches before
   ``n``.
2. Enqueue lane 1 sees the effect of enqueue lane 0 of its own batch, and
   release lane 1 sees release lane 0. Enqueues and releases of one batch do not
   see each other. All four take effect together at the end of the batch.
3. The dynamic thresholds of batch ``n`` are computed from the shared pool size
   of its own configuration set and the ingress shared pool use left by every
   batch up to ``n - 2`` (the effects of batch ``n - 1`` are not included). Both
   enqueue lanes use the same thresholds.
4. The physical pool checks are exact. Enqueue lane 1 gets only what enqueue
   lane 0, if admitted, left in the shared and headroom pools.
5. Every operation of batch ``n`` reads its whole configuration from the set
   active in cycle ``n``, which holds every commit whose APB access completed at
   or before edge ``n``.

Because of rule 2, a release frees cells for the next batch only.

Accounting
----------

Each admitted packet is charged twice. The ingress view charges its group and
is the physical one. The egress view charges its queue and drives lossy drop
and marking.

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Per
     - Holds
   * - group reserve use ``GR``
     - group
     - cells in the group's minimum reserve
   * - group shared use ``GS``
     - group
     - cells of the group in the shared pool
   * - group headroom use ``GH``
     - group
     - cells of the group in the headroom pool
   * - queue reserve use ``QR``
     - queue
     - cells in the queue's minimum reserve
   * - queue shared use ``QS``
     - queue
     - cells of the queue charged past its reserve
   * - ingress port total
     - port
     - sum of ``GR + GS + GH`` over the port's groups
   * - egress port total
     - port
     - sum of ``QR + QS`` over the port's queues
   * - ingress shared use ``US``
     - block
     - sum of ``GS``
   * - egress shared use
     - block
     - sum of ``QS``, readable only
   * - headroom pool use ``UH``
     - block
     - sum of ``GH``

In what follows, ``a -. b`` is ``max(a - b, 0)``. Every difference of a limit
and a use is taken this way, so a commit that shrinks a size below its current
use gives zero room and never wraps.

Free pools and thresholds
~~~~~~~~~~~~~~~~~~~~~~~~~

The free shared pool is ``F = SHARED_POOL_SIZE -. US`` and the free headroom
pool is ``FH = HDRM_POOL_SIZE -. UH``. A threshold with alpha code ``a`` (0 to
7) is ``T = F >> (4 - a)`` for ``a < 4`` and ``T = min(F << (a - 4), 2^CNT_W - 1)``
for ``a >= 4``, so alpha runs from 1/16 to 8. Both the queue threshold ``TQ``
(queue profile's alpha) and the group threshold ``TG`` (group profile's alpha)
use the ingress free pool ``F`` at the lag of ordering rule 3. The egress shared
use does not enter any threshold.

Enqueue
~~~~~~~

The packet's group profile decides whether it is lossless. With ``n`` the
length, and every counter as the ordering model gives it:

.. code-block:: text

   a = min(n, GP.RESERVE -. GR)        group reserve part
   r = n - a                           group remainder
   b = min(n, QP.RESERVE -. QR)        queue reserve part
   e = n - b                           queue shared part

A lossy packet is checked against its queue threshold and the physical pool.

.. code-block:: text

   thresh_ok = (e == 0) or (QS + e <= TQ)
   pool_ok   = (r <= F)
   verdict   = DROP_THRESH if not thresh_ok
               DROP_POOL   if thresh_ok and not pool_ok
               ADMIT       otherwise
   charges   = GR += a, GS += r, QR += b, QS += e

A lossless packet has no egress check. Its ingress remainder goes to shared up
to the group threshold and to headroom beyond it.

.. code-block:: text

   s       = min(r, TG -. GS, F)
   h       = r - s
   hdrm_ok = (h == 0) or (GH + h <= GP.HDRM_LIMIT and h <= FH)
   verdict = DROP_HDRM if not hdrm_ok, else ADMIT
   charges = GR += a, GS += s, GH += h, QR += b, QS += e

An admitted packet also adds ``n`` to both port totals and updates the pool
uses (``US`` by ``r`` or ``s``, ``UH`` by ``h``, egress shared use by ``e``).
A malformed request is answered ``MALFORMED`` and charged nowhere.
``DROP_HDRM`` and ``MALFORMED`` are errors: each increments its global error
counter and sets its interrupt status bit. Every drop except ``MALFORMED`` also
counts in the drop statistic of the packet's queue, and ``DROP_HDRM`` in the
headroom overflow statistic of its group.

Release
~~~~~~~

A release of ``n`` cells is an error when ``n > GR + GS + GH`` of its group or
``n > QR + QS`` of its queue. Otherwise it returns the cells in the reverse
order of charging, whichever packet charged which part.

.. code-block:: text

   gh = min(n, GH);  gs = min(n - gh, GS);  gr = n - gh - gs
   qs = min(n, QS);  qr = n - qs

A release error changes no counter, increments ``REL_ERR_COUNT`` (``COUNT``) or
``MALFORMED_COUNT`` (``MALFORMED``), and sets the matching interrupt status bit.
Together with ordering rule 2 this means no counter can underflow.

Configuration rule
~~~~~~~~~~~~~~~~~~

The engine does not check its configuration. Software keeps the sum of all
group reserves plus ``SHARED_POOL_SIZE`` plus ``HDRM_POOL_SIZE`` at or below
``NUM_CELLS``, and the sum of all queue reserves plus ``SHARED_POOL_SIZE`` at or
below ``NUM_CELLS``. While a reserve shrinks it counts as
``max(new reserve, live reserve use)``. To move cells between reserves and
pools, software shrinks in one commit, waits until the live counts are under
the new limits, and grows in a second commit. Under this rule no count exceeds
``NUM_CELLS``. A configuration that breaks it can let counts wrap, and the
engine's behaviour is then undefined.

Marking
-------

A release is compared when it has no error, its ``ect`` bit is set, and its
queue profile has ``ECN_EN`` set. Its depth ``D`` is ``QR + QS`` of its queue at
the start of its batch (the same for both release lanes of a batch), or, when
the profile has ``EWMA_EN`` set, ``A >> 10`` where ``A`` is the queue's EWMA as
left by earlier batches.

Curve
~~~~~

Curve ``c`` has breakpoints ``K0`` to ``K4``, a start probability ``P0`` to
``P3`` and a slope ``S0`` to ``S3`` per segment. The probability is

.. code-block:: text

   p = 0                                  if D <  K0
   p = 0xFFFF                             if D >= K4
   p = min(P_i + slope_i(D - K_i), 0xFFFF) otherwise, i = largest of 0..3 with K_i <= D

A slope is the sum of two terms. A term is 0 when off, ``x << s`` when set to
shift left by ``s``, and ``x >> s`` when set to shift right by ``s`` (``s`` from
0 to 15). The sum is taken at full width before the saturation. With
``K0 <= K1 <= ... <= K4``, zero-width segments are never selected, and
``K0 = K4`` gives a step from 0 to ``0xFFFF``.

LFSR lanes
~~~~~~~~~~

Each release lane owns a 16-bit LFSR, stepped in Galois form.

.. code-block:: text

   step(x) = (x >> 1) ^ (0xB400 if x & 1 else 0)
   reset values: lane 0 = 0xACE1, lane 1 = 0x5EED

A compared release of lane ``L`` is marked when the lane's current word is at
most ``p``, and the lane then advances by 16 steps. A lane holds still in every
other cycle. The word is never zero, so ``p = 0`` never marks and ``p = 0xFFFF``
always marks.

EWMA
~~~~

Each queue keeps ``A``, its average depth with 10 fraction bits, reset to zero.
In every batch with at least one release without error from the queue, and when
the queue's profile in that batch's set has ``EWMA_EN`` set, it is updated once
from the queue depth ``Dend = QR + QS`` at the end of the batch (after all four
operations), with ``w`` the weight of that batch's set.

.. code-block:: text

   A = A + ((Dend - (A >> 10)) << (10 - w))

The shift applies to a signed difference. Because the fraction is always 10
bits, a new weight takes effect without rescaling the stored averages. A queue
that is not released from holds its ``A``.

PFC
---

Each group has an XOFF state ``X``, reset to 0. A group is eligible when its
profile is lossless and its port's ``PFC_CTRL.ENABLE`` is set, both in the set
active in cycle ``t``. With ``GS``, ``GH``, ``US`` and the configuration all as
they stand in cycle ``t``, and ``TG`` computed from ``F`` of that cycle,

.. code-block:: text

   set   = GH > 0  or  (GS > 0 and GS >= TG)
   clear = GH == 0 and (GS == 0 or GS < TG -. GP.XON_OFFSET)
   xoff  = eligible and (set or (X and not clear))
   X at edge t+1 = xoff

A group that stops being eligible therefore leaves XOFF at once. ``X`` is shown
in ``GCNT_STATE.XOFF``.

Each port has one request stream. Every group has a pending bit ``P`` and a
refresh timer ``R``, both reset to 0. In cycle ``t`` port ``p`` presents

.. code-block:: text

   pfc_valid[p]       = OR of P over the port's priorities
   pfc_class_en[p][i] = P of priority i
   pfc_quanta[p][i]   = PFC_QUANTA of port p if P and X of priority i, else 0

The payload is live and may change while valid is high. At an edge where
``pfc_ready[p]`` and ``pfc_valid[p]`` are both high, the MAC takes what is
presented, and every priority with ``P`` set is taken. Per group, at edge
``t + 1``:

.. code-block:: text

   take   = P and pfc_valid and pfc_ready             in cycle t
   expire = X and R == 1 and not take                 in cycle t
   P <= (P and not take) or (xoff != X) or expire
   R <= PFC_REFRESH        if take and X
        R - 1              else if X and R > 0
        R                  otherwise

A state change that meets a take therefore stays pending with the new state. A
refresh interval of 0 never expires. A newer state replaces an older one that
was not taken, so a stalled stream never delays an XOFF. The quanta and refresh
interval are those active in cycle ``t``. Priorities at or above ``NUM_PRIOS``
and ports at or above ``NUM_PORTS`` are never pending.

Statistics
----------

.. list-table::
   :header-rows: 1

   * - Statistic
     - Per
     - Counts
   * - ``Q_DROPS``
     - queue
     - verdicts ``DROP_THRESH``, ``DROP_POOL`` and ``DROP_HDRM`` of the queue
   * - ``Q_MARKS``
     - queue
     - marked releases of the queue
   * - ``G_XOFF_CYCLES``
     - group
     - cycles with ``X`` set
   * - ``G_HDRM_OVF``
     - group
     - ``DROP_HDRM`` verdicts of the group

Statistics and the three global error counters are 32 bits, saturate at
``0xFFFFFFFF`` and clear when read. A read returns every event counted up to
one cycle of the access, its cut, and clears exactly those, so the sum of all
reads of one statistic equals the number of its events, with none lost or
counted twice. The cut can be any cycle from the setup phase (the cycle that
ends at the setup edge) to the cycle before the completing edge. Events counted
after the cut are returned by the next read. A read of a saturated counter
returns ``0xFFFFFFFF`` and clears the events up to its cut, of which those past
``0xFFFFFFFF`` are lost. The events of
batch ``n`` are counted from cycle ``n + 4`` on, with the live counters, except
its marks, which are decided with the responses and counted from cycle
``n + 6`` on, and a cycle ``t`` with ``X`` set is counted in ``G_XOFF_CYCLES``
from cycle ``t + 1`` on. A read after 8 idle cycles therefore returns every
event so far.

Configuration and commit
------------------------

Registers from ``0x0040`` to ``0x05FC`` are shadowed. APB writes go to the
shadow set, and reads return the shadow set. Writing ``COMMIT`` with bit 0 set
copies the whole shadow set to the active set at the edge where the access
completes. The active set is what the engine uses. Because each batch reads one
set (ordering rule 5), a commit can never split the two lanes of a batch. The
other registers take effect at the edge where their write completes.

Reset
-----

``rst_core_n`` resets the whole block, which has one clock domain. It clears all
counters, XOFF states, pending bits, timers, EWMAs, FIFOs, statistics and error
counters, loads the register defaults into both sets, and resets the LFSR lanes
to their seeds. PFC requests not yet taken are lost, and a paused link partner
stays paused until its quanta run out.

While ``rst_core_n`` is low and after its release until the statistics bank
has been cleared, every request ready and ``pready`` are low and every output
valid is low. The engine is ready within ``NUM_STAT + 8`` cycles of the release
of ``rst_core_n``, where ``NUM_STAT`` is ``4 * NUM_PORTS * NUM_PRIOS``. The first
edge with ready high accepts normally, and an APB access pending during reset
completes after it.

A reset must go with a flush of the packet buffer. A release of a packet
admitted before the reset finds empty counters and is answered with ``COUNT``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two enqueues of one batch on one group, queue or pool
     - lane 1 sees lane 0's charges
   * - two releases of one batch on one group or queue
     - lane 1 sees lane 0's return, and its count check uses what lane 0 left
   * - enqueue and release of one batch on one counter
     - neither sees the other, and both apply at the end of the batch
   * - two releases of one batch marking one queue
     - both use the depth at the start of the batch, each lane its own LFSR,
       and the EWMA is updated once
   * - commit and a batch at the same edge
     - the batch uses the new set
   * - APB read of a statistic or error counter and an event in the same cycle
     - the event is counted in the next read
   * - ``IRQ_STATUS`` clear and an event of the same bit in the same cycle
     - the bit stays set
   * - PFC take and an XOFF change of the same priority in the same cycle
     - the priority stays pending with its new state
   * - PFC take and a refresh expiry of the same priority
     - the timer reloads and no further request is raised

Registers
---------

Every register is 32 bits at a word-aligned byte address. Bits not listed read
as zero and ignore writes. Byte lanes follow ``pstrb``. A read or write of an
address not listed, of a block entry outside the build (a port at or above
``NUM_PORTS``, a priority at or above ``NUM_PRIOS``), or with ``paddr[1:0]``
not zero answers ``pslverr`` and changes nothing, as does a write to a
read-only register. An access may take wait states, and every access completes
within 8 cycles once the engine is out of reset. A field written ``CNT_W``
wide keeps its low ``CNT_W`` bits.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x42560100``
     - ``[31:16]`` ``0x4256`` (``BV``), ``[15:8]`` major release, ``[7:0]``
       minor release. This is release 1.0.
   * - ``0x0004``
     - ``BUILD``
     - RO
     - build
     - ``[3:0]`` ``NUM_PORTS``, ``[7:4]`` ``NUM_PRIOS``, ``[12:8]`` ``CNT_W``,
       ``[31:16]`` ``NUM_CELLS / 256`` rounded down
   * - ``0x0008``
     - ``COMMIT``
     - WO
     - 0
     - ``[0]`` write 1 to commit, reads 0
   * - ``0x000C``
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` ``CG_FORCE``, every clock enable on
   * - ``0x0010``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` ``HDRM_OVF``, ``[1]`` ``REL_ERR``, ``[2]`` ``MALFORMED``
   * - ``0x0014``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - ``0x0018``
     - ``HDRM_OVF_COUNT``
     - RC
     - 0
     - ``DROP_HDRM`` verdicts
   * - ``0x001C``
     - ``REL_ERR_COUNT``
     - RC
     - 0
     - releases answered ``COUNT``
   * - ``0x0020``
     - ``MALFORMED_COUNT``
     - RC
     - 0
     - malformed enqueues and releases
   * - ``0x0040``
     - ``SHARED_POOL_SIZE``
     - RW, shadowed
     - ``NUM_CELLS``
     - ``[CNT_W-1:0]``
   * - ``0x0044``
     - ``HDRM_POOL_SIZE``
     - RW, shadowed
     - 0
     - ``[CNT_W-1:0]``
   * - ``0x0048``
     - ``EWMA_WEIGHT``
     - RW, shadowed
     - 0
     - ``[3:0]`` ``w``, values above 10 act as 10

.. list-table:: Profiles, curves, selects and PFC (all RW and shadowed)
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - ``0x0100 + 16g + 0x0``
     - ``GPROF_RESERVE`` of group profile ``g`` (0 to 7)
     - 0
     - ``[CNT_W-1:0]``
   * - ``0x0100 + 16g + 0x4``
     - ``GPROF_CTRL``
     - ``0x4``
     - ``[2:0]`` ``ALPHA`` code, ``[8]`` ``LOSSLESS``
   * - ``0x0100 + 16g + 0x8``
     - ``GPROF_HDRM_LIMIT``
     - 0
     - ``[CNT_W-1:0]``
   * - ``0x0100 + 16g + 0xC``
     - ``GPROF_XON_OFFSET``
     - 0
     - ``[CNT_W-1:0]``
   * - ``0x0200 + 16q + 0x0``
     - ``QPROF_RESERVE`` of queue profile ``q`` (0 to 7)
     - 0
     - ``[CNT_W-1:0]``
   * - ``0x0200 + 16q + 0x4``
     - ``QPROF_CTRL``
     - ``0x4``
     - ``[2:0]`` ``ALPHA`` code, ``[8]`` ``ECN_EN``, ``[9]`` ``EWMA_EN``,
       ``[17:16]`` ``CURVE``
   * - ``0x0300 + 64c + 4k``
     - ``CURVE_K`` ``k`` = 0 to 4 of curve ``c`` (0 to 3)
     - 0
     - ``[CNT_W-1:0]``
   * - ``0x0314 + 64c + 4i``
     - ``CURVE_P`` ``i`` = 0 to 3
     - 0
     - ``[15:0]``
   * - ``0x0324 + 64c + 4i``
     - ``CURVE_SLOPE`` ``i`` = 0 to 3
     - 0
     - ``[5:0]`` term 0, ``[13:8]`` term 1. A term is ``[5]`` on,
       ``[4]`` right (0 left), ``[3:0]`` shift
   * - ``0x0400 + 4p``
     - ``GSEL`` of port ``p``
     - 0
     - ``[4i+2:4i]`` group profile of priority ``i``
   * - ``0x0420 + 4p``
     - ``QSEL`` of port ``p``
     - 0
     - ``[4i+2:4i]`` queue profile of queue ``i``
   * - ``0x0500 + 16p + 0x0``
     - ``PFC_CTRL`` of port ``p``
     - 0
     - ``[0]`` ``ENABLE``
   * - ``0x0500 + 16p + 0x4``
     - ``PFC_QUANTA``
     - ``0xFFFF``
     - ``[15:0]`` quanta sent with XOFF
   * - ``0x0500 + 16p + 0x8``
     - ``PFC_REFRESH``
     - 0
     - ``[15:0]`` refresh interval in cycles, 0 for none

Fields of ``GSEL`` and ``QSEL`` for priorities at or above ``NUM_PRIOS`` read as
zero.

.. list-table:: Live counters (RO), with ``x = 8 * port + priority``
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - ``0x1000 + 16x + 0x0``
     - ``GCNT_RESERVE_USE``
     - ``GR``
   * - ``0x1000 + 16x + 0x4``
     - ``GCNT_SHARED_USE``
     - ``GS``
   * - ``0x1000 + 16x + 0x8``
     - ``GCNT_HDRM_USE``
     - ``GH``
   * - ``0x1000 + 16x + 0xC``
     - ``GCNT_STATE``
     - ``[0]`` ``XOFF``
   * - ``0x1400 + 16x + 0x0``
     - ``QCNT_RESERVE_USE``
     - ``QR``
   * - ``0x1400 + 16x + 0x4``
     - ``QCNT_SHARED_USE``
     - ``QS``
   * - ``0x1400 + 16x + 0x8``
     - ``QCNT_EWMA``
     - ``A``, ``CNT_W + 10`` bits
   * - ``0x1800 + 8p + 0x0``
     - ``IN_PORT_TOTAL``
     -
   * - ``0x1800 + 8p + 0x4``
     - ``OUT_PORT_TOTAL``
     -
   * - ``0x1840``
     - ``SHARED_USE_IN``
     - ``US``
   * - ``0x1844``
     - ``SHARED_USE_OUT``
     - egress shared use
   * - ``0x1848``
     - ``HDRM_POOL_USE``
     - ``UH``

A live counter read returns the value held in one cycle of the access, between
its setup edge and its completing edge, so a value read under traffic is
exact only to within the length of the access. ``QCNT_EWMA`` follows the counters, so the update of
batch ``n`` is visible from cycle ``n + 4``.

.. list-table:: Statistics (RC), with ``x = 8 * port + priority``
   :header-rows: 1

   * - Offset
     - Name
   * - ``0x2000 + 8x + 0x0``
     - ``Q_DROPS``
   * - ``0x2000 + 8x + 0x4``
     - ``Q_MARKS``
   * - ``0x2400 + 8x + 0x0``
     - ``G_XOFF_CYCLES``
   * - ``0x2400 + 8x + 0x4``
     - ``G_HDRM_OVF``

The C header ``include/bv_regs.h`` carries the same offsets and fields.
