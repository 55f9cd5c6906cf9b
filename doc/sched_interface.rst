bv_sched interface specification
================================

bv_sched is the hierarchical egress scheduler of one 4 x 100GbE switch
pipeline. For each egress port it decides which queue sends the next packet.
The packet buffer tells it when a packet is stored in a queue, takes its
grants, and reports the length of each granted packet when it reads the
packet's descriptor. The MAC of each port passes on the priority flow control
(PFC) frames that the link partner sends. The scheduler never sees packet data.

Each port has four scheduling nodes and ``NUM_PRIOS`` queues, and queue ``q``
carries priority ``q``. Every queue belongs to one node of its port. A port
picks a node first, by strict priority and then by deficit weighted round robin
(DWRR), and then a queue of that node by the same two rules. Each queue can be
shaped by a token bucket, and each priority can be paused by the link partner.

This page specifies what is seen at the ports and registers. A reference model
written from it alone must predict every grant, error bit, interrupt and
register read.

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
     - egress ports, each scheduled on its own
   * - ``NUM_PRIOS``
     - 8
     - 4 to 8
     - queues per port
   * - ``NUM_CELLS``
     - 16384
     - 4096 to 65536
     - buffer cells, the largest packet count of a queue

``CNT_W`` is ``$clog2(NUM_CELLS + 1)`` (15 in the default build). The shipped
builds are the default, the all-minimum build (1, 4, 4096) and the all-maximum
build (8, 8, 65536). The formal harness may elaborate below the supported range
(2 ports, 4 queues, narrow counts), so no range check stops elaboration.

Fixed widths
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Format
   * - packet length
     - 14
     - unsigned bytes, 1 to 16,383
   * - quantum
     - 20
     - unsigned bytes, 16,383 to 1,048,575
   * - deficit
     - 22
     - two's complement bytes, held at -2,097,152 at the low end
   * - shaper rate
     - 24
     - unsigned wire bytes per cycle, 16 fractional bits
   * - burst size
     - 20
     - unsigned bytes
   * - tokens
     - 38
     - two's complement bytes, 16 fractional bits, held at -2\ :sup:`37` at the
       low end
   * - per-packet overhead
     - 8
     - unsigned bytes
   * - pause timer and pause time
     - 16
     - unsigned pause quanta
   * - pause-quantum increment
     - 16
     - unsigned quanta per cycle, all 16 bits fractional

Ports
-----

All streams use valid/ready. A transfer happens at a rising edge of
``clk_core`` where valid and ready are both high. The grant output holds its
payload from the edge that raises valid until the transfer. Inputs may raise
and drop valid freely. Outside reset, every enqueue, report and PFC ready is
high in every cycle, so the scheduler never stalls the buffer or a MAC.

Per-port streams are packed with port 0 in the least significant bits. Field
``i`` of port ``p`` in a packed vector of field width ``W`` is bits
``[p*W + W - 1 : p*W]``, and pause time ``c`` of port ``p`` is field
``8*p + c`` of ``rxpfc_time``.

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
     - active-low asynchronous reset
   * - ``irq``
     - out
     - 1
     - level, high while any bit of ``ERR_STATUS`` and the same bit of
       ``ERR_ENABLE`` are both set

.. list-table:: Enqueue notices, lane ``i`` of 0 and 1
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``enq<i>_valid``
     - in
     - 1
     -
   * - ``enq<i>_ready``
     - out
     - 1
     -
   * - ``enq<i>_port``
     - in
     - 3
     - egress port of the stored packet
   * - ``enq<i>_queue``
     - in
     - 3
     - queue of the stored packet

.. list-table:: Grants, reports and received PFC, one stream of each per port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``grant_valid``
     - out
     - ``NUM_PORTS``
     -
   * - ``grant_ready``
     - in
     - ``NUM_PORTS``
     -
   * - ``grant_queue``
     - out
     - ``3 * NUM_PORTS``
     - queue whose head packet the port sends next
   * - ``rpt_valid``
     - in
     - ``NUM_PORTS``
     -
   * - ``rpt_ready``
     - out
     - ``NUM_PORTS``
     -
   * - ``rpt_len``
     - in
     - ``14 * NUM_PORTS``
     - length in bytes of the oldest unreported grant of the port
   * - ``rxpfc_valid``
     - in
     - ``NUM_PORTS``
     - one received PFC frame
   * - ``rxpfc_ready``
     - out
     - ``NUM_PORTS``
     -
   * - ``rxpfc_class_en``
     - in
     - ``8 * NUM_PORTS``
     - class-enable vector of the frame, bit ``c`` for priority ``c``
   * - ``rxpfc_time``
     - in
     - ``128 * NUM_PORTS``
     - pause time of each priority, 16 bits each, in pause quanta

.. list-table:: APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel``
     - in
     - 1
     -
   * - ``penable``
     - in
     - 1
     -
   * - ``pwrite``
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
     - byte lanes of a write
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

Reports of a port come in grant order and carry no queue. The scheduler keeps
the queue of every outstanding grant of a port in a first-in first-out list of
32 entries. A grant is outstanding from the edge at which it is picked until
its report, so the presented grant counts. The buffer must report a grant
within 64 cycles of taking it. Notices and reports of packets stored before a
reset must not be sent after it, because the buffer is flushed with the
scheduler.

Timing
------

Edges of ``clk_core`` are numbered, and cycle ``t`` is the period that starts
at edge ``t``. A value "in cycle ``t``" is the value a register holds after
edge ``t``. A transfer "at edge ``t``" is one where valid and ready are both
high in cycle ``t - 1``.

Every register of the scheduler changes only at edges, and every rule below
reads the values held in cycle ``t - 1`` and the transfers at edge ``t`` to
give the values in cycle ``t``. In particular, a pick made in cycle ``t - 1``
sees every notice, report, PFC frame and register write at edges up to
``t - 1`` and none at edge ``t``, and its grant is presented from cycle ``t``.

Latency. A notice at edge ``t`` to an empty queue of an enabled port that has
no grant presented and no queue eligible gives a grant of that queue presented
in cycle ``t + 1``, provided the queue is not paused and conforms.

Scheduling
----------

Eligibility
~~~~~~~~~~~

Queue ``q`` of port ``p`` is eligible in a cycle when all of these hold:

- its packet count is above zero,
- its pause timer is zero,
- its shaping is off, or its tokens are zero or more.

A node is eligible when one of its queues is eligible. A port can pick in a
cycle when ``CTRL.ENABLE`` is set, its grant register is empty or is taken at
the end of the cycle (``grant_valid`` low, or ``grant_valid`` and
``grant_ready`` both high), fewer than 32 of its grants are outstanding, and
one of its nodes is eligible. A port that can pick always picks.

Pick
~~~~

A pick is made in one cycle, first at the node level among the port's four
nodes and then at the queue level among the queues of the chosen node. Both
levels follow the same rule over their members, where a member of the node
level is a node (``N`` = 4 members, pointer ``NODE_PTR``, per port) and a member
of the queue level is a queue of the chosen node (``N`` = ``NUM_PRIOS`` indices,
pointer ``QUEUE_PTR`` of that node).

1. If an eligible member is strict, the eligible strict member of highest index
   is picked.
2. Otherwise the eligible members are all DWRR members. If one of them has a
   deficit above zero, the pick is the first such member after the pointer.
3. Otherwise the cycle is a refill: every eligible DWRR member gains its
   quantum at the end of the cycle, and the pick is the first eligible member
   after the pointer whose deficit plus quantum is above zero.
4. If no eligible member qualifies under rule 3, the pick is the first eligible
   member after the pointer.

"The first member of a set after the pointer" is the member ``(ptr + k) mod N``
of smallest ``k`` from 1 to ``N`` that is in the set, so the member the pointer
names comes last. A DWRR pick sets the pointer of its level to the picked
member. A strict pick leaves it alone. Pointers reset to ``N - 1``, so the first
DWRR pick goes to the lowest eligible index.

Because every quantum is at least the largest packet length, rule 4 can apply
only while reports lag behind grants.

At the edge that ends the pick cycle, the grant register of the port loads the
picked queue and its valid, the queue's packet count drops by one, the grant
joins the outstanding list, the pointers move and refills are added. A port that
does not pick keeps its grant register, except that a taken grant clears its
valid.

Deficits
~~~~~~~~

Every queue and every node has a deficit. A strict member's deficit holds still:
it gains nothing, is charged nothing and is not cleared. For a DWRR member, the
deficit at each edge becomes

``max(D + R - L, -2^21)``

where ``D`` is its deficit, ``R`` its quantum if the cycle was a refill that
names it and zero otherwise, and ``L`` the length of a report at that edge that
charges it. Then, if the member was empty in the cycle before the edge and the
result is above zero, the deficit becomes zero. A queue is empty when its packet
count is zero, and a node is empty when every queue that belongs to it is
empty. A negative deficit is kept.

A refill names only members whose deficit is zero or less, so a deficit never
exceeds 1,048,575, the largest quantum, and needs no upper limit. While the
strict flags and nodes stay as they are, a deficit also stays at or above
-524,256, the charge of 32 outstanding grants of 16,383 bytes. The floor of
-2\ :sup:`21` is reached only when charges land on a member that did not pay for
them at its picks: grants picked while their queue was strict and reported after
it became a DWRR member, or reported after their queue moved to another node.

A report charges the queue at the head of the outstanding list of its port, and
the node to which that queue belongs at the time of the report, each only if it
is a DWRR member at that time. The quantum, strict flag and node used at an edge
are the register values held in the cycle before it.

Reports
~~~~~~~

Every report at an edge removes the head of its port's outstanding list. A
report of length zero charges nothing and sets ``ERR_STATUS.RPT_ZERO``. A report
when the port has no outstanding grant is ignored and sets
``ERR_STATUS.RPT_EMPTY``. A report of non-zero length charges the deficits
above and the shaper below. The outstanding count of a port changes at each
edge by its pick less its report.

Shaping
~~~~~~~

Each queue has tokens ``T``, a rate ``r``, a burst ``B`` (``QUEUE_BURST`` in
bytes, as ``B * 2^16`` in the token format) and a shaping enable. With shaping
on, the tokens at each edge become

``max(min(T + r, B) - C, -2^37)``

where ``C`` is ``(L + O) * 2^16`` for a report of non-zero length ``L`` of this
queue at that edge, ``O`` is the port's ``OVERHEAD``, and ``C`` is zero
otherwise. A bucket above its burst, after ``QUEUE_BURST`` is lowered, drops to
the burst at the next edge. With shaping off, the tokens hold still, reports do
not charge them and the queue always conforms. Rates are in wire bytes, so 37.5
bytes per cycle (``0x258000``) is the full rate of 100 Gb/s at 333.33 MHz.

A grant is charged only at its report, so tokens above ``B`` are lost also while
grants wait for their reports. A backlogged queue is sent at its configured rate
when ``B`` is at least ``(n + 2) * r``, where ``n`` is the longest time in cycles
that a grant of the queue is outstanding (65 for a grant taken at the next edge
and reported 64 cycles later), and a smaller burst can send less.

Tokens never exceed the largest burst, 1,048,575 bytes. While shaping stays on,
they also stay at or above -532,416 bytes, the charge of 32 outstanding grants
of 16,383 bytes plus an overhead of 255. The floor of -2\ :sup:`21` bytes
(-2\ :sup:`37` in the token format) is reached only when shaping is switched on
while grants picked with shaping off are outstanding.

Pause
~~~~~

Each port has a pause-quantum accumulator of 16 bits and a timer for each of
its ``NUM_PRIOS`` priorities. In a cycle in which any timer of the port is above
zero, the accumulator adds ``PAUSE_INCR`` at the end of the cycle, and the carry
out of that 16-bit add is the tick of that edge. In a cycle in which every timer
is zero, the accumulator holds still and there is no tick.

At each edge, the timer of priority ``c`` of port ``p`` becomes:

1. the frame's time ``c``, if a PFC frame of port ``p`` at that edge has class
   bit ``c`` set,
2. otherwise zero, if a write to ``PAUSE_CLEAR`` of port ``p`` completing at
   that edge has bit ``c`` set,
3. otherwise the timer less one, if the edge has a tick and the timer is above
   zero,
4. otherwise unchanged.

A priority is paused while its timer is above zero, so a frame with time zero
resumes the priority from the next cycle. Class bits and times of priorities at
or above ``NUM_PRIOS`` are ignored. ``PAUSE_INCR`` resets to ``38400``
(``0x9600``), which is 0.5859375 quanta per cycle: a quantum is 512 bit times,
5.12 ns at 100 Gb/s, and a cycle is 3.0 ns.

Backlog and errors
------------------

Each queue has a packet count of ``CNT_W`` bits. At each edge, the notices at
that edge are taken lane 0 first. A notice whose port is at or above
``NUM_PORTS`` or whose queue is at or above ``NUM_PRIOS`` is ignored and sets
``ERR_STATUS.ENQ_RANGE``. A notice to a queue whose count, after lane 0 of the
same edge, is ``NUM_CELLS`` is ignored and sets ``ERR_STATUS.ENQ_OVERFLOW``.
Every other notice adds one. A pick of the queue in the cycle before the edge
then takes one away. A pick is only made of a queue whose count is above zero,
so a count never goes below zero.

An error bit is set at the edge of the transfer that causes it. It stays set
until software writes one to it, and a write that completes at the same edge as
a new error of the same bit leaves the bit set. ``irq`` follows the status and
enable registers in the same cycle.

Reset
-----

While ``rst_core_n`` is low and until the reset synchronizer has released
the logic, every input ready, ``pready`` and ``grant_valid`` are low. When
``rst_core_n`` rises clear of the recovery and removal window of an edge, every
enqueue, report and PFC ready rises at the third rising edge of ``clk_core``
after it. A rise inside the window of edge ``t`` may be taken at edge ``t`` or
``t + 1``, so the readies rise at edge ``t + 2`` or ``t + 3``. They stay high
until the next reset. An APB access pending during reset completes after it.

Reset loads every register with its reset value, every packet count, deficit,
outstanding count, token count and accumulator with zero, every pointer with
its highest index, and every pause timer with ``0xFFFF``. The pause timers do not
clear because the link partner may have paused a priority just before the
reset. Each priority stays paused until its time runs out, a frame names it, or
software writes its bit of ``PAUSE_CLEAR``. Ports are disabled after reset.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle or at the same edge
     - Outcome
   * - two notices to one queue
     - lane 0 is taken first, and each is checked against ``NUM_CELLS``
   * - a notice and a pick of one queue
     - both apply, the pick having seen the count before the notice
   * - a report and a pick of one port
     - both apply, the pick having seen the outstanding count before the report
   * - a grant taken and a pick of one port
     - the grant register loads the new pick at that edge
   * - a refill and a report charge of one deficit
     - both apply, then the result is held at the floor
   * - a refill and a report charge of one bucket
     - the refill is capped at the burst before the charge
   * - a PFC frame and a ``PAUSE_CLEAR`` write naming one priority
     - the frame's time is loaded
   * - a PFC frame and a tick of one timer
     - the frame's time is loaded
   * - an error and a write of one to clear the same bit
     - the bit stays set
   * - a register write and a pick or update that reads it
     - the pick of the cycle that ends at the completing edge uses the old
       value, and every later one the new value
   * - a write clearing ``CTRL.ENABLE`` and a pick of the port
     - the pick of the cycle that ends at the completing edge is made

Registers
---------

Access
~~~~~~

Every access takes exactly one wait state: ``pready`` is low in the first
cycle of the access phase and high in the second. A read returns the value held
in the first cycle of the access phase, so it includes every update at earlier
edges. A write changes its register at the edge that completes the transfer,
the edge at which ``pready`` is high.

Every register is 32 bits at a word-aligned byte address. Bits not listed read
as zero and ignore writes. Byte lanes follow ``pstrb``: the written value is
``pwdata`` in the lanes whose strobe is set and the register's value in the
others, and every check below applies to that value. In ``ERR_STATUS`` and
``PAUSE_CLEAR`` a lane whose strobe is low writes zeros, so it clears nothing.
An access answers ``pslverr`` and changes nothing when:

- ``paddr[1:0]`` is not zero,
- the address is not listed, or names a port at or above ``NUM_PORTS`` or a
  queue at or above ``NUM_PRIOS``,
- it writes a read-only register,
- it writes ``NODE_CFG`` or ``QUEUE_CFG`` while ``CTRL.ENABLE`` of that port is
  set,
- it writes a ``QUANTUM`` with a value below 16,383 or above 1,048,575.

A read that answers ``pslverr`` returns zero, and so does a read of
``PAUSE_CLEAR``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x42530100``
     - ``[31:16]`` ``0x4253`` (``BS``), ``[15:8]`` major release 1, ``[7:0]``
       minor release 0
   * - ``0x0004``
     - ``BUILD``
     - RO
     - build
     - ``[3:0]`` ``NUM_PORTS``, ``[7:4]`` ``NUM_PRIOS``, ``[12:8]`` ``CNT_W``,
       ``[31:16]`` ``NUM_CELLS / 256``
   * - ``0x0010``
     - ``ERR_STATUS``
     - W1C
     - 0
     - ``[0]`` ``ENQ_RANGE``, ``[1]`` ``ENQ_OVERFLOW``, ``[2]`` ``RPT_EMPTY``,
       ``[3]`` ``RPT_ZERO``
   * - ``0x0014``
     - ``ERR_ENABLE``
     - RW
     - 0
     - ``[3:0]`` interrupt enable of each ``ERR_STATUS`` bit

Port registers
~~~~~~~~~~~~~~

Port ``p`` has a block at ``0x0100 + 0x20 * p``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` ``ENABLE``
   * - ``0x04``
     - ``PAUSE_INCR``
     - RW
     - ``0x9600``
     - ``[15:0]`` pause quanta per cycle, 16 fractional bits
   * - ``0x08``
     - ``OVERHEAD``
     - RW
     - 20
     - ``[7:0]`` bytes added to each report's length for the shapers
   * - ``0x0C``
     - ``PAUSE_CLEAR``
     - WO
     - 0
     - ``[7:0]`` write one to set the pause timer of that priority to zero
   * - ``0x10``
     - ``OUTSTANDING``
     - RO
     - 0
     - ``[5:0]`` grants picked and not yet reported, 0 to 32

Node registers
~~~~~~~~~~~~~~

Node ``n`` of port ``p`` has a block at ``0x0400 + 0x10 * (4 * p + n)``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0``
     - ``NODE_CFG``
     - RW, locked
     - 0
     - ``[0]`` ``STRICT``
   * - ``0x4``
     - ``NODE_QUANTUM``
     - RW
     - 16384
     - ``[19:0]`` bytes
   * - ``0x8``
     - ``NODE_DEFICIT``
     - RO
     - 0
     - the deficit sign-extended to 32 bits

Queue registers
~~~~~~~~~~~~~~~

Queue ``q`` of port ``p`` has a block at ``0x1000 + 0x40 * (8 * p + q)``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``QUEUE_CFG``
     - RW, locked
     - 0
     - ``[0]`` ``STRICT``, ``[5:4]`` ``NODE``
   * - ``0x04``
     - ``QUEUE_QUANTUM``
     - RW
     - 16384
     - ``[19:0]`` bytes
   * - ``0x08``
     - ``QUEUE_SHAPE``
     - RW
     - 0
     - ``[0]`` ``ENABLE``
   * - ``0x0C``
     - ``QUEUE_RATE``
     - RW
     - 0
     - ``[23:0]`` wire bytes per cycle, 16 fractional bits
   * - ``0x10``
     - ``QUEUE_BURST``
     - RW
     - 0
     - ``[19:0]`` bytes
   * - ``0x14``
     - ``QUEUE_COUNT``
     - RO
     - 0
     - ``[CNT_W-1:0]`` packet count
   * - ``0x18``
     - ``QUEUE_DEFICIT``
     - RO
     - 0
     - the deficit sign-extended to 32 bits
   * - ``0x1C``
     - ``QUEUE_TOKENS``
     - RO
     - 0
     - the integer part of the tokens (``T >> 16``, rounded down),
       sign-extended to 32 bits
   * - ``0x20``
     - ``QUEUE_TOKENS_FRAC``
     - RO
     - 0
     - ``[15:0]`` the fractional bits of the tokens
   * - ``0x24``
     - ``QUEUE_PAUSE``
     - RO
     - ``0xFFFF``
     - ``[15:0]`` the pause timer of priority ``q`` of port ``p``

Locked registers can be written only while their port is disabled. A disabled
port makes no picks, but its presented grant stays until taken, and its counts,
reports, charges, tokens and pause timers keep running.
