Reference model
---------------

The reference model is a transaction-level Python model of the whole engine in
``dv/model/bv_model.py``. It is written from the interface specification
alone, and every expected value in the top-level tests comes from it. Register
addresses, field positions, codes, seeds and widths are parsed from
``rtl/include/bv_defs.vh`` and ``rtl/include/bv_widths.vh`` by
``dv/model/bv_regs.py``, so no number of the register map is typed twice.

The model predicts every verdict and release response, every live counter
(group and queue counts, EWMA averages, port totals and pool uses), the XOFF
state, the payload of every PFC stream in every cycle, the statistics, the
three error counters, ``IRQ_STATUS``, ``irq`` and the read data and
``pslverr`` of every APB access. It runs any build of the supported range and
the formal build.

Interface
~~~~~~~~~

Time is counted in edges of ``clk_core``. For every edge, in increasing order
and with no edge skipped, the testbench first passes the APB access that
completes at that edge and then the batch accepted at that edge together with
the sampled ``pfc_ready`` bits. An empty edge is passed as an empty batch.

.. list-table::
   :header-rows: 1

   * - Call
     - Result
   * - ``BvModel(num_ports, num_prios, num_cells)``, ``reset()``
     - a model in the reset state of the specification
   * - ``apb_write(edge, addr, data, strb)``
     - ``pslverr``
   * - ``apb_read(edge, addr)``
     - ``(data, pslverr)``. A read-to-clear register returns the events the
       model has counted and clears them.
   * - ``rc_accept(edge, addr, value)``
     - takes the value the bus returned for a read-to-clear register instead,
       returns false when no counting point can give it, and clears exactly
       that many events
   * - ``step(edge, enq, rel, pfc_ready)``
     - two verdicts and two responses (``Verdict(tag, admit, reason)``,
       ``Response(tag, mark, error)``, or ``None`` for an empty lane)
   * - ``pfc_presented(port)``
     - ``(valid, class_en, quanta)`` presented in the cycle after the edge
   * - ``counter(name, index)``
     - a live counter as readable in the cycle after the edge
   * - ``stat(name, index)``, ``errors(name)``
     - event totals since reset, never cleared by reads
   * - ``irq_status()``, ``irq()``
     - the status bits and the interrupt level

Requests are ``EnqOp`` and ``RelOp`` dataclasses. Fields are cut to their port
widths before use, so a length of 64 is seen as 0 and answered ``MALFORMED``.

Ordering and lags
~~~~~~~~~~~~~~~~~

The model keeps two copies of every count. The exact copy is the state left by
the last batch and is the only one that decisions read. The releases of a
batch are checked against the exact copy first, with release lane 1 reduced by
what lane 0 returns. The enqueues are then charged one lane after the other,
and the returns are applied last, so enqueues and releases of one batch never
see each other. The marking depth is taken before any charge of the batch, and
each EWMA is updated once after all four operations.

The dynamic thresholds of batch ``n`` use the ingress shared use left by batch
``n - 2``, which the model keeps as one value shifted at every edge. The pool
checks read the exact copy. A commit replaces the decoded active set inside
``apb_write``, so the batch of the same edge already uses it.

Every batch leaves a list of counter changes, which is held for four edges and
then applied to the visible copy. Counters, ``QCNT_EWMA``, XOFF evaluation and
APB reads of live counters use the visible copy, which in cycle ``t`` holds
every batch up to ``t - 4``. XOFF is evaluated at the end of each edge from the
visible copy and the active set of that cycle, and becomes ``X`` at the next
edge. Pending bits and refresh timers follow the per-edge equations of the
specification, with the refresh interval of the previous cycle.

Per-edge work grows with the operations of the batch and with the groups whose
inputs change. A group is evaluated again only when its own counts, the
ingress shared use, the configuration or its ``X`` changed, and only pending
groups and running timers are stepped. ``G_XOFF_CYCLES`` is kept as a start
edge and a running sum. A run of 200,000 edges with two enqueues and two
releases at every edge took 13 to 31 seconds on one core of a shared machine,
the longer time with every group lossless and PFC enabled on every port.

Statistics and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

The specification does not fix the cycle in which an event reaches a
statistic, an error counter or ``IRQ_STATUS``. The model counts the events of
batch ``n`` in cycle ``n + 4``, together with the live counters, and counts a
cycle with ``X`` set in that cycle. A read completing at edge ``e`` returns
what was counted up to cycle ``e - 1``, and an event counted in cycle ``e``
goes to the next read. A status bit cleared at the edge where an event of the
same bit is counted stays set. Because the engine may count at another cycle,
read-to-clear values and status bits are exact only after the engine has
been idle for some cycles. In traffic, ``rc_accept`` checks that a value read
from the engine does not exceed the events not yet read and keeps the model in
step with the engine.

Not modelled
~~~~~~~~~~~~

The model has no notion of valid, ready or latency. The testbench queues the
model's verdicts and responses per lane and checks order and the minimum
latency itself. The reset sequence (readies low until the statistics bank is
cleared) and APB wait states are also left to the testbench, which passes
each access at its completing edge. ``CTRL.CG_FORCE`` is stored and read back
but changes nothing. Counts are unbounded integers, so a configuration that
breaks the configuration rule does not wrap as the engine may. The running
totals of ``stat`` and ``errors`` do not saturate, while the values returned
by reads do.

Self-tests
~~~~~~~~~~

``dv/model/test_model.py`` holds the self-tests of the model. Each directed
test sets up a small case whose expected values were worked out by hand from
the equations of the specification. Random tests on fixed seeds check the
accounting identities in every build, compare the visible copy with the exact
state of four batches earlier, and recompute ``X``, the pending bits and the
timers of every group from the specification equations in every cycle.

.. list-table::
   :header-rows: 1

   * - Area
     - Cases
   * - registers
     - reset values, ``BUILD`` of three builds, ``pslverr`` cases, field
       masks, byte strobes, commit with byte lane 0 off
   * - lossy admission
     - reserve and shared charges, counter lag of four edges, ``DROP_THRESH``,
       ``DROP_POOL``, ``MALFORMED`` of each field
   * - ordering
     - enqueue lane 1 after lane 0 in reserve and pool, release lane 1 after
       lane 0, enqueue and release of one batch, release freeing cells for the
       next batch, threshold lag of two batches, commit at the batch edge
   * - clamps
     - alpha codes 0 to 7 with the ``2^CNT_W - 1`` limit, pool and reserve
       shrunk below use, group threshold below the shared use
   * - lossless
     - split into reserve, shared and headroom, ``DROP_HDRM`` by group limit
       and by pool, headroom pool between lanes, return order, release partly
       from headroom
   * - marking
     - first words of both LFSR lanes at the mark boundary, curve segments,
       zero-width segment, shift-add slope and saturation, ``K0 = K4``,
       ``p = 0`` and ``p = 0xFFFF``, depth at batch start, EWMA updates,
       weight change and weight above 10, EWMA depth for marking
   * - PFC
     - XOFF timing, XON offset, empty group with ``TG`` at or below the
       offset, headroom use, loss of eligibility, take, change during a
       stall, take meeting a change, refresh expiry, expiry during a stall,
       take meeting an expiry
   * - statistics and reset
     - read-to-clear, a read meeting an event, W1C meeting an event,
       ``irq``, ``rc_accept``, reset under PFC and marking
   * - rate
     - 200,000 edges of two enqueues and two releases in under two minutes

The self-tests run from the repository root.

.. code-block:: text

   python3.11 -m pytest dv/model/test_model.py
