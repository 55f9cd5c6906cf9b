Design review
=============

The architecture was reviewed before design work began, by working concrete
cases through it. A second set of cases was raised later against the same
architecture. Each row gives the failing case, its severity, the change made
or the reason for none, and the test or run that covers it. A third review,
of the RTL, read the clock enables that the units form from their own
registers. The architecture of the egress scheduler bv_sched had a review of
its own before its design began.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The queue reserve is never charged. A queue far below its reserve
       loses a packet to the shared pool.
     - high
     - Two views. The egress view charges the queue reserve, then shared,
       with its own shared use count.
     - ``test_top_accounting`` (``both_views``, ``reserve_beside_threshold``)
   * - DR2
     - A lossless group that drains to zero stays in XOFF when its threshold
       is at or below the XON offset, because the clear level is below zero.
     - high
     - XOFF clears when headroom use is zero and shared use is zero or below
       the clamped XON level.
     - ``test_top_pfc`` (``empty_group``), bv_pfc checker
   * - DR3
     - Input skid registers regroup operations into other batches under
       backpressure, so the model and the RTL disagree.
     - high
     - No input skids. A lane's ready is a registered credit flag, and an
       accepted operation enters S0 at its accepting edge.
     - ``test_top_random`` (ready toggled on every output), the S0 to S3
       distance in the bv_commit checker, ``make formal`` (``bv_top_lanes``)
   * - DR4
     - The EWMA is read one batch stale.
     - medium
     - Read and update in the same stage, so each batch sees every earlier
       batch.
     - ``test_top_ecn`` (``back_to_back_ewma``)
   * - DR5
     - An integer EWMA never rises to a steady depth, since the increment
       truncates to zero.
     - high
     - The average is kept with fraction bits and the curve reads its integer
       part.
     - ``test_top_ecn`` (``ewma_converges``, ``sweep_ewma``)
   * - DR6
     - A statistics flush and a clear-on-read of one entry overlap in the
       bank pipeline and lose or double-count events.
     - medium
     - An in-flight write is forwarded to a read or flush of the same entry.
     - ``test_top_stat`` (reads in the cycles events land), bv_stat checker
   * - DR7
     - The marking depth of release lane 1 is ambiguous.
     - low
     - Both release lanes use the queue depth at the start of the batch.
     - ``test_top_ecn`` (``two_in_one_batch``)
   * - DR8
     - A commit that shrinks a pool below its use wraps the free count and
       admits everything, and a reserve cut with cells in it overcommits the
       buffer.
     - high
     - Every free, room and level difference clamps at zero. The software
       rule counts a shrinking reserve at its live use and moves cells by a
       shrink commit, a wait and a grow commit.
     - ``test_top_accounting`` (``pool_and_reserve_cut``, ``alpha_lowered``), commit-path unit test
   * - DR9
     - A group made lossy, or whose port's PFC is disabled, while in XOFF
       never leaves XOFF.
     - high
     - Such a group leaves XOFF at once and sends one XON.
     - ``test_top_pfc`` (``commit_lossy``, ``pfc_disabled``)
   * - DR10
     - XOFF waits behind a held PFC request while the MAC stalls for a jumbo
       frame, missing the 4-cycle bound.
     - high
     - The PFC stream payload is live and the MAC takes what it sees.
     - ``test_top_pfc`` (``incast``, ``change_during_stall``)
   * - DR11
     - A commit stage of three adds plus muxes misses 3.0 ns, and lossless
       lane 1 on the same group chains seven adder levels.
     - high
     - One-cycle commit loop of single carry-save compares against forwarded
       values, deltas added in the next stage, thresholds from the pool two
       batches back, lane 1 speculated on lane 0's split.
     - ``make synth-commit`` and ``make synth``, ``test_top_full_rate`` and the
       commit-path unit test, each at 2+2 for 200,000 cycles
   * - DR12
     - The ECN curve in one stage takes about 4 ns.
     - high
     - The curve is split over two stages and the LFSR compare sits in a
       third.
     - ``make synth``
   * - DR13
     - XOFF one cycle behind the crossing breaks the formal property, and a
       FIFO on the PFC stream breaks the latency bound.
     - medium
     - XOFF is combinational from registered counters and a hysteresis bit.
       No FIFO on the stream.
     - ``test_top_pfc`` (``incast`` latency), bv_pfc checker, ``make formal``
       (``bv_pfc_xoff``)
   * - DR14
     - Optional extra stages add up to 7 to 9 cycles from request to verdict.
     - medium
     - Stages fixed at 5 cycles, verdict FIFO falls through, the commit stage
       is never split.
     - ``test_top_latency``, ``test_top_full_rate`` (every verdict 5 cycles
       after its request)
   * - DR15
     - CI with seven simulation builds runs past ten minutes.
     - low
     - Three builds (default, all-minimum, all-maximum), built and run in
       parallel.
     - wall time printed by ``.ci/run``
   * - DR16
     - A release of a packet admitted before an engine reset hits empty
       counters.
     - medium
     - Reset contract: the buffer is flushed with the engine, and such
       releases are answered with an error.
     - ``test_top_random`` (``reset_under_load``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - Lossless cells past a group's threshold are charged to the queue's
       shared count, so with the threshold taken from the egress free pool a
       lossless incast clamps that pool to zero and every lossy queue drops
       past its reserve while physical shared cells are free.
     - high
     - Both thresholds use the ingress free shared pool. The egress shared
       count stays the value compared with the queue threshold.
     - ``test_top_accounting`` (``headroom_beside_lossy``)
   * - SR2
     - A packet that needs no headroom is dropped because its group is over
       a lowered headroom limit, and a packet that fits in its queue reserve
       is dropped because the queue's shared use is over a fallen threshold.
     - medium
     - The headroom checks apply only when the packet takes headroom, and
       the queue threshold check only when it takes shared cells.
     - ``test_top_accounting`` (``headroom_limit_lowered``, ``reserve_over_threshold``)
   * - SR3
     - A new EWMA weight rescales every stored average, which marks at 100%
       or stops marking for hundreds of releases at an unchanged depth.
     - medium
     - The average is always stored with 10 fraction bits, and the weight
       scales the update instead.
     - ``test_top_ecn`` (``weight_change``)

Egress scheduler review
-----------------------

The architecture of bv_sched was reviewed before its design began, by working
concrete cases through it in ordinary operation, at its limits and mode
changes, and against its budgets. Each finding changed the architecture before
the specification was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DS1
     - A DWRR refill that picks the next member whatever its deficit gives a
       member with quantum 1,000 a third of the bytes beside one with 3,000
       at 1,500-byte packets, and its deficit falls until it wraps and the
       member takes every pick. The same holds at the node level.
     - high
     - In a refill cycle the pick goes to the next member whose deficit plus
       quantum is above zero, and to the next eligible member only when none
       is. Every quantum is at least 16,383 bytes, and a write below that
       answers ``pslverr``. Deficits and tokens saturate.
     - ``test_sched_targets`` (``test_dwrr_byte_shares``), the refill
       assertion of the arbiter checker, ``test_sched_errors``
       (``apb_errors``, ``deficit_saturation``, ``token_saturation``)
   * - DS2
     - A zero-length report, ignored as an error, leaves the outstanding list
       one entry out of step, so every later charge lands on the previous
       grant's queue and each such error loses a slot until the port hangs.
     - medium
     - A zero-length report pops the head of the list, charges nothing and
       sets ``RPT_ZERO``. Only a report with nothing outstanding is ignored.
     - ``test_sched_errors`` (``rpt_zero``, ``rpt_empty``), with grants,
       counts and deficits compared with the model after the error, and
       ``test_sched_targets`` (``test_dwrr_byte_shares``, whose run holds a
       zero-length report)
   * - DS3
     - Sixteen outstanding grants cover only 36 cycles of the grant-to-report
       loop at 64-byte line rate, so a late report caps the port at 85% of
       line rate, and tests with short report latency hide it.
     - medium
     - 32 outstanding grants, and the buffer reports within 64 cycles of the
       take. Deficit and token widths cover 32 outstanding packets of the
       largest length.
     - ``test_sched_targets`` (``test_line_rate_64_byte_reports_64_late``),
       ``test_sched_errors`` (``outstanding_full``)
   * - DS4
     - The shaper charges packet bytes while the wire carries 20 more per
       frame, so a queue shaped at the port rate with 1,500-byte frames
       sends 98.7% of its rate, and with 64-byte frames any rate above 76%
       misses the 1% target.
     - medium
     - The shaper charges the length plus the port's ``OVERHEAD`` register
       (20 bytes after reset), so rates are in wire bytes.
     - ``test_sched_targets`` (``test_shaped_wire_rate_64_byte``,
       ``test_shaped_wire_rate_mixed``)
   * - DS5
     - A reset in the middle of traffic clears a pause that the link partner
       sent just before it, so lossless packets go out while the partner
       expects silence and drops them. A model that clears on reset too
       would let every test pass.
     - medium
     - Reset loads every pause timer with ``0xFFFF``. A frame, the timer
       running out or a ``PAUSE_CLEAR`` write ends the pause.
     - ``test_sched_targets`` (``test_pause_timing``, reset in the middle of
       a pause)

Egress scheduler closure
------------------------

Three findings were made on the finished RTL of bv_sched before its release.
They change no rule at the ports except the statement of the deficit and token
bounds in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DS6
     - Every queue of the shaper formed its own charge terms (length plus
       overhead, and the burst less the charge) in adders of its own, although
       at most one queue of a port is charged in a cycle. The shaper was
       39,513 of the 92,968 cells of the default build.
     - low
     - The charge is formed once per port. Each queue keeps its refill, its
       charged sum and the burst compare.
     - equivalence of the old and new unit, the scheduler tests, ``make
       synth-sched``
   * - DS7
     - The deficit and token limits were thought unreachable. The upper
       deficit limit and the floor of a refill sum are, because a refill
       names only a deficit of zero or less and adds at least the largest
       length. The floors are not: grants picked while their queue was
       strict and reported after it became a DWRR member, grants reported
       after their queue moved to another node, and grants picked with
       shaping off and reported after it was switched on all charge a member
       that did not pay for them at the pick, and repeated rounds reach the
       floor.
     - low
     - The interface specification states both bounds and the sequences that
       reach the floors. The unreachable limits are removed from the RTL, the
       floors stay.
     - ``test_sched_bounds`` (each floor and each upper end through the
       ports, on the three builds), the ``deficit`` task of ``bv_sched_arb``
       and the ``bv_sched_shaper`` proof
   * - DS8
     - The bound checkers of bv_sched had assertions but no cover properties,
       so nothing showed that the test plan's cases happened.
     - low
     - Cover points of the test plan in ``bv_sched_cover``, checked by
       ``make coverage`` on each build that can reach them.
     - ``make coverage``

Clock enables formed inside the units
-------------------------------------

When the block was put behind clock gates, bv_csr, bv_pfc, bv_stat,
bv_ram_1r1w and bv_fifo came to form some of their enables from their own
registers, and every request lane took its credit enable from bv_pwr. The
RTL of bv_clk_gate, bv_csr, bv_csr_reg, bv_csr_cfg, bv_pfc, bv_stat,
bv_ram_1r1w, bv_fifo and bv_credit was read in full, together with the
enables that bv_pwr supplies to them, the instances in bv_top and the bound
checkers of these gates. For every gate, the load condition of each register
behind it was compared term by term with the enable, in ordinary operation,
at reset release and the first edge after it, with ``CTRL.CG_FORCE``, and for
APB writes, commits, the statistics sweep, flushes and reads, PFC timers and
pending requests. The enables that bv_pwr forms for bv_commit, bv_ecn and the
S0 registers of bv_top, the synthesized netlist, timing and the formal proofs
were not part of this review.

No register was found that can load in a cycle where its enable is low, so
no RTL was changed. Each row gives the finding, its severity, the resolution
and the test or run that covers it. A severity of none marks a row where
nothing was found to change.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Row
     - Finding
     - Severity
     - Resolution
     - Covered by
   * - CE1
     - ``bv_clk_gate`` follows ``en`` only while ``clk`` is low and ANDs the
       latch with ``clk``, so an enable that changes or glitches while
       ``clk`` is high cannot cut or add a pulse. Every instance ties
       ``test_en`` low. No enable of these units reaches its own latch
       without passing a flop, so an enable formed from a gated register's
       own output makes no combinational loop.
     - none
     - None needed.
     - ``make elab`` (latches outside the gate, loops), and every test
       listed below
   * - CE2
     - The captured access of bv_csr loads on a capture, and
       ``csr_stat_req`` also falls on ``stat_csr_ack``. The capture and the
       acknowledge are both terms of the access gate, which is closed with
       ``psel`` low and no acknowledge.
     - none
     - None needed.
     - ``u_pwr_access_checker``, ``test_apb_map``
   * - CE3
     - A shadow register, ``CTRL`` or ``IRQ_ENABLE`` loads on ``wr_done``
       with its address hit, and its gate opens on ``wr_gate_en`` with the
       same hit. A write completes only in ``APB_ACCESS``, so ``wr_done``
       implies ``wr_gate_en``. The ``CTRL`` gate takes its own output
       through ``force_on``. While the bit is set the gate is open and a
       write can clear it, and while it is clear the write term opens it.
     - none
     - None needed.
     - ``u_pwr_reg_checker``, ``test_apb_map``
   * - CE4
     - ``IRQ_STATUS``, the error event stage and the error counters load on
       an error flag of bv_adm, a held event or an access to their own
       address, and each of these is a term of their gates. The flags are
       registers on ``clk`` with reset. The event stage is enabled by its
       own nonzero output, so it can return to zero. The ``IRQ_STATUS``
       gate (3 flops) also opens for an event whose bit is already set.
     - none
     - None needed.
     - ``u_pwr_reg_checker``, ``test_top_accounting``
       (``reasons_and_errors``, default and all-minimum)
   * - CE5
     - The active set loads on ``commit_en`` and its gate opens on
       ``commit_gate_en``, the same decode without the APB handshake, which
       ``commit_en`` implies. The gate is open for one cycle per commit.
     - none
     - None needed.
     - ``u_pwr_active_checker``, ``test_apb_map``, ``test_random_commits``,
       ``test_top_pfc`` (``commit_lossy``)
   * - CE6
     - ``X`` of a bv_pfc group changes only while it is set or while the
       group is eligible and holds cells. ``P`` rises only with a change of
       ``X`` or an expiry, which needs ``X``, and falls only on a take. Every
       change therefore finds the state gate open, including a commit that
       makes a group in XOFF ineligible. The gate is also open in every
       cycle where an eligible group holds cells, whether or not its
       threshold moves, which costs 2 flops per group.
     - low
     - None. A narrower enable would put the threshold compare in front
       of the gate.
     - ``u_pwr_state_checker``, ``test_top_pfc`` (incast and the six directed
       cases)
   * - CE7
     - A refresh timer loads exactly when ``X`` is set and a take arrives or
       ``R != 0``, which is its enable. A timer at zero that waits for its
       take is not clocked, but a running timer is clocked in every cycle of
       its interval (16 flops per group in XOFF).
     - none
     - None needed.
     - ``u_pwr_timer_checker``, ``a_idle_timer``, ``test_top_pfc``
       (``refresh_while_stalled``, ``change_during_stall``)
   * - CE8
     - A statistics accumulator loads on an event of its entry or a clear.
       The terms from bv_pwr are wider than each event. Any enqueue at S3
       that names the queue or group covers a drop or a headroom overflow,
       because both flags need a live enqueue. A compare candidate at S5
       covers a mark, because the compare flag of bv_ecn at S5 is the
       candidate with a clean error code and is zero whenever its lane is
       not valid. ``pfc_xoff`` is the XOFF event itself, and
       ``csr_stat_req`` with the index covers an APB clear. The flush is
       covered by the unit's own pointer term. Its request bit is the top
       bit of the accumulator, which stays set until a flush or a read
       clears it. An
       XOFF accumulator is clocked in every cycle its group is in XOFF,
       because it counts those cycles.
     - none
     - None needed.
     - ``u_pwr_acc_checker``, ``test_statistics`` (default and all-minimum),
       ``test_top_pfc`` (``incast``)
   * - CE9
     - Every register behind the bank control gate of bv_stat loads on an
       issue, the sweep, a pending write-back, a forward or an
       acknowledge. An APB issue needs ``csr_stat_req``, a term of
       ``pwr_stat_bank_en``, a flush issue needs the request under the flush
       pointer, and the rest are terms of the unit's own registers.
       ``wb_valid`` resets to 1 and ``sweep_active`` holds the gate open
       through the reset sweep. No test reaches the forward of a written
       word, so its terms (``fwd_hit`` and the load of ``fwd_word``) were
       checked by reading only.
     - low
     - None. The untested forward is listed among the known issues.
     - ``u_pwr_bank_checker``, ``test_statistics``, the forward by reading
   * - CE10
     - A word of bv_ram_1r1w loads only on its write decode and the read
       register only on ``rd_en``, and each of these is its enable beside
       ``gate_force``. Both come from registers of bv_stat. The words and
       the read register have no reset and need no reset term, because the
       sweep writes every word after each reset before any read.
     - none
     - None needed.
     - ``u_pwr_word_checker``, ``a_word_written``, ``u_pwr_read_checker``,
       ``test_statistics``
   * - CE11
     - An entry of bv_fifo loads only on a stored write under the write
       pointer, which needs ``wr_en``. The head, pointers and count load on
       a transfer, a store read, a bypass or a store write, all within
       ``wr_en``, ``rd_en`` or an entry behind an empty head. The last term
       reads the FIFO's own registers. With ``FALL_THROUGH`` set, as in
       every instance, a freed head takes the next stored entry in the same
       cycle, so that term never opens the gate. A bypassed write also
       opens the entry under the pointer for one cycle. In a cycle with
       neither a write nor a transfer every gate of the FIFO is closed, so a
       verdict or response that waits for its ready costs no clock.
     - none
     - None needed.
     - ``u_pwr_slot_checker``, ``u_pwr_ctrl_checker``,
       ``test_random_lossy`` (ready toggled on every output)
   * - CE12
     - The credit count of a lane loads when an accept and a transfer
       differ, and its ready register on either or while it is low. The
       enable from bv_pwr is the OR of these. Only the rise of ready after
       the reset sweep needs the low-ready term, because ready that fell at
       the credit limit can rise only at a transfer. The term keeps the gate
       (4 or 5 flops) open in every cycle that a lane is full behind a
       stalled output.
     - low
     - None. A weakness in power only.
     - ``u_pwr_credit_checker``, ``test_random_lossy``,
       ``test_reset_under_load``
   * - CE13
     - The enables that bv_pwr supplies to these units (``pwr_stat_acc_en``,
       ``pwr_stat_bank_en``, ``pwr_force`` and the credit enables) each
       carry the force and reset terms. Their other terms are registers or
       the accepts and transfers of bv_top. Every queue or group index in
       them is ANDed with a valid flag that has a reset, so none depends on
       a register without reset (such as ``ecn_mark_queue_s5``) after
       reset.
     - none
     - None needed.
     - ``u_pwr_force_checker``, ``test_cg_force``
   * - CE14
     - Every gate of these units is open from reset to the first edge after
       release, through ``force_on`` in bv_csr and bv_pfc and through the
       enables of bv_pwr in bv_stat, the FIFOs and the credits. The gates of
       bv_ram_1r1w need no reset term (CE10). The bound checkers start at
       the second edge after reset, so the first cycle after release is
       checked only through the results compared with the model.
     - none
     - None needed.
     - ``test_reset_under_load`` (an APB access and requests held over the
       reset), ``test_top_pfc`` (``reset_in_xoff``)
   * - CE15
     - bv_pwr, bv_csr and bv_pfc each keep a flag that is low from reset to
       the first edge after release. The three have the same input, clock
       and reset, so they are equal in every cycle after the first edge in
       reset. This is duplication and not a defect, and it lets bv_csr and
       bv_pfc be laid out alone without an extra port. Since ``rst_n`` itself
       is a term of the enables, a flag only adds the first cycle after
       release to the forced cycles, and no register was found that needs
       it.
     - low
     - None at the review. The flags of bv_csr and bv_pfc were later removed,
       and both units take ``pwr_force`` from bv_pwr, so the block keeps one
       such flag.
     - reading only
   * - CE16
     - Every gate of these units opens while ``CTRL.CG_FORCE`` is set,
       through ``force_on`` in bv_csr and bv_pfc, through the enables of
       bv_pwr in bv_stat, the FIFOs and the credits, and through
       ``gate_force`` in bv_ram_1r1w. The outputs are compared between a
       run with the bit set and one with it clear, on the default build with
       one seed. No test set or cleared the bit during traffic.
     - low
     - A test was added that sets and clears the bit at random during
       traffic, commits and PFC changes, on the default and all-minimum
       builds.
     - ``test_cg_force``, ``test_cg_toggle``
   * - CE17
     - Two chip inputs reach gate enables inside the units besides the
       request and output handshakes of bv_top. ``psel`` reaches the access
       gate of bv_csr through the capture, and ``pfc_ready`` reaches the
       state and timer gates of bv_pfc through the take. An enable must
       settle before the clock edge reaches its gate, and these paths have
       not been timed, because the gated bv_csr and bv_pfc have not been
       synthesized.
     - low
     - None needed. The clock-gated default build was synthesized with the
       enable of every gate timed as a clock gating check (worst setup slack
       +903.8 ps at WC), and bv_pfc was laid out alone with ``pfc_ready`` an
       input under the port budget (+463.1 ps WC setup).The layout of bv_csr, which
       times ``psel`` to its access gate, had not finished, so that path is
       timed in the synthesis of the whole block only.
     - ``make synth``, ``make pnr`` (``pnr-pfc``)
   * - CE18
     - The Clock gating document gave the reset term of the enables inside
       the units as a flag only, although bv_csr and bv_pfc also take
       ``rst_n``. Its bv_pfc table read as if ``X`` had to be set together
       with the other terms, and it spoke of two terms added by bv_stat
       where the bank control gate adds five.
     - low
     - Corrected under Enables inside the units.
     - this review
   * - CE19
     - In idle runs of 4,000 cycles with a configuration of lossless groups
       and PFC applied, no requests and an APB read of a random statistic or
       error counter every 500 cycles, a gate of these units was open only
       in the cycles of a read, 28 cycles in the all-minimum build and 30 in
       the default build. A statistics read held the bank control and the
       accumulator of its entry open for three cycles, because both follow
       ``csr_stat_req`` until the acknowledge, and the read register and the
       written word for one cycle each. The gates that stay open while a
       unit holds state without traffic are those of CE6, CE7, CE8 and CE12.
     - none
     - None needed.
     - ``python3 dv/power/run.py --load 0 --cycles 4000 --stat-every 500``
       with ``--build min`` and ``--build default``

For this review, ``make elab`` was run on the three builds, and the following
tests were run with their bound checkers on the RTL as reviewed. All of them
passed. ``test_apb_map``, ``test_statistics``, ``test_reset_under_load``,
``test_random_lossy`` and ``test_top_accounting`` (``reasons_and_errors``) ran
on the default and all-minimum builds, and ``test_random_commits``, the seven
tests of ``test_top_pfc`` and ``test_cg_force`` on the default build. The
other tests of the suite were not run for it.
