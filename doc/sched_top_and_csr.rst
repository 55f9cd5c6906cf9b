Top level and registers
=======================

bv_sched_top holds the ports of the scheduler, the reset synchronizer, the
input qualification and the wiring between the units. It contains one
bv_sched_csr (``u_csr``), one bv_sched_backlog (``u_backlog``), one
bv_sched_shaper (``u_shaper``), one bv_sched_pause (``u_pause``) and one
bv_sched_arb per port (``g_port[p].u_arb``). bv_sched_csr is the APB4 slave.
It holds every configuration register, the error status and enable registers,
and the read path to the live state of the other units. The behaviour at the
ports and registers is given in the bv_sched interface specification.

Top level
---------

Reset and ready
~~~~~~~~~~~~~~~

``rst_core_n`` is synchronized by bv_rst_sync (``u_rst_sync``). Assertion is
asynchronous. A rise of ``rst_core_n`` clear of the recovery and removal window
of an edge reaches the internal reset ``rst_n`` at the second edge after it. A
rise inside the window of edge ``t`` may be taken at edge ``t`` or ``t + 1``, so
``rst_n`` rises at edge ``t + 1`` or ``t + 2``. ``rst_n`` feeds every unit.

A single flop, ``top_ready``, is cleared by ``rst_n`` and set at the first edge
at which ``rst_n`` is high. It drives ``enq0_ready``, ``enq1_ready``, every bit
of ``rpt_ready`` and every bit of ``rxpfc_ready``, so these rise one edge after
``rst_n`` and stay high until the next reset. Every input valid is ANDed with
``top_ready`` before it reaches a unit, so the units see a transfer exactly
when the port shows one. ``grant_ready`` goes to the arbiters unqualified,
because ``grant_valid`` is already low in reset.

The two enqueue lanes are packed lane 0 first for bv_sched_backlog. The arbiter
of port ``p`` takes the ``p``-th slice of every per-port, per-node and per-queue
vector, and its grant, pick, charge, deficit, outstanding and error outputs are
packed back in port order. ``pprot`` is not connected.

Register block
--------------

Access pipeline
~~~~~~~~~~~~~~~

Every access takes one wait state. The address, write data and strobes are
used in the first cycle of the access phase (``psel`` and ``penable`` high,
``pready`` low), in which the block:

- decodes ``paddr`` into a one-hot register select and one-hot port, node and
  queue selects,
- reads the addressed register through the read mux,
- merges ``pwdata`` with the read value by byte lane,
- runs the write checks on the merged value.

The edge that ends this cycle raises ``pready`` and loads ``prdata`` and
``pslverr``, so a read returns the value held in the first access cycle. The
same edge loads the write command: the register select (cleared when the access
is a read or fails a check), the port, node and queue selects, and the low 24
bits of the merged value. In the second cycle ``pready`` is high and every
register named by the command has its load enable. It loads at the completing
edge, which also clears ``pready`` and ``pslverr``. ``prdata`` holds its value
until the next access and reads zero after a write or an error.

Every register loads under an enable term, so a register that is not written
sees no enable. Each port ANDs the register selects of the command with its
port select once, and a node or queue register takes its enable from that
result and its own node or queue select. No clock gate is used in the block.

Read mux
~~~~~~~~

The address map reserves eight ports of eight queues in every build. The queue
select of port ``p`` and queue ``q`` is the AND of the one-hot port and queue
selects, placed at index ``p * NUM_PRIOS + q``, so a build with fewer queues
has no select for the missing slots. Each field is first picked from its
per-port, per-node or per-queue vector by an AND-OR tree over these selects,
then formatted once and ORed into the read word under its register select. The
depth grows with the logarithm of the queue count, which keeps 64 queues of 10
registers inside one cycle at 333 MHz.

Read values are formatted as follows:

.. list-table::
   :header-rows: 1

   * - Register
     - Read value
   * - ``QUEUE_COUNT``
     - ``backlog_count`` zero-extended
   * - ``QUEUE_DEFICIT``, ``NODE_DEFICIT``
     - the 22-bit deficit sign-extended
   * - ``QUEUE_TOKENS``
     - tokens ``[37:16]`` sign-extended, the arithmetic shift right by 16
   * - ``QUEUE_TOKENS_FRAC``
     - tokens ``[15:0]``
   * - ``QUEUE_PAUSE``
     - ``pause_timer`` of the queue
   * - ``OUTSTANDING``
     - ``arb_outstanding`` of the port
   * - ``ID``
     - ``ID_VALUE``
   * - ``BUILD``
     - a constant made from the build parameters
   * - ``PAUSE_CLEAR``
     - zero

Write checks
~~~~~~~~~~~~

The merged value takes ``pwdata`` in the byte lanes whose strobe is set and the
read value in the others. ``ERR_STATUS`` merges with zero instead, because
writing its own value back would clear every set bit in the lanes the strobes
leave out. An access fails, and changes nothing, when any of these holds:

- ``paddr[1:0]`` is not zero,
- no register select is set, which covers unlisted offsets and addresses
  outside the four windows,
- the port or the queue is outside the build,
- a write selects a read-only register,
- a write selects ``NODE_CFG`` or ``QUEUE_CFG`` while ``CTRL.ENABLE`` of the
  addressed port is set,
- a write selects a ``QUANTUM`` register and the merged value has a bit set
  above bit 19 or is below 16,383.

``csr_pause_clear`` is decoded from the write command, so it is high only in
the second access cycle of an accepted ``PAUSE_CLEAR`` write, for the written
bits below ``NUM_PRIOS`` of the addressed port.

Error status
~~~~~~~~~~~~

Each ``ERR_STATUS`` bit is set at the edge that ends the cycle of its error
pulse. ``RPT_EMPTY`` and ``RPT_ZERO`` take the OR over the ports. A write of one
clears a bit at the completing edge, and a pulse at the same edge keeps it set.
``irq`` is the OR of ``ERR_STATUS & ERR_ENABLE``, taken from the flops without
a further register.

Signals
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Register field
   * - ``cfg_port_enable``
     - out
     - ``NUM_PORTS``
     - ``CTRL.ENABLE``
   * - ``cfg_pause_incr``
     - out
     - ``16 * NUM_PORTS``
     - ``PAUSE_INCR``
   * - ``cfg_overhead``
     - out
     - ``8 * NUM_PORTS``
     - ``OVERHEAD``
   * - ``cfg_node_strict``
     - out
     - ``4 * NUM_PORTS``
     - ``NODE_CFG.STRICT``, node ``n`` of port ``p`` at ``4 * p + n``
   * - ``cfg_node_quantum``
     - out
     - ``80 * NUM_PORTS``
     - ``NODE_QUANTUM``
   * - ``cfg_queue_strict``
     - out
     - ``NUM_QUEUES``
     - ``QUEUE_CFG.STRICT``, queue ``q`` of port ``p`` at ``p * NUM_PRIOS + q``
   * - ``cfg_queue_node``
     - out
     - ``2 * NUM_QUEUES``
     - ``QUEUE_CFG.NODE``
   * - ``cfg_queue_quantum``
     - out
     - ``20 * NUM_QUEUES``
     - ``QUEUE_QUANTUM``
   * - ``cfg_shape_en``
     - out
     - ``NUM_QUEUES``
     - ``QUEUE_SHAPE.ENABLE``
   * - ``cfg_rate``
     - out
     - ``24 * NUM_QUEUES``
     - ``QUEUE_RATE``
   * - ``cfg_burst``
     - out
     - ``20 * NUM_QUEUES``
     - ``QUEUE_BURST``
   * - ``csr_pause_clear``
     - out
     - ``NUM_QUEUES``
     - ``PAUSE_CLEAR``, one cycle per accepted write
   * - ``backlog_count``
     - in
     - ``CNT_W * NUM_QUEUES``
     - ``QUEUE_COUNT``
   * - ``arb_queue_deficit``
     - in
     - ``22 * NUM_QUEUES``
     - ``QUEUE_DEFICIT``
   * - ``arb_node_deficit``
     - in
     - ``88 * NUM_PORTS``
     - ``NODE_DEFICIT``
   * - ``shaper_tokens``
     - in
     - ``38 * NUM_QUEUES``
     - ``QUEUE_TOKENS``, ``QUEUE_TOKENS_FRAC``
   * - ``pause_timer``
     - in
     - ``16 * NUM_QUEUES``
     - ``QUEUE_PAUSE``
   * - ``arb_outstanding``
     - in
     - ``6 * NUM_PORTS``
     - ``OUTSTANDING``
   * - ``backlog_err_range``
     - in
     - 1
     - ``ERR_STATUS.ENQ_RANGE``
   * - ``backlog_err_overflow``
     - in
     - 1
     - ``ERR_STATUS.ENQ_OVERFLOW``
   * - ``arb_err_rpt_empty``
     - in
     - ``NUM_PORTS``
     - ``ERR_STATUS.RPT_EMPTY``
   * - ``arb_err_rpt_zero``
     - in
     - ``NUM_PORTS``
     - ``ERR_STATUS.RPT_ZERO``

Assertions
~~~~~~~~~~

Two bound checkers watch the block and the top level once reset has been
applied. At the top level, readies, ``pready`` and ``grant_valid`` are low in
reset, every input ready rises at the third edge after ``rst_core_n`` rises
(the testbench releases it at a falling edge of ``clk_core``), and a grant that
is valid and not taken holds its queue. At the register block, ``pready``
is high only in the second access cycle and for one cycle, ``pslverr`` comes
only with ``pready``, and a rejected write changes no configuration register,
clears no error bit and raises no ``csr_pause_clear`` bit.
