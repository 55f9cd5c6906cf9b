Top level and register block
============================

bv_top holds the chip-facing ports, the reset synchronizer and the wiring
between the units. The four request lanes, each with its S0 input register,
its lane credits and its output FIFO, form the unit bv_lanes. bv_csr is the
APB4 slave. It holds the shadow and active configuration sets, the interrupt
and global error registers, and the read paths to the live counters and the
statistics bank.

Top level
---------

Reset
~~~~~

``rst_core_n`` is synchronized by bv_rst_sync. Assertion is asynchronous. A
rise of ``rst_core_n`` clear of the recovery and removal window of an edge
reaches the core at the second edge after it. A rise inside the window of edge
``t`` may be taken at edge ``t`` or ``t + 1``, so the core is released at edge
``t + 1`` or ``t + 2``. The internal reset ``rst_n`` feeds every unit.

After release, bv_stat sweeps its bank and then raises ``stat_init_done``. Until
then every request ready, every verdict and response valid, every
``pfc_valid`` bit and ``pready`` stay low, and ``pfc_ready`` is hidden from
bv_pfc so that no take can happen. The request readies rise at the first edge
after ``stat_init_done`` is seen high.

Request lanes
~~~~~~~~~~~~~

bv_top packs the request ports of each kind lane 0 first and hands them to
bv_lanes, which returns the readies and the packed verdict and response words
that bv_top unpacks onto the output ports. bv_lanes holds one ``bv_lane`` per
lane, in the generate blocks ``g_enq[0..1]`` and ``g_rel[0..1]``, each
instance named ``u_lane``. A bv_lane holds the S0 register with its clock gate
(``u_s0_gate``), one ``bv_credit`` (``u_credit``) and one ``bv_fifo``
(``u_fifo``). It carries the request and the output as packed words, so both
lane kinds use the same module with the parameters below.

.. list-table::
   :header-rows: 1

   * - Lanes
     - ``REQ_W``
     - ``OUT_W``
     - ``DEPTH``
     - Request word, MSB first
     - Output word, MSB first
   * - enqueue
     - 34
     - 20
     - 6
     - ``in_port``, ``prio``, ``out_port``, ``queue``, ``len``, ``tag``
     - ``tag``, ``admit``, ``reason``
   * - release
     - 35
     - 19
     - 8
     - ``in_port``, ``prio``, ``out_port``, ``queue``, ``len``, ``ect``,
       ``tag``
     - ``tag``, ``mark``, ``error``

The clock enables of a lane come from bv_pwr (``pwr_enq_s0_en``,
``pwr_rel_s0_en``, ``pwr_enq_credit_en`` and ``pwr_rel_credit_en`` by lane, and
``pwr_force`` for every FIFO), and ``stat_init_done`` reaches every credit
counter. bv_lanes is laid out as a unit of its own.

Input stage
~~~~~~~~~~~

Each of the four request lanes has an S0 register (``lanes_enq_*_s0`` and
``lanes_rel_*_s0``). It is loaded at the edge that accepts a request and its
valid bit clears at the next edge without one. There is no skid buffer, so an
accepted request is always in S0 in the cycle after its accepting edge, and the
batch that reaches bv_commit is exactly the set of requests accepted at one
edge. The payload sits behind a clock gate that opens on the accept, and the
valid bit stays on ``clk_core``.

Lane credits
~~~~~~~~~~~~

Every lane has a credit counter that counts operations accepted on the lane and
not yet taken from its output FIFO. It rises on an accept and falls on an
output transfer. The request ready is a register, loaded with
``stat_init_done`` and the condition that the counter, as updated at that
edge, is below the FIFO depth. An accepted operation therefore always finds a
free FIFO entry when it arrives, and nothing after S0 ever stalls.

One ``bv_credit`` per lane holds the counter and the ready, with the lane's FIFO
depth as ``DEPTH``. A high ready cannot change while the counter stands still,
so the ready is loaded only at an edge with an accept or a transfer, or while
it is low. Both registers sit behind the module's own clock gate, which bv_pwr
opens under the same condition.

.. list-table::
   :header-rows: 1

   * - Lane output
     - Written at edge
     - FIFO depth
     - Steady count at full rate
   * - verdict
     - ``n + 4`` from ``adm_vrd_*_s3``
     - 6
     - 5
   * - response
     - ``n + 6`` from ``ecn_rsp_*_s5``
     - 8
     - 7

The depth is the write latency plus two, which is the least depth for which the
count after an edge with both an accept and a transfer stays below the depth.
With the output always ready the ready never falls. It falls only when the
output has held valid without ready for long enough to fill the FIFO, and it
rises again at the edge after the first transfer that leaves room.

Output FIFOs
~~~~~~~~~~~~

bv_fifo keeps its head entry in an output register and the rest in a small
flop array. A word written while the FIFO is empty, or while the head is being
taken and the array is empty, goes straight into the head register, so it is
valid in the cycle after its write edge. The payload outputs come from the head
register and hold while valid is high and ready is low.

Each array entry has its own clock gate, open in a cycle with a write while the
write pointer is at the entry. The head, the pointers and the count share one
gate, open with a write, a read or an entry waiting behind an empty head.
``gate_force`` opens every gate of the FIFO.

PFC streams
~~~~~~~~~~~

bv_pfc drives ``pfc_valid``, ``pfc_class_en`` and ``pfc_quanta`` directly. The
top level only masks valid and ready with ``stat_init_done``.

Register block
--------------

APB access
~~~~~~~~~~

bv_csr captures an access in the first cycle in which ``psel`` is high, it is
idle, and ``stat_init_done`` is high. The address is decoded in that cycle and
the decode is registered together with ``pwrite``, ``pwdata`` and ``pstrb``.
With a normal master this is the setup phase, so the access completes in the
first cycle of the access phase. An access that was pending during reset is
captured once ``stat_init_done`` is high and completes in the next cycle.

.. list-table::
   :header-rows: 1

   * - Access
     - ``pready`` high in
   * - any register except statistics
     - the first cycle after capture
   * - statistics read
     - the cycle in which ``stat_csr_ack`` is high

``pslverr`` and ``prdata`` are valid only with ``pready``. ``prdata`` is zero
for writes and for errors. ``pprot`` is not used.

Decode and errors
~~~~~~~~~~~~~~~~~

An access answers ``pslverr`` and changes nothing when ``paddr[1:0]`` is not
zero, when the address is not in the register map, when it names a port at or
above ``NUM_PORTS`` or a priority at or above ``NUM_PRIOS``, or when it writes
a register that is read-only, read-to-clear or a live counter. ``COMMIT`` reads
as zero without an error.

The decode computes the dense group and queue index
``port * NUM_PRIOS + priority`` and the statistics entry from the register
address, so the register stride of 8 per port never reaches the other units.

Configuration sets
~~~~~~~~~~~~~~~~~~

Every shadowed register exists twice, as a shadow register written by APB and
an active register that drives the ``cfg_*`` outputs. Only the fields the
build uses are stored. ``GSEL`` and ``QSEL`` keep a field per existing
priority, stored at the dense index. Strobes apply per byte, so a field that
spans two bytes can be written in two halves.

A write to ``COMMIT`` with bit 0 set copies every shadow register to its active
register at the completing edge, and ``csr_commit`` is high in the following
cycle. ``EWMA_WEIGHT`` is limited to 10 on this copy, so the shadow reads back
what was written while ``cfg_ewma_weight`` never exceeds 10. ``CTRL`` and
``IRQ_ENABLE`` are not shadowed and take effect at the completing edge.

Read data
~~~~~~~~~

The registered decode selects the read data combinationally in the cycle in
which ``pready`` is high. A live counter read therefore returns the counter as
it stands in that last cycle of the access, and includes every operation
accepted at least five edges before the completing edge.

Interrupts and error counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``IRQ_STATUS`` bits are set at edge ``n + 4`` by an error of batch ``n``, from
``adm_hovf_valid_s3``, ``adm_relerr_valid_s3`` and ``adm_malformed_s3``.
A W1C write clears the bits written as one, except a bit whose event arrives in
the same cycle. ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` and follows
both registers without delay.

The same events are registered once more and then added to the three global
error counters at edge ``n + 5``. A counter saturates at ``0xFFFFFFFF``. A read
returns the counter of its last cycle and reloads it at the completing edge with
the events of that cycle, so no event is lost or counted twice.

Statistics reads
~~~~~~~~~~~~~~~~

A statistics read raises ``csr_stat_req`` with ``csr_stat_index`` from the
capture edge until the edge at which ``stat_csr_ack`` is high. The access
completes at that edge with ``stat_csr_data`` as read data. The bound on access
time (8 cycles) holds when bv_stat answers within 6 cycles of the request.

Clock gates
~~~~~~~~~~~

Every register that APB writes, and each interrupt and error counter register,
is a ``bv_csr_reg``, which holds one register of ``WIDTH`` bits behind its own
``bv_clk_gate`` and takes a gate enable and a separate load condition. The
enable is the registered decode of the access in its access cycle, and the load
condition adds the handshake, so a master that holds the access phase only adds
enabled cycles. The active set sits behind one gate opened by a ``COMMIT``
write, and the captured access with the statistics request behind one gate
opened by a capture or an acknowledge. Every gate also opens with
``pwr_force`` from bv_pwr, which is high while ``CTRL.CG_FORCE`` is set and
from reset to the first edge after release. The access state and the commit
pulse stay on ``clk``. The enable terms and the flop counts are listed in the
Clock gating document.

Common pieces
-------------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
     - Notes
   * - ``bv_rst_sync``
     -
     - ``clk``, ``rst_async_n``, ``rst_sync_n``
     - two flops, asynchronous assertion
   * - ``bv_fifo``
     - ``WIDTH``, ``DEPTH`` (2 or more), ``FALL_THROUGH``
     - ``clk``, ``rst_n``, ``gate_force``, ``wr_en``, ``wr_data``, ``rd_en``,
       ``rd_data``, ``empty``
     - head register and flop array, ``rd_data`` is the head, no full flag
       because every user keeps credits, a clock gate per entry
   * - ``bv_credit``
     - ``DEPTH``
     - ``clk``, ``rst_n``, ``gate_en``, ``init_done``, ``accept``, ``taken``,
       ``ready``
     - credit count and registered ready of one lane, ready while the count
       after the edge is below ``DEPTH`` and ``init_done`` is high
   * - ``bv_ram_1r1w``
     - ``WIDTH``, ``DEPTH``
     - ``clk``, ``gate_force``, ``wr_en``, ``wr_addr``, ``wr_data``,
       ``rd_en``, ``rd_addr``, ``rd_data``
     - ``rd_data`` registered one cycle after ``rd_en``, old data on a read
       and write of one address, one gate per word up to 4,096 bits and a
       plain array for a RAM macro above, read register gated by ``rd_en``
   * - ``bv_clk_gate``
     -
     - ``clk``, ``en``, ``test_en``, ``gclk``
     - latch gate in simulation, ``ICGx1_ASAP7_75t_R`` under ``BV_ASAP7``

With ``FALL_THROUGH`` cleared, bv_fifo always passes a word through the array,
which adds one cycle before it reaches the head.

Assertions
----------

Two checkers are bound into the design.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Checks
   * - ``bv_top_checker``
     - bv_top
     - verdict and response payloads hold while valid and not ready, PFC valid
       holds until taken, no ready, valid or ``pready`` before
       ``stat_init_done``, ``pslverr`` only with ``pready``, every APB access
       done within 8 cycles, verdict and response FIFO writes exactly 4 and 6
       edges after their accepts with the accepted tag, one output per
       accepted request in request order, request ready held while its output
       is not backpressured
   * - ``bv_fifo_checker``
     - bv_fifo
     - no write when full without a read, no read when empty, head held until
       read, storage count within the depth

The checkers keep their history in registers rather than using ``$past`` and
``$stable``, because Verilator samples nets declared inside a generate loop
wrongly under those functions.
