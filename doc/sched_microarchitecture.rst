bv_sched microarchitecture
==========================

bv_sched is built from five units under one top level. Every unit works on the
same edge, so a transfer accepted at an edge and the pick made in the cycle
before it meet only at that edge, as the interface specification states in its
Timing section. Queue state lives in flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Owns
   * - ``bv_sched_top``
     - top
     - reset synchronizer, input ready flag, port packing, instances
   * - ``bv_sched_csr``
     - ``u_csr``
     - APB4 slave, configuration registers, error status, ``irq``, status reads
   * - ``bv_sched_backlog``
     - ``u_backlog``
     - packet count of every queue, enqueue range and overflow errors
   * - ``bv_sched_shaper``
     - ``u_shaper``
     - token bucket of every queue
   * - ``bv_sched_pause``
     - ``u_pause``
     - pause-quantum accumulator of every port, pause timer of every priority
   * - ``bv_sched_arb``
     - ``g_port[p].u_arb``
     - the pick of one port, queue and node deficits, pointers, grant register,
       outstanding list and report intake

Signals between units
---------------------

Queue ``q`` of port ``p`` is index ``p * NUM_PRIOS + q`` of every per-queue
vector, and node ``n`` of port ``p`` is index ``p * 4 + n`` of every per-node
vector. A field ``i`` of width ``W`` sits at bits ``[i*W +: W]``. Inputs named
for a transfer are qualified with ``top_ready`` in the top level. Error
signals are high in the cycle that ends at the edge of the offending transfer,
so the status bit is set at that edge.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From
     - To
     - Meaning
   * - ``enq_valid``, ``enq_port``, ``enq_queue``
     - 2, 2 x 3, 2 x 3
     - top
     - backlog
     - notices at this edge, lane 0 in the low bits
   * - ``arb_pick_valid``, ``arb_pick_queue``
     - 1, 3 per port
     - arb
     - backlog
     - the pick of the current cycle
   * - ``backlog_nonempty``
     - per queue
     - backlog
     - arb
     - packet count above zero
   * - ``backlog_count``
     - ``CNT_W`` per queue
     - backlog
     - csr
     - packet count
   * - ``backlog_err_range``, ``backlog_err_overflow``
     - 1, 1
     - backlog
     - csr
     - enqueue errors
   * - ``arb_charge_valid``, ``arb_charge_queue``, ``arb_charge_len``
     - 1, 3, 14 per port
     - arb
     - shaper
     - a report of non-zero length at this edge, with the queue at the head
       of the outstanding list
   * - ``shaper_conform``
     - per queue
     - shaper
     - arb
     - shaping off, or tokens zero or more
   * - ``shaper_tokens``
     - 38 per queue
     - shaper
     - csr
     - tokens
   * - ``rxpfc_valid``, ``rxpfc_class_en``, ``rxpfc_time``
     - 1, 8, 8 x 16 per port
     - top
     - pause
     - a received frame at this edge
   * - ``csr_pause_clear``
     - per queue
     - csr
     - pause
     - a ``PAUSE_CLEAR`` write completing at this edge
   * - ``pause_paused``
     - per queue
     - pause
     - arb
     - timer above zero
   * - ``pause_timer``
     - 16 per queue
     - pause
     - csr
     - timer
   * - ``arb_queue_deficit``, ``arb_node_deficit``
     - 22 per queue, 22 per node
     - arb
     - csr
     - deficits
   * - ``arb_outstanding``
     - 6 per port
     - arb
     - csr
     - grants picked and not reported
   * - ``arb_err_rpt_empty``, ``arb_err_rpt_zero``
     - 1 per port
     - arb
     - csr
     - report errors
   * - ``cfg_port_enable``, ``cfg_pause_incr``, ``cfg_overhead``
     - 1, 16, 8 per port
     - csr
     - arb, pause, shaper
     - port registers
   * - ``cfg_node_strict``, ``cfg_node_quantum``
     - 1, 20 per node
     - csr
     - arb
     - node registers
   * - ``cfg_queue_strict``, ``cfg_queue_node``, ``cfg_queue_quantum``
     - 1, 2, 20 per queue
     - csr
     - arb
     - queue scheduling registers
   * - ``cfg_shape_en``, ``cfg_rate``, ``cfg_burst``
     - 1, 24, 20 per queue
     - csr
     - shaper
     - queue shaping registers

Each arbiter takes the ``NUM_PRIOS`` slice of its port from every per-queue
vector and the four-entry slice of its port from every per-node vector. Its
ports carry the same names without the port index: ``cfg_enable``,
``cfg_node_strict``, ``cfg_node_quantum``, ``cfg_queue_strict``,
``cfg_queue_node``, ``cfg_queue_quantum``, ``backlog_nonempty``,
``pause_paused``, ``shaper_conform``, ``grant_ready``, ``rpt_valid``,
``rpt_len`` in, and ``arb_grant_valid``, ``arb_grant_queue``,
``arb_pick_valid``, ``arb_pick_queue``, ``arb_charge_valid``,
``arb_charge_queue``, ``arb_charge_len``, ``arb_queue_deficit``,
``arb_node_deficit``, ``arb_outstanding``, ``arb_err_rpt_empty`` and
``arb_err_rpt_zero`` out.
