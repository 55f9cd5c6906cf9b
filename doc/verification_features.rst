Lossless, marking and statistics tests
--------------------------------------

The PFC, marking and statistics tests (``dv/tests/test_top_pfc.py``,
``test_top_ecn.py`` and ``test_top_stat.py``) run on the top-level
environment without changes to it. The scoreboard checks every verdict,
response, register read and PFC payload against the reference model as in the
other top-level tests, and each test adds checks of its own that are worked
out from the interface specification.

MAC model
~~~~~~~~~

``dv/tb/mac.py`` replaces the random ``pfc_ready`` of the environment with a
model of the MAC of every port. ``MacEnv`` is the environment with this model
and with hooks that a test can run in every cycle. Line rate is 100 Gb/s at
333 MHz, which is 37.5 bytes per cycle, and a frame occupies the wire for its
length plus 20 bytes of preamble and gap.

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - request stream
     - ``pfc_ready`` of each port is open, held low, or stalled at random.
       A random stall starts in a ready cycle with a set probability and lasts
       the wire time of a whole frame of 64 to 9,216 bytes (up to 247 cycles).
       The first cycle after a stall is always ready, because a pause frame
       goes out between data frames. A take makes the stream busy for the
       3 cycles of a 64-byte pause frame.
   * - takes
     - every transfer is recorded with its edge, class enables and quanta
   * - link partner
     - each port and priority has a pause timer that acts on a taken payload
       a set delay after the take. Quanta ``q`` pause the priority for
       ``q`` times 512 bit times (1.71 cycles each), and quanta 0 end the
       pause.
   * - trace
     - on request, the presented payload of every cycle in which it changes

Incast
~~~~~~

Ports 0, 1 and 2 send on priority 3, whose group profile is lossless, to
queue 3 of port 3. Each link partner starts frames back to back at line rate
while its priority is not paused. Half of the frames are 64 bytes, and the
others are spread up to 9,216 bytes. Port 3 releases the oldest packet of the
queue at its own line rate. Every request stream stalls at random with a
probability of 0.02 per cycle, and every partner acts on a pause frame
100 cycles after the take.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``SHARED_POOL_SIZE``
     - 1,500
   * - group profile of the incast groups
     - reserve 8, alpha 1/4, ``XON_OFFSET`` 32, ``HDRM_LIMIT`` 197
   * - ``HDRM_POOL_SIZE``
     - 591 (three times the limit)
   * - ``PFC_QUANTA``, ``PFC_REFRESH``
     - ``0x0400`` (1,748 cycles), 600 cycles

The headroom of a group must hold every cell that can arrive between the
crossing and the moment the partner stops. The window is the sum of these
terms, 360 cycles in the incast:

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - batches already charged when the crossing lands
     - 4
   * - XOFF presentation bound of the requirements
     - 4
   * - longest stall of the request stream (one 9,216-byte frame)
     - 247
   * - pause frame in progress
     - 3
   * - reaction delay of the partner
     - 100
   * - wait for a free enqueue lane
     - 2

Minimum frames put the most cells on the wire, one cell per 2.24 cycles, so
the limit is the window times 0.446 cells per cycle, rounded up, plus one
maximum frame (36 cells) that is already on the wire. The quanta must outlast
a refresh interval, a stall, a pause frame and the delay, so that a partner
never resumes while its group stays in XOFF.

The test measures the XOFF latency from the counters alone. After each batch
it evaluates the set and clear conditions of the specification on the
counters as the model leaves them, which the engine shows 4 edges later. The
first cycle in which a group out of XOFF meets the set condition is the edge
where the crossing update lands. The latency runs from that edge to the first
cycle in which the port presents the priority with nonzero quanta. The XOFF
state derived this way is also compared with the model in every cycle.

Test plan
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - What it checks
     - Covers
   * - ``test_incast``
     - default
     - 20,000 cycles of the incast above. No lossless frame is dropped, every
       crossing is presented within 4 cycles of its update landing, at least
       10 crossings occur and a maximum-frame stall is seen. Counters are
       empty after the drain, and statistic reads add up to the model's
       totals with PFC disabled.
     - milestone 2, DR10, DR13
   * - ``test_directed[refresh_while_stalled]``
     - default
     - a refresh timer expires while the stream is held low. The request
       rises ``PFC_REFRESH`` cycles after the take and holds its payload
       through the stall, is taken at the first ready edge, and the timer
       reloads from that take.
     - corner case of a refresh under a stall
   * - ``test_directed[change_during_stall]``
     - default
     - XOFF then XON, and XON then XOFF, under a stalled stream. The payload
       changes while valid stays high, and one take delivers only the newer
       state.
     - newer state replaces an older one, DR10
   * - ``test_directed[commit_lossy]``
     - default
     - a commit that makes a group in XOFF lossy. Exactly one XON is taken,
       at the second edge after the commit, and no refresh follows.
     - DR9
   * - ``test_directed[pfc_disabled]``
     - default
     - the same with ``PFC_CTRL.ENABLE`` cleared
     - DR9
   * - ``test_directed[empty_group]``
     - default
     - with the whole pool taken by a lossy group, an empty lossless group
       with a threshold of 0 is not in XOFF. A group with 2 shared cells and
       an XON level of 0 stays in XOFF, and leaves it with one XON once
       empty, although its threshold is below its ``XON_OFFSET``.
     - DR2
   * - ``test_directed[reset_in_xoff]``
     - default
     - reset while a group is in XOFF with a refresh pending on a held
       stream. An APB access and two enqueues held over the reset complete in
       the first ready cycle, no PFC request follows the reset, and the group
       crosses again once configured.
     - reset in mid-operation
   * - ``test_marking[instantaneous]``, ``test_marking[ewma]``
     - default
     - mark fraction at 9 depths along one four-segment curve over 100,000
       releases per depth, within 1 percentage point of the curve, checked
       with NumPy. Every mark is compared with the model. The queue is held
       at each depth with two enqueues and two releases of one cell in every
       batch, and in EWMA mode (weight 3) the average settles before the
       count starts.
     - milestone 3, DR5
   * - ``test_directed[kmin_equals_kmax]``
     - default
     - ``K0`` to ``K4`` equal, releases at depths 42 down to 38 mark exactly
       at and above the step
     - corner case of Kmin equal to Kmax
   * - ``test_directed[pmax_full]``
     - default
     - a segment that starts at ``0xFFFF`` and one that saturates to it mark
       every one of 4,000 releases each
     - corner case of Pmax at 100%
   * - ``test_directed[never_marked]``
     - default
     - non-ECT releases, releases of an ECN-disabled queue and releases
       answered with an error are never marked, mixed with compared releases
       so that a lane that steps when it must hold still is caught
     - marking rules, LFSR lanes
   * - ``test_directed[ewma_converges]``
     - default
     - a queue held at 100 cells from an average of 0. Every read of
       ``QCNT_EWMA`` lies on the path of the update formula, and the average
       settles at its fixed point.
     - DR5
   * - ``test_directed[two_in_one_batch]``
     - default
     - two releases of one queue in one batch both mark at the start depth
       of a step, and in EWMA mode the average takes one update
     - DR7, requests that meet
   * - ``test_directed[back_to_back_ewma]``
     - default
     - releases of one queue in three consecutive batches at weight 0 see
       the averages 21, 20 and 19 against a step at 20 and mark 1, 1 and 0
     - DR4
   * - ``test_directed[weight_change]``
     - default
     - weights 7, 10, 0, 15 and 2 committed while a queue is held at a
       settled depth leave ``QCNT_EWMA`` unchanged
     - EWMA weight change
   * - ``test_statistics``
     - default, min
     - 12,000 cycles of every request lane valid and every output ready with
       a configuration in which most operations count (drops of all three
       kinds, marks at probability ``0xFFFF``, headroom overflows, malformed
       requests, releases answered ``COUNT``, groups in XOFF). Statistics are
       read back to back under traffic, and every kind is read at an edge
       where one of its events lands. The reads of every statistic and error
       counter add up to the model's total.
     - clear-on-read, DR6

Results
~~~~~~~

The figures below come from the default build unless noted.

.. list-table:: Incast
   :header-rows: 1

   * - Measure
     - Result
   * - frames and cells admitted
     - 528 frames, 3,792 cells in 24,467 cycles
   * - lossless drops
     - 0
   * - XOFF crossings
     - 41
   * - XOFF latency, worst and mean
     - 1 cycle, 1.00 cycle (bound 4)
   * - pause frames taken
     - 128, of which 87 XOFF
   * - peak headroom use per group
     - 41, 50 and 36 cells of 197
   * - longest stream stall
     - 247 cycles

.. list-table:: Mark fraction against the curve, 100,000 releases per depth
   :header-rows: 1

   * - Depth
     - Probability
     - Curve
     - Instantaneous
     - EWMA
   * - 64
     - ``0x0800``
     - 0.0313
     - 0.0312
     - 0.0312
   * - 90
     - ``0x1840``
     - 0.0947
     - 0.0957
     - 0.0957
   * - 128
     - ``0x3000``
     - 0.1875
     - 0.1865
     - 0.1866
   * - 150
     - ``0x4080``
     - 0.2520
     - 0.2524
     - 0.2524
   * - 192
     - ``0x6000``
     - 0.3750
     - 0.3749
     - 0.3749
   * - 230
     - ``0x8600``
     - 0.5234
     - 0.5241
     - 0.5240
   * - 256
     - ``0xA000``
     - 0.6250
     - 0.6258
     - 0.6260
   * - 280
     - ``0xD00C``
     - 0.8127
     - 0.8127
     - 0.8126
   * - 300
     - ``0xF816``
     - 0.9691
     - 0.9691
     - 0.9690

The largest error is 0.10 percentage points in either mode. Each sweep takes
about 450,000 cycles with both release lanes busy in every cycle, and the two
ran in 212 s (instantaneous) and 229 s (EWMA) as parallel pytest workers.
Every other test of the three files finishes within 20 s.

.. list-table:: Statistics under full event rate, 12,000 cycles
   :header-rows: 1

   * - Build
     - Operation events per cycle
     - Cycles in XOFF, summed over groups
     - Statistic reads under traffic
   * - default
     - 2.83
     - 11,984
     - 3,330
   * - min
     - 3.08
     - 8,358
     - 3,593

Saturation at ``0xFFFFFFFF`` is not tested. A statistic counts at most two
events per cycle and ``MALFORMED_COUNT`` at most four, so the first saturation
needs about 10^9 cycles, which is days of simulation at about 2,000 cycles per
second.
