Backlog, shaper and pause
=========================

Three small units keep the per-queue state that the arbiters read to decide
eligibility. ``bv_sched_backlog`` counts the packets of every queue,
``bv_sched_shaper`` holds a token bucket for every queue, and
``bv_sched_pause`` holds the PFC pause timers and the pause-quantum
accumulator of every port. Each unit updates its flops once per edge from the
values held in the cycle before and the transfers at that edge. The eligibility
outputs ``backlog_nonempty`` and ``pause_paused`` come straight from flops,
and ``shaper_conform`` is one gate over the sign bit of the tokens and the
shaping enable.

Every flop loads under an enable term. The enable is low when a count step
cancels, when a full bucket sees no charge, for an idle accumulator and for a
timer at zero without a frame. No explicit clock gate is placed in these units.

Backlog
-------

Each queue has a count of ``CNT_W`` bits and a nonempty flag. Both lanes are
decoded against every queue, so a queue sees at most two notices and one pick
at an edge. Lane 0 is accepted when the count is below ``NUM_CELLS``. Lane 1 is
accepted when the count is below ``NUM_CELLS`` and lane 0 was not accepted at
``NUM_CELLS - 1``. The two compares with ``NUM_CELLS`` and ``NUM_CELLS - 1``
are made on the flops and run in parallel with the decode.

The count is updated as ``N' = N + a0 + a1 - p`` with one adder, where ``a0``
and ``a1`` are the accepted notices and ``p`` the pick of the queue by the
arbiter of its port. The step is selected from the constants +2, +1 and -1
before the adder. When the notices and the pick cancel, the count sees no
enable. The nonempty flag is loaded with the same enable and falls only when a
pick meets a count of one with no notice accepted.

``backlog_err_range`` is high while a valid lane names a port at or above
``NUM_PORTS`` or a queue at or above ``NUM_PRIOS``. ``backlog_err_overflow``
is high while a lane that names a valid queue is refused by the count check.
Both are combinational and are high in the cycle that ends at the edge of the
offending notice.

Shaper
------

Each queue holds its tokens ``T`` in the two's complement format of the
interface (38 bits, 16 fractional). With shaping on, the update at each edge is

``T' = max(min(T + r, B * 2^16) - C, -2^37)``

where ``r`` is the rate, ``B`` the burst and ``C`` the charge
``(L + O) * 2^16`` of a report of length ``L`` for this queue, with ``O`` the
overhead of its port. ``C`` is zero when the port reports no charge for the
queue. With shaping off the tokens see no enable, and ``shaper_conform`` is
high. Otherwise ``shaper_conform`` is the inverted sign bit of the tokens.

The update is made in one cycle and is not built as the chain of the equation.
At most one queue of a port is charged at an edge, so the charge is formed once
per port, from the report and the registers of the port:

.. list-table::
   :header-rows: 1

   * - Term
     - Built as
   * - named queue
     - a one-hot decode of ``arb_charge_queue``, ANDed with
       ``arb_charge_valid`` in each queue
   * - length
     - ``~L``, completed to ``-L`` by a carry-in in each queue
   * - overhead
     - ``-O``, negated from the register and so off the path of the report
   * - ``B - L - O``
     - the burst of the named queue, picked by an AND-OR over the decode, less
       ``L`` and ``O`` in whole bytes (21 bits)

Each queue keeps what only it can form, side by side from its flops and the
terms of its port:

.. list-table::
   :header-rows: 1

   * - Result
     - Built as
   * - refill ``T + r``
     - one 39-bit adder
   * - ``T + r >= B * 2^16``
     - bits 38 to 16 of the refill compared with ``B``
   * - ``T + r - C``
     - one carry-save row over bits 38 to 16 of the refill, ``~L`` and ``-O``,
       then one 23-bit adder. The low 16 bits are those of the refill.

A charged queue takes ``B * 2^16 - C`` of its port when the refill reaches the
burst and the charged sum otherwise. A queue without a charge takes
``B * 2^16`` or the refill. Only the charged sum can pass the floor, so it is
clamped to ``-2^37`` before the select, from its two top bits. The refill
depends only on flops, so the longest paths start at the report. The length
passes through the carry-save row, the 23-bit adder, the clamp, the two selects
and the enable mux. The reported queue passes through the burst pick, the
21-bit subtraction and the selects. ``L + O`` is not added ahead of the row,
because it would put a 15-bit adder in series with the 23-bit one.

The enable is ``shape_en && (charge || T != B * 2^16)``. A full bucket without
a charge therefore sees no enable. A bucket above its burst, after
``QUEUE_BURST`` is lowered, is enabled and drops to the burst at the next
edge.

The tokens of queue ``i`` are held in the flop ``tokens`` (a
``reg [TOKEN_W-1:0]``) of the generate block ``g_queue[i]`` of
``bv_sched_shaper``. A test that deposits into it must write the same value
into ``tokens_expected`` of ``g_queue[i]`` of the bound checker
``u_bv_sched_shaper_checker``, which holds the value expected at the next
edge. The deposit must not exceed the burst of the cycle before it.

Pause
-----

Each port has a 16-bit accumulator. The accumulator is active in a cycle
when the paused flag of one of its priorities is set. An active accumulator
adds ``cfg_pause_incr`` at the end of the cycle, and the carry out of that add
is the tick of the port at that edge. An idle accumulator sees no enable and
gives no tick.

Each priority below ``NUM_PRIOS`` has a 16-bit timer and a paused flag. At each
edge the timer takes the first of these that applies:

#. the frame's time, if a frame of the port arrives with the class bit set,
#. zero, if ``csr_pause_clear`` of the queue is high,
#. the timer less one, if the port ticks and the timer is above zero,
#. the timer unchanged.

The enable is the frame load, or a clear or a tick while the timer is above
zero, so a timer at zero sees no enable until a frame loads it. The paused
flag is loaded with the same enable. Its next value is the OR of the frame's
time on a load, zero on a clear, and ``timer != 1`` on a tick, so it needs no
compare of the new timer. Class bits and times of priorities at or above
``NUM_PRIOS`` are not read.

Reset
-----

Reset is asynchronous and active low. Counts, nonempty flags, tokens and
accumulators reset to zero. Pause timers reset to ``0xFFFF`` and their paused
flags to one, so every priority is paused after reset and every accumulator
is active.

Internal state
--------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Flop
     - Bits
     - Reset
     - Enable
   * - ``bv_sched_backlog``
     - ``g_queue[i].count``
     - ``CNT_W``
     - 0
     - accepted notices and pick do not cancel
   * - ``bv_sched_backlog``
     - ``g_queue[i].nonempty``
     - 1
     - 0
     - as ``count``
   * - ``bv_sched_shaper``
     - ``g_queue[i].tokens``
     - 38
     - 0
     - shaping on, and a charge or tokens other than the burst
   * - ``bv_sched_pause``
     - ``pause_accum``, 16 bits per port
     - ``16 * NUM_PORTS``
     - 0
     - a paused flag of the port is set
   * - ``bv_sched_pause``
     - ``g_queue[i].timer``
     - 16
     - ``0xFFFF``
     - frame load, or clear or tick while above zero
   * - ``bv_sched_pause``
     - ``g_queue[i].paused``
     - 1
     - 1
     - as ``timer``

The index ``i`` is ``p * NUM_PRIOS + q`` for queue ``q`` of port ``p``.

Checkers
--------

Each unit has a bound checker. Nothing is checked before reset has been
applied once. The backlog checker compares every count with the value
expected from the count before, the accepted notices and the pick, and checks
that no empty queue is picked, that no count passes ``NUM_CELLS``, and both
error outputs. The shaper checker compares the tokens with the update
equation computed three bits wider, checks that shaping off holds the tokens,
that tokens of a shaping queue never pass the burst of the cycle before, and
the conform output. The pause checker checks the reset values, the frame load,
the clear, that a timer at zero stays there without a frame, that a timer moves
only by one on a tick, the paused flags, and that an accumulator holds still
while every timer of its port is zero and adds its increment otherwise.
