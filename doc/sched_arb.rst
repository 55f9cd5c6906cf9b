Arbiter
=======

``bv_sched_arb`` makes the two-level pick of one port, keeps the queue and node
deficits and round-robin pointers, holds the port's grant register and keeps the
outstanding list that matches reports to grants. ``bv_sched_top`` places one
instance per port (``g_port[p].u_arb``). Every decision is made in the cycle
before the edge that commits it, with no pipeline stage between the eligibility
bits and the grant register.

Pick datapath
-------------

Queue ``q`` is eligible when ``backlog_nonempty[q]`` is high,
``pause_paused[q]`` is low and ``shaper_conform[q]`` is high. All three come
straight from flops of the other units. A node's member mask is decoded from
``cfg_queue_node``, and a node is eligible when its mask and the eligible
vector overlap.

Each level is built from ``bv_sched_pick``, which applies the level rule of the
specification to one set of members. It finds the highest eligible strict
member by reversing the vector and isolating its lowest set bit. In parallel,
three ``bv_sched_rr`` rotate-priority encoders pick the first eligible DWRR
member after the pointer among those with a deficit above zero, those with
deficit plus quantum above zero, and all of them. A rotate-priority encoder
masks the members above the pointer and takes the lowest set bit of that mask,
or of the whole request when the mask is empty, so any member count works. The
result is a one-hot grant, a ``dwrr`` flag (no eligible strict member) and a
``refill`` flag (no eligible strict member and no eligible DWRR member with a
positive deficit).

Four queue-level instances, one per node, run side by side with the 4-way
node-level instance. The one-hot node grant selects one of the four queue
grants, and ``bv_sched_encode`` turns the result into ``arb_pick_queue``. The
port picks (``arb_pick_valid``) when ``cfg_enable`` is set, the grant register
is empty or taken in the same cycle, fewer than 32 grants are outstanding and a
node is eligible.

Deficit update
--------------

``bv_sched_deficit`` computes the next deficit of one member. Both outcomes of
the refill are formed from flops in parallel, ``D - L`` and ``D + Q - L`` in
``DEFICIT_W + 1`` bits, where ``L`` is the report length when the report charges
this member and zero otherwise. A ``D - L`` below -2\ :sup:`21` is held at
-2\ :sup:`21`, and a result above zero is then set to zero when the member is
empty. The refill flag, which arrives last from the pick, selects between the
two results. Applying the floor ahead of the select keeps it off the late path
and gives the same value as applying it afterwards.

Only ``D - L`` has a limit. A refill only reaches members whose deficit is zero
or less, so ``D + Q - L`` is at most the largest quantum, 1,048,575, and a
deficit never exceeds it. Every quantum is at least the largest length, 16,383,
so ``D + Q - L`` is also at least ``D`` and never passes the floor. Its low
``DEFICIT_W`` bits are taken as they are. The bound and the floor are proven on
the arbiter alone (see the bv_sched formal verification, section Arbiter).

A node refill reaches every eligible node. A queue refill reaches the eligible
queues of the picked node only. A report charges the queue at the head of the
outstanding list and the node that ``cfg_queue_node`` names for it in the same
cycle. A strict member's flop takes no enable.

The same leaf drives the ``positive`` (deficit above zero) and ``boost``
(deficit plus quantum above zero) masks of the pick.

Outstanding list
----------------

The queue of every committed pick is written into a ``bv_fifo`` of 32 entries
with fall-through, so a grant picked at edge ``t`` is at the head from cycle
``t`` if the list was empty. The FIFO's ``gate_force`` is tied low. A report
pops the head when the list is not empty. A separate 6-bit count
(``arb_outstanding``) moves by the pick less the pop at each edge and gates the
pick at 32, because the FIFO has no full flag.

.. list-table:: Report outcome in the cycle of ``rpt_valid``
   :header-rows: 1

   * - List
     - ``rpt_len``
     - Outputs
   * - empty
     - any
     - ``arb_err_rpt_empty``, nothing popped or charged
   * - not empty
     - 0
     - ``arb_err_rpt_zero``, head popped, nothing charged
   * - not empty
     - above 0
     - ``arb_charge_valid`` with the head's queue and the length, head popped,
       deficits charged

Timing
------

The critical path starts at a node deficit flop, goes through the
``DEFICIT_W + 1``-bit addition of deficit and quantum for the ``boost`` mask and
the 4-way node pick, and ends at the select of a queue deficit's refill result,
because the node grant gates the queue-level refill of every queue. The
parallel queue-level path (queue deficit add, 8-way pick, 4-to-1 select by the
node grant, index encode) ends at the grant register, the FIFO head and the
queue pointers. Each holds one add of 23 bits and a few levels of priority
logic. Mapped by ABC to the ASAP7 slow-corner RVT cells without wire load, the
first path takes about 2.1 ns of logic and ``arb_pick_queue`` settles after
about 1.7 ns, inside the 3.0 ns cycle. ``arb_pick_valid`` and
``arb_pick_queue`` also leave the unit for the count update in
``bv_sched_backlog``, which adds the count adder to that path.

Idle behaviour
--------------

Every flop of the unit is written under an enable term, and no clock gate is
instantiated outside the FIFO. A deficit is enabled only by a charge, a refill
or the clear of a positive deficit of an empty member, which happens once. A
pointer is enabled only by a DWRR pick of its level. The grant queue is enabled
only by a pick, its valid bit by a pick or a take, and the count by a pick or a
pop but not both. A port with no traffic therefore sees no enable at all.

Internal state
--------------

.. list-table::
   :header-rows: 1

   * - Flop
     - Width
     - Reset
     - Written when
   * - ``g_queue[i].deficit``
     - ``DEFICIT_W``
     - 0
     - queue ``i`` is DWRR and charged, refilled or cleared
   * - ``g_node[n].deficit``
     - ``DEFICIT_W``
     - 0
     - node ``n`` is DWRR and charged, refilled or cleared
   * - ``g_node[n].queue_ptr``
     - ``$clog2(NUM_PRIOS)``
     - ``NUM_PRIOS - 1``
     - a DWRR queue pick in node ``n``
   * - ``arb_node_ptr_q``
     - 2
     - 3
     - a DWRR node pick
   * - ``arb_grant_valid_q``
     - 1
     - 0
     - a pick or a take
   * - ``arb_grant_queue_q``
     - ``QUEUE_W``
     - 0
     - a pick
   * - ``arb_outstanding_q``
     - ``OUT_CNT_W``
     - 0
     - a pick or a pop, not both
   * - ``u_list``
     - 32 x ``QUEUE_W``
     - empty
     - a pick writes, a report pops

Deficits are two's complement and can be written directly in simulation, which
the saturation test uses. The checker reads the next deficit values
(``arb_queue_deficit_next`` and ``arb_node_deficit_next``) in the same cycle, so
such a write needs no matching change in the checker.
