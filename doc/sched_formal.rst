bv_sched formal verification
============================

The units of bv_sched are proven alone with SymbiYosys, each at a small size
and with its inputs free except for what the bv_sched interface specification
and the register block guarantee. Every harness is a module
``formal/bv_sched_*_formal.sv`` written with immediate assertions, and every
proof is a ``.sby`` file of ``formal/`` or one task of it. The proofs are listed
in ``FORMAL_PROOFS`` of ``formal/formal.mk`` and run with ``make formal`` under
the rules of the Belvedere-TM formal verification: only a PASS from SymbiYosys
passes, and an error, a time-out or an undecided induction step fails. Each
property also has a concurrent twin in a bound checker, so it runs in every
scheduler test.

Arbiter
-------

``formal/bv_sched_arb_formal.sv`` instantiates bv_sched_arb at
``NUM_PRIOS`` = 4, so both levels of the pick have four members.
``formal/bv_sched_arb.sby`` holds four tasks, and
``SCHED_ARB_PROOFS`` in ``formal/formal.mk`` names them for ``make formal``. One
task runs with
``make -f formal/formal.mk FORMAL_OUT=build/formal formal-bv_sched_arb.<task>``.
As in the engine's proofs, ``formal/bv_clk_gate_open.v`` replaces the clock gate
behind the outstanding list, so every gated flop clocks in every cycle and
loads under its own enable.

Harness
~~~~~~~

Reset is asserted in the first cycle only. Every other input is free in every
cycle, within these assumptions:

.. list-table::
   :header-rows: 1

   * - Input
     - Assumption
     - Source
   * - ``cfg_node_quantum``, ``cfg_queue_quantum``
     - 16,383 to 1,048,575
     - the quantum write check of the register block
   * - ``cfg_node_strict``, ``cfg_queue_strict``, ``cfg_queue_node``
     - a change at an edge only when ``cfg_enable`` was low in the cycle before
       it
     - locked registers are written only while the port is disabled
   * - ``backlog_nonempty``, ``pause_paused``, ``shaper_conform``
     - none
     -
   * - ``grant_ready``, ``rpt_valid``, ``rpt_len``
     - none, so reports with nothing outstanding, of length zero and at any
       distance from their grant are covered
     -

The packet counts are not modelled. A queue may become empty or fill in any
cycle, which covers every order of notices and picks that the backlog unit can
produce. The lock assumption allows a configuration change at the edge that
also sets ``cfg_enable``. The register block cannot do that, so the assumption
is slightly weaker than the design's environment. In one run outside
``make formal`` the ``pick``, ``list`` and ``deficit`` tasks also passed with
the lock assumption removed, so none of their properties depends on it.

Undefined values are driven freely. Variable part selects are mapped to gates
and their out-of-range bits, together with every other ``x``, become
``$anyseq`` before the netlist is optimized with ``opt -keepdc``, so no flop
without reset is given a constant start value. This matters for the list
storage, whose words have no reset.

Model
~~~~~

The harness applies the level rule of the specification (section Pick) to both
levels with its own node pointer and four queue pointers, which reset to 3 and
move at every DWRR pick of their level. It counts the grants outstanding by the
specification's rule (section Reports), and it computes the next deficit of
every member by the update rule of section Deficits in 24-bit arithmetic, so
the sum neither saturates nor wraps before the floor is applied.

The report order is shown with a tracked grant. A free harness input chooses
one pick to follow. The harness records its queue and the number of grants
ahead of it, counts that number down at each report, and checks the charge of
the report that finds it at the head. Because the choice is free, every grant
is followed in some trace.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine and depth
     - Time
   * - ``pick``
     - A pick is made only by an enabled port whose grant register is empty or
       taken, and it names an eligible queue (non-empty, not paused,
       conforming) of the node that the node-level rule picks. An enabled port
       with an eligible queue, a free or taken grant register and fewer than 32
       grants outstanding picks. At both levels the eligible strict member of
       highest index wins. A refill pick names a member whose deficit plus
       quantum is above zero whenever an eligible DWRR member has one. The
       picked queue equals the pick of the model, pointers included.
     - smtbmc yices, k-induction, depth 1
     - 3 s
   * - ``list``
     - The outstanding count stays at or below 32, no pick is made with 32
       outstanding, ``arb_outstanding`` equals the number of grants
       outstanding, and the list holds exactly that many entries (head plus
       store). A report with nothing outstanding sets the empty error only, a
       report of length zero sets the zero error only, and any other report
       charges. The tracked grant is charged by the report that finds it oldest.
     - smtbmc yices, k-induction, depth 1
     - 10 s
   * - ``deficit``
     - Every queue and node deficit is at most 1,048,575. Every deficit equals
       the update rule applied to its value in the cycle before, which holds it
       at -2\ :sup:`21` instead of wrapping and holds a strict member still.
     - smtbmc yices, k-induction, depth 1
     - 13 s
   * - ``cover``
     - Traces from reset reach a refill pick with a negative queue deficit, a
       DWRR pick by positive deficit at both levels, a strict pick at both
       levels, a full list with an eligible queue, the charge of a tracked grant
       with others outstanding, deficits of 1,048,575, and a change of
       ``cfg_queue_node`` allowed by the lock assumption.
     - smtbmc yices, cover, depth 36
     - 13 s

Times are the process times SymbiYosys reports, from one run of the four tasks
with ``-j2`` on a shared machine at a load average near 12. Together they took
39 s of process time and 25 s of wall time. The deepest cover, the full list, is
reached at step 33, and depth 36 leaves room for it.

A deficit of 22 bits cannot be below -2\ :sup:`21`, so the lower bound holds by
its width alone. The ``deficit`` task states the floor through the update rule
instead, which fails if a charge past the floor wraps to a positive value.

Helper assertions
~~~~~~~~~~~~~~~~~

The properties above are not inductive alone, because the pointers and the
list storage can hold values that no trace reaches. The harness asserts the
following helpers in the tasks that need them, and proves them with the
properties.

.. list-table::
   :header-rows: 1

   * - Helper
     - Tasks
   * - The node pointer and the four queue pointers of the model equal
       ``arb_node_ptr_q`` and ``g_node[n].queue_ptr``.
     - ``pick``, ``deficit``
   * - The count of the model equals ``arb_outstanding`` and the head plus
       store count of the list, and is at most 32. The head is valid whenever
       the store holds entries, both store pointers are below 31, the write
       pointer is the read pointer plus the store count modulo 31, and the head
       and every store word between the pointers hold a queue below
       ``NUM_PRIOS``.
     - ``list``, ``deficit``
   * - The tracked grant is fewer places from the head than the count, and the
       head or the store word at its place holds its queue.
     - ``list``

The ``pick`` task reads ``arb_outstanding`` for the rule of at most 32
outstanding, and the ``deficit`` task takes the charged queue from
``arb_charge_valid`` and ``arb_charge_queue``. The ``list`` task proves that
these outputs follow the specification, so each task rests on the others'
results.

Six faults were put into a copy of the RTL and run once, outside
``make formal``: the positive mask replaced by the boost mask in rule 2 of the
pick, the grant-register term dropped from the pick condition, a queue pointer
moved by strict picks, the floor removed from the charge-only sum, every DWRR
deficit enabled in every cycle, and a report popping an empty list. Each fails
its task in the induction step within 6 s.

Simulation twin
~~~~~~~~~~~~~~~

``dv/bv_sched/sva/bv_sched_arb_props.sv`` is bound into every bv_sched_arb and
states each property above as a concurrent assertion, at any ``NUM_PRIOS``. It
keeps its own pointers and a shadow list of 32 entries, so it checks the charge
of every report against the oldest outstanding grant directly and needs no
tracked grant. The pointer and list-storage helpers are left out, because they
only exclude states that a simulation never enters. The floor is checked on the
next-deficit outputs of ``bv_sched_deficit``: a DWRR member whose sum falls
below -2\ :sup:`21` must be updated to exactly -2\ :sup:`21`. The rest of the
update rule is checked by ``bv_sched_arb_checker``.

The twin runs in every top-level scheduler test. The unit testbench of the
arbiter lists its own sources and does not include it. That bench writes
deficits up to 2\ :sup:`21` - 1 into the flops, above the reachable 1,048,575,
and a run of its ``NUM_PRIOS`` = 4 case with the twin added stopped on the
upper bound at the first such write. With the upper bound taken out of a copy
of the twin, both of its cases passed with every other property, under its
quanta below 16,383 and its configuration changes on an enabled port. Neither
run is part of ``make test``.

Limits
~~~~~~

- The proofs cover ``NUM_PRIOS`` = 4 only. At 8 queues the queue level has eight
  members, and only the simulation twin checks it.
- A pick is checked within one cycle. Fairness over many cycles (the byte
  shares of DWRR) is not a property here.
- The register block is not part of the proof. The lock and quantum
  assumptions stand for its write checks.
