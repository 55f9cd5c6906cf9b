Clock gating
============

Most of the dynamic power of the engine goes into its clock tree, so a register
group is clocked only in a cycle where an event can land on it. Each gated group
sits behind its own ``bv_clk_gate``. bv_pwr forms the enables from signals that
are registers or a short decode of registers, and from the request and output
handshakes at the ports of bv_top. It never uses a result of the commit logic. The registers of a group keep their own load condition, so an
enable only has to be high in every cycle where that condition is true. An
extra enabled cycle costs power and nothing else.

``CTRL.CG_FORCE`` (``cfg_cg_force``) sets every enable, and the engine must then
behave exactly as it does with the gates working.

Clock gate
----------

``bv_clk_gate`` latches ``en | test_en`` while ``clk`` is low and drives
``gclk = clk & latch``. With ``BV_ASAP7`` defined it is the PDK's integrated
clock gate ``ICGx1_ASAP7_75t_R``. A flop on ``gclk`` samples data launched from
``clk`` at the same edge, and Verilator orders this correctly. The engine has no
scan chain, so every instance ties ``test_en`` low.

The enable must settle before the rising edge reaches the gate, which is earlier
than the edge at the flops behind it. For this reason no enable depends on an S3
compare, a counter merge or the LFSR compare.

bv_pwr
------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Source or use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock, synchronized active-low reset
   * - ``cfg_cg_force``
     - in
     - 1
     - bv_csr, ``CTRL.CG_FORCE``
   * - ``csr_commit``
     - in
     - 1
     - bv_csr
   * - ``csr_stat_req``, ``csr_stat_index``
     - in
     - 1, ``STAT_IDX_W``
     - bv_csr
   * - ``top_enq_accept``, ``top_rel_accept``
     - in
     - 2
     - bv_lanes (``lanes_enq_accept``, ``lanes_rel_accept``), a request lane
       takes a request (valid and ready)
   * - ``top_enq_ready``, ``top_rel_ready``
     - in
     - 2
     - bv_lanes (``lanes_enq_ready``, ``lanes_rel_ready``), the registered
       request readies
   * - ``top_vrd_taken``, ``top_rsp_taken``
     - in
     - 2
     - bv_lanes (``lanes_vrd_taken``, ``lanes_rsp_taken``), a verdict or
       response leaves its FIFO
   * - ``top_enq_valid_s0``, ``top_rel_valid_s0``
     - in
     - 2
     - bv_lanes (``lanes_enq_valid_s0``, ``lanes_rel_valid_s0``), the S0 valids
   * - ``adm_enq_valid_s1``, ``adm_rel_valid_s1``, ``adm_enq_valid_s2``,
       ``adm_rel_valid_s2``
     - in
     - 2
     - bv_adm, the lane valids at S1 and S2
   * - ``adm_vrd_valid_s3``
     - in
     - 2
     - bv_adm, every accepted enqueue
   * - ``adm_drop_queue_s3``, ``adm_hovf_group_s3``
     - in
     - ``2*QIDX_W``, ``2*GIDX_W``
     - bv_adm, the queue and group registers of the enqueue lanes at S3
   * - ``adm_rel_group_s3``
     - in
     - ``2*GIDX_W``
     - bv_adm, the group registers of the release lanes at S3
   * - ``adm_rel_valid_s3``, ``adm_rel_ect_s3``, ``adm_rel_ecn_en_s3``,
       ``adm_rel_ewma_en_s3``
     - in
     - 2
     - bv_adm
   * - ``adm_rel_queue_s3``
     - in
     - ``2*QIDX_W``
     - bv_adm
   * - ``ecn_mark_queue_s5``
     - in
     - ``2*QIDX_W``
     - bv_ecn
   * - ``pfc_xoff``
     - in
     - ``NG``
     - bv_pfc, the registered XOFF states
   * - ``pwr_*_en``
     - out
     -
     - the enables below

Enables
~~~~~~~

Every enable is also high while ``cfg_cg_force`` is set, and from reset up to
the first edge after its release. The flops behind the gates clear
asynchronously, but a simulation in which ``rst_n`` starts low sees no reset
edge, and the running clock then applies the reset. The reset term takes
``rst_n`` itself as well as a flag of bv_pwr that rises at the first edge after
the release, because the flag starts at a random value too.

.. list-table::
   :header-rows: 1

   * - Enable
     - Width
     - Gated group
     - High in a cycle where
   * - ``pwr_curve_pend_en``
     - 1
     - bv_ecn pending curve copy
     - ``csr_commit`` is high
   * - ``pwr_curve_batch_en``
     - 1
     - bv_ecn batch curve copy
     - ``csr_commit`` was high two cycles earlier
   * - ``pwr_ewma_en``
     - ``NQ``
     - EWMA of queue ``q``
     - a release lane at S3 is valid, has ``EWMA_EN`` and names ``q``
   * - ``pwr_rel_s4_en``
     - 2
     - S4 stage of release lane ``l`` (valid, compare flag, error, tag,
       queue)
     - lane ``l`` is valid at S3 or at S4
   * - ``pwr_rel_s5_en``
     - 2
     - S5 stage of lane ``l``
     - lane ``l`` is valid at S4 or at S5
   * - ``pwr_curve_s4_en``
     - 2
     - curve offset, start and slope of lane ``l``
     - lane ``l`` is valid at S3 with ``ect`` and ``ECN_EN``
   * - ``pwr_curve_s5_en``
     - 2
     - probability of lane ``l``
     - the same, one cycle later
   * - ``pwr_lfsr_en``
     - 2
     - LFSR of lane ``l``
     - the same, two cycles later
   * - ``pwr_stat_acc_en``
     - ``NUM_STAT``
     - accumulator of entry ``e``
     - an enqueue lane at S3 names the entry's queue (drops) or group
       (headroom overflows), a compare candidate at S5 names the entry's
       queue (marks), ``pfc_xoff`` of the entry's group is set (XOFF cycles),
       or ``csr_stat_req`` is high with ``csr_stat_index = e``
   * - ``pwr_stat_bank_en``
     - 1
     - bv_stat bank and its control
     - ``csr_stat_req`` is high
   * - ``pwr_force``
     - 1
     - entries, head and pointers of the bv_lanes FIFOs and every gate of
       bv_csr and bv_pfc, each beside the terms the unit forms itself (see
       Enables inside the units)
     - only the force and reset terms apply
   * - ``pwr_enq_s0_en``, ``pwr_rel_s0_en``
     - 2
     - S0 payload of request lane ``l``
     - lane ``l`` accepts a request
   * - ``pwr_enq_credit_en``, ``pwr_rel_credit_en``
     - 2
     - credit count and request ready of lane ``l``
     - lane ``l`` accepts a request, its output FIFO hands one on, or its
       ready is low
   * - ``pwr_enq_s1_en``, ``pwr_rel_s1_en``
     - 2
     - S1 registers and counter prefetch of lane ``l``
     - lane ``l`` is valid at S0
   * - ``pwr_enq_s2_en``, ``pwr_rel_s2_en``
     - 2
     - S2 registers of lane ``l``, and the S2 depth of a release lane
     - lane ``l`` is valid at S1
   * - ``pwr_enq_s3_en``, ``pwr_rel_s3_en``
     - 2
     - S3 registers of lane ``l``, and the S3 depths of a release lane
     - lane ``l`` is valid at S2
   * - ``pwr_batch_s1_en``, ``pwr_batch_s2_en``, ``pwr_batch_s3_en``
     - 1
     - registers shared by the lanes of a batch at S1, S2 and S3 (pool rooms,
       pair terms, EWMA weight)
     - any of the four lanes is valid in the stage before
   * - ``pwr_group_en``
     - ``NG``
     - ``GR``, ``GS`` and ``GH`` of group ``g``
     - a lane at S3 is valid and its group register holds ``g``
   * - ``pwr_queue_en``
     - ``NQ``
     - ``QR`` and ``QS`` of queue ``q``
     - a lane at S3 is valid and its queue register holds ``q``
   * - ``pwr_in_total_en``, ``pwr_out_total_en``
     - ``NP``
     - ingress or egress total of port ``p``
     - ``pwr_group_en`` or ``pwr_queue_en`` of one of the port's own groups or
       queues is high
   * - ``pwr_pool_en``
     - 1
     - ``US``, the egress shared use and ``UH``
     - any lane at S3 is valid

A compare candidate is a valid release with ``ect`` and ``ECN_EN``. It leaves
out the error code, whose count check is the latest compare of the commit logic,
so the curve and LFSR enables can be high for a release that is answered with an
error. For the same reason an accumulator of drops is enabled by any enqueue of
its queue, an accumulator of headroom overflows by any enqueue of its group, and
an accumulator of marks by any compare candidate of its queue.

The counter sets are enabled by the lanes of the batch at S3, which are the
update slots of S4. The group and queue registers of a lane load for every valid
lane, so an enable waits neither for the verdict nor for the count check. A
dropped enqueue, a release answered with an error and a malformed request (whose
indices decode to zero) only add enabled cycles. A port total is enabled with
any set of its own port, because group ``g`` and queue ``q`` belong to port
``g / NUM_PRIOS`` and ``q / NUM_PRIOS``.

Every input except the accepts and transfers of bv_lanes is a register: the
S1, S2 and S3 outputs of bv_adm, ``csr_commit``, ``csr_stat_req``,
``csr_stat_index`` and ``cfg_cg_force`` of bv_csr, the S0 valids and readies of
bv_lanes, ``pfc_xoff`` and ``ecn_mark_queue_s5`` (the S5 queue register of
bv_ecn). An accept is a request valid at a chip input ANDed with the registered
ready, and a transfer is an output ready ANDed with the FIFO's head valid. They
are the load conditions of the S0 and credit registers, and they reach the gate
through one AND gate after the input delay. The drop queue and overflow group
of an enqueue that is neither dropped nor overflowed do not matter, because the
enable then only has extra cycles. bv_pwr keeps its own copies of the release
lane valids and compare candidates at S4 and S5, and of the two-cycle commit
delay.

Enables inside the units
------------------------

bv_pwr forms every enable that follows the traffic of another unit. An enable
that follows only a unit's own registers, or a short decode of its own inputs,
is formed inside that unit and ORed there with the force and reset terms.
bv_csr, bv_pfc and the FIFOs of bv_lanes take both terms as ``pwr_force`` from
bv_pwr, so the flag of bv_pwr is the only reset flag behind the clock enables
of the block. bv_csr holds ``cfg_cg_force`` and passes it to bv_pwr. bv_stat
takes ``cfg_cg_force`` as an input and passes it to the gates inside its bank,
which need no reset term, and its other gates receive enables from bv_pwr,
which already carry both terms.

Enable terms inside bv_csr
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write or read term is the registered decode of the access in its access
cycle, without ``psel`` and ``penable``. A master that holds the access phase
longer only adds enabled cycles. The error flags of bv_adm arrive as bare valid
bits with no index, so their OR counts as a decode of bv_csr's own inputs.

.. list-table::
   :header-rows: 1

   * - Gate
     - Enable
   * - captured access and statistics request
     - an access is captured (idle, ``psel`` and ``stat_init_done`` high), or
       ``stat_csr_ack`` is high
   * - shadow register, ``CTRL``, ``IRQ_ENABLE``
     - a write to its own address is in its access cycle
   * - active set
     - a write to ``COMMIT`` with bit 0 set and strobed is in its access cycle
   * - ``IRQ_STATUS``
     - a write to it is in its access cycle, or ``adm_hovf_valid_s3``,
       ``adm_relerr_valid_s3`` or ``adm_malformed_s3`` has a bit set
   * - error event stage
     - one of the same flags has a bit set, or the stage holds an event
   * - error counter
     - the event stage holds an event for it, or a read of the counter is in
       its access cycle

Enable terms inside bv_pfc
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Gate
     - Enable
   * - ``X`` and ``P`` of group ``g``
     - ``X`` is set, or the group is eligible and ``GS`` or ``GH`` is not
       zero, or ``P`` is set with ``pfc_ready[p]`` high (a take)
   * - refresh timer of group ``g``
     - ``X`` is set, and a take or ``R != 0``

An empty group cannot set XOFF, because the set term needs ``GS`` or ``GH``
above zero, and a group out of XOFF with nothing pending has nothing to clear.
A non-empty eligible group can reach its threshold in any cycle, because ``F``
moves with the traffic of every other group, so its state gate stays open for
as long as it holds cells. A timer at zero that waits for its take is not
clocked.

Enable terms inside bv_stat
~~~~~~~~~~~~~~~~~~~~~~~~~~~

bv_pwr does not see the flush pointer, the accumulators or the bank pipeline,
so bv_stat adds terms from its own registers to the enables it receives.

.. list-table::
   :header-rows: 1

   * - Gate
     - Enable
   * - accumulator ``e``
     - ``pwr_stat_acc_en[e]``, or the flush pointer is at ``e`` and the
       accumulator requests a flush
   * - bank control
     - ``pwr_stat_bank_en``, the reset sweep, the entry under the flush pointer
       requests a flush, or a write-back, forward or acknowledge is pending

The flush term of the bank gate is the same pointer select that issues the
flush, so it comes from registers only.

Enable terms inside bv_ram_1r1w
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An array of at most 4,096 bits is built from flops. Each word sits behind its
own gate, so a write clocks only the word it lands on. A larger array is a
plain behavioural array on ``clk``, to be replaced by a RAM macro that the
integrator supplies (the delivered flow has none and stops at it), and only
its read register is gated.

.. list-table::
   :header-rows: 1

   * - Gate
     - Enable
   * - word ``w`` (flop build only)
     - ``gate_force``, or ``wr_en`` with ``wr_addr = w``
   * - read register
     - ``gate_force``, or ``rd_en``

bv_stat drives ``gate_force`` from ``cfg_cg_force``, and ``wr_en`` and
``wr_addr`` from the valid and index registers of its write-back stage, which
also walk the reset sweep. The words and the read register have no reset, so the
wrapper needs no reset term.

Enable terms inside bv_fifo
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write pointer and the head are registers of bv_fifo, so the FIFO forms its
own enables and takes ``pwr_force`` from bv_pwr. Every entry behind the head has
its own gate.

.. list-table::
   :header-rows: 1

   * - Gate
     - Enable
   * - entry ``e``
     - ``pwr_force``, or ``wr_en`` while the write pointer is at ``e``
   * - head, pointers and count
     - ``pwr_force``, ``wr_en``, ``rd_en``, or an entry is stored behind an
       empty head

The entry enable leaves out the bypass into the head, which depends on
``rd_en``, so a bypassed write also opens the entry under the pointer. The
writes are ``adm_vrd_valid_s3`` and ``ecn_rsp_valid_s5``, both registers, and
``rd_en`` is the output transfer of the lane.

Gated register groups
---------------------

The flop counts come from the elaborated netlist, as described under
Measurement. A dash marks a group that a build does not have.

.. list-table::
   :header-rows: 1

   * - Group
     - Gate instance
     - Gates
     - Flops per gate, formal, min, default, max
   * - EWMA of a queue
     - ``u_ecn.g_queue[q].u_ewma_gate``
     - ``NQ``
     - 16, 23, 25, 27
   * - S4 stage of a release lane
     - ``u_ecn.g_lane[l].u_s4_gate``
     - 2
     - 22, 22, 25, 26
   * - S5 stage of a release lane
     - ``u_ecn.g_lane[l].u_s5_gate``
     - 2
     - 22, 22, 25, 26
   * - curve S4 registers of a lane
     - ``u_ecn.g_lane[l].u_curve.u_s4_gate``
     - 2
     - 34, 41, 43, 45
   * - probability of a lane
     - ``u_ecn.g_lane[l].u_curve.u_s5_gate``
     - 2
     - 16, 16, 16, 16
   * - LFSR of a lane
     - ``u_ecn.g_lane[l].u_lfsr.u_gate``
     - 2
     - 16, 16, 16, 16
   * - pending curve copy
     - ``u_ecn.u_pend_gate``
     - 1
     - 568, 708, 748, 788
   * - batch curve copy
     - ``u_ecn.u_batch_gate``
     - 1
     - 568, 708, 748, 788
   * - statistics accumulator
     - ``u_stat.g_entry[e].u_acc_gate``
     - ``NUM_STAT``
     - 7, 7, 10, 11
   * - bank control
     - ``u_stat.u_bank_gate``
     - 1
     - 80, 80, 86, 88
   * - bank word
     - ``u_stat.u_bank.g_flops.g_word[w].u_gate``
     - ``NUM_STAT``, flop build
     - 32, 32, 32, --
   * - bank read register
     - ``u_stat.u_bank.u_rd_gate``
     - 1
     - 32, 32, 32, 32
   * - XOFF state and pending of a group
     - ``u_pfc.g_port[p].g_prio[i].u_state_gate``
     - ``NG``
     - 2, 2, 2, 2
   * - refresh timer of a group
     - ``u_pfc.g_port[p].g_prio[i].u_timer_gate``
     - ``NG``
     - 16, 16, 16, 16
   * - captured access and statistics request
     - ``u_csr.u_access_gate``
     - 1
     - 71, 71, 74, 75
   * - ``CTRL``
     - ``u_csr.u_ctrl.u_gate``
     - 1
     - 1, 1, 1, 1
   * - ``IRQ_ENABLE``, ``IRQ_STATUS``
     - ``u_csr.u_irq_enable.u_gate``, ``u_csr.u_irq_status.u_gate``
     - 2
     - 3, 3, 3, 3
   * - error event stage
     - ``u_csr.u_event.u_gate``
     - 1
     - 8, 8, 8, 8
   * - error counter
     - ``u_csr.u_hovf_count.u_gate``, ``u_csr.u_relerr_count.u_gate``,
       ``u_csr.u_malformed_count.u_gate``
     - 3
     - 32, 32, 32, 32
   * - shadow ``SHARED_POOL_SIZE``, ``HDRM_POOL_SIZE``
     - ``u_csr.u_cfg.u_shared_size.u_gate``, ``u_csr.u_cfg.u_hdrm_size.u_gate``
     - 2
     - 6, 13, 15, 17
   * - shadow ``EWMA_WEIGHT``
     - ``u_csr.u_cfg.u_ewma_weight.u_gate``
     - 1
     - 4, 4, 4, 4
   * - shadow ``RESERVE``, ``HDRM_LIMIT`` and ``XON_OFFSET`` of a group
       profile
     - ``u_csr.u_cfg.g_gprof[j].u_reserve.u_gate``, ``u_hdrm_limit``,
       ``u_xon_offset``
     - 24
     - 6, 13, 15, 17
   * - shadow ``CTRL`` of a group profile
     - ``u_csr.u_cfg.g_gprof[j].u_ctrl.u_gate``
     - 8
     - 4, 4, 4, 4
   * - shadow ``RESERVE`` of a queue profile
     - ``u_csr.u_cfg.g_qprof[j].u_reserve.u_gate``
     - 8
     - 6, 13, 15, 17
   * - shadow ``CTRL`` of a queue profile
     - ``u_csr.u_cfg.g_qprof[j].u_ctrl.u_gate``
     - 8
     - 7, 7, 7, 7
   * - shadow breakpoint ``K`` of a curve
     - ``u_csr.u_cfg.g_curve[c].g_k[k].u_k.u_gate``
     - 20
     - 6, 13, 15, 17
   * - shadow ``P`` and ``SLOPE`` of a curve segment
     - ``u_csr.u_cfg.g_curve[c].g_seg[s].u_p.u_gate``, ``u_slope``
     - 32
     - 16 and 12 in every build
   * - shadow ``GSEL``, ``QSEL`` of a port
     - ``u_csr.u_cfg.g_port[p].u_gsel.u_gate``, ``u_qsel``
     - ``2*NP``
     - 6, 12, 24, 24
   * - shadow ``PFC_CTRL``, ``PFC_QUANTA``, ``PFC_REFRESH`` of a port
     - ``u_csr.u_cfg.g_port[p].u_pfc_ctrl.u_gate``, ``u_pfc_quanta``,
       ``u_pfc_refresh``
     - ``3*NP``
     - 1, 16 and 16 in every build
   * - active set
     - ``u_csr.u_cfg.u_active_gate``
     - 1
     - 954, 1299, 1674, 2106
   * - S0 payload of an enqueue lane
     - ``u_lanes.g_enq[l].u_lane.u_s0_gate``
     - 2
     - 34, 34, 34, 34
   * - S0 payload of a release lane
     - ``u_lanes.g_rel[l].u_lane.u_s0_gate``
     - 2
     - 35, 35, 35, 35
   * - credit count and ready of an enqueue lane
     - ``u_lanes.g_enq[l].u_lane.u_credit.u_gate``
     - 2
     - 4, 4, 4, 4
   * - credit count and ready of a release lane
     - ``u_lanes.g_rel[l].u_lane.u_credit.u_gate``
     - 2
     - 5, 5, 5, 5
   * - verdict FIFO entry
     - ``u_lanes.g_enq[l].u_lane.u_fifo.g_slot[e].u_gate``
     - 10
     - 20, 20, 20, 20
   * - verdict FIFO head, pointers and count
     - ``u_lanes.g_enq[l].u_lane.u_fifo.u_ctrl_gate``
     - 2
     - 30, 30, 30, 30
   * - response FIFO entry
     - ``u_lanes.g_rel[l].u_lane.u_fifo.g_slot[e].u_gate``
     - 14
     - 19, 19, 19, 19
   * - response FIFO head, pointers and count
     - ``u_lanes.g_rel[l].u_lane.u_fifo.u_ctrl_gate``
     - 2
     - 29, 29, 29, 29
   * - S1 of an enqueue lane
     - ``u_commit.u_adm.u_operands.g_enq1[l].u_gate``
     - 2
     - 54, 75, 89, 99
   * - S1 of a release lane
     - ``u_commit.u_adm.u_operands.g_rel1[l].u_gate``
     - 2
     - 34, 34, 42, 46
   * - counter prefetch of an enqueue lane
     - ``u_commit.u_acct.g_prefetch[l].u_enq_gate``
     - 2
     - 30, 65, 75, 85
   * - counter prefetch of a release lane
     - ``u_commit.u_acct.g_prefetch[l].u_rel_gate``
     - 2
     - 30, 65, 75, 85
   * - S1 batch registers
     - ``u_commit.u_adm.u_operands.u_s1_batch_gate``
     - 1
     - 30, 36, 40, 44
   * - S2 of an enqueue lane
     - ``u_commit.u_adm.u_operands.g_enq2[l].u_gate``
     - 2
     - 103, 103, 111, 115
   * - S2 of a release lane
     - ``u_commit.u_adm.u_operands.g_rel2[l].u_gate``
     - 2
     - 107, 107, 115, 119
   * - S2 depth of a release lane
     - ``u_commit.u_acct.g_depth2[l].u_gate``
     - 2
     - 6, 13, 15, 17
   * - S2 batch registers
     - ``u_commit.u_adm.u_operands.u_s2_batch_gate``
     - 1
     - 48, 48, 48, 48
   * - S3 of an enqueue lane
     - ``u_commit.u_adm.g_enq3[l].u_gate``
     - 2
     - 61, 61, 69, 73
   * - S3 of a release lane
     - ``u_commit.u_adm.g_rel3[l].u_gate``
     - 2
     - 65, 65, 73, 77
   * - S3 depths of a release lane
     - ``u_commit.u_acct.g_depth3[l].u_gate``
     - 2
     - 12, 26, 30, 34
   * - S3 batch register (EWMA weight)
     - ``u_commit.u_adm.u_s3_batch_gate``
     - 1
     - 4, 4, 4, 4
   * - counter set of a group
     - ``u_commit.u_acct.g_group[g].u_gate``
     - ``NG``
     - 18, 39, 45, 51
   * - counter set of a queue
     - ``u_commit.u_acct.g_queue[q].u_gate``
     - ``NQ``
     - 12, 26, 30, 34
   * - ingress total of a port
     - ``u_commit.u_acct.g_port[p].u_in_gate``
     - ``NP``
     - 6, 13, 15, 17
   * - egress total of a port
     - ``u_commit.u_acct.g_port[p].u_out_gate``
     - ``NP``
     - 6, 13, 15, 17
   * - pools
     - ``u_commit.u_acct.u_pool_gate``
     - 1
     - 18, 39, 45, 51

The builds have 2, 1, 4 and 8 ports, 4, 4, 32 and 64 groups and queues, and 16,
16, 128 and 256 statistics entries. The bank of the all-maximum build holds
8,192 bits in a plain array, for a RAM macro that the integrator supplies,
which the flop table lists but does not count.

The following registers stay on ``clk``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Flops
   * - bv_ecn
     - commit delay of the batch copy
     - 2
   * - bv_stat
     - sweep flag, flush pointer
     - ``1 + STAT_IDX_W``
   * - bv_csr
     - access state, commit pulse
     - 3
   * - bv_pwr
     - reset flag, commit delay, lane valids and compare candidates at S4 and
       S5
     - 11
   * - bv_lanes
     - S0 valid of each request lane
     - 4
   * - bv_commit
     - lane valids at S1 and S2, and at S3 the verdict and release valids,
       ``eff``, admit and the drop, overflow, count error and malformed flags
     - 28
   * - bv_rst_sync
     - synchronizer stages
     - 2

A valid or event flag loads in every cycle, because it has to fall at the edge
after its operation moves on. Behind a gate it would need the enable of its own
stage as well as that of the stage before, which would keep the gate of the
whole lane stage open for twice as many cycles to save one or two flops. The
reset synchronizer has to see every edge to release the reset.

The reset flag of bv_pwr drives the reset term and cannot sit behind the gates
it holds open. The flush pointer steps in every cycle without an APB read, and
the sweep flag opens the bank gate. The access state and the commit pulse of
bv_csr form the APB response path and are loaded in every access. bv_pfc keeps
no register on ``clk``, because the XOFF state and pending bits are behind the
state gates above.

Verification
------------

``bv_pwr_checker`` is bound once for each kind of group and checks every group
of that kind in every cycle from the second edge after reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked
   * - ``a_update_enabled``
     - in a cycle where the load condition of a group is true, its enable is
       high
   * - ``a_change_enabled``
     - a register of a group changes at an edge only if the enable was high in
       the cycle that ended at that edge
   * - ``c_gated``, ``c_enabled``
     - each group is seen with its enable low, and with an update and its
       enable high

.. list-table:: Bindings
   :header-rows: 1

   * - Instance
     - Bound in
     - Load condition
   * - ``u_pwr_force_checker``
     - bv_pwr
     - ``cfg_cg_force``, checked against every output
   * - ``u_pwr_pend_checker``, ``u_pwr_batch_checker``
     - bv_ecn
     - ``csr_commit``, ``commit_q2``
   * - ``u_pwr_ewma_checker``
     - bv_ecn
     - ``ewma_update``
   * - ``u_pwr_s4_checker``, ``u_pwr_s5_checker``
     - bv_ecn
     - lane valid in the stage before or in the stage itself
   * - ``u_pwr_curve_s4_checker``, ``u_pwr_curve_s5_checker``
     - bv_ecn
     - compare flag at S3, at S4
   * - ``u_pwr_lfsr_checker``
     - bv_ecn_lfsr
     - ``lfsr_advance``
   * - ``u_pwr_acc_checker``
     - bv_stat
     - ``acc_update``, a clear or an event
   * - ``u_pwr_bank_checker``
     - bv_stat
     - an issue, a write-back, a forward, an acknowledge or a bank write
   * - ``u_pwr_word_checker``
     - bv_stat_checker, flop build of the bank
     - ``bank_wr_en`` with ``bank_wr_addr = w``, decoded in the checker
   * - ``u_pwr_read_checker``
     - bv_stat
     - ``op_issue``, the read enable of the bank
   * - ``u_pwr_state_checker``
     - bv_pfc_checker
     - ``xoff`` differs from ``X``, a take, or ``X`` with ``R = 1``, formed
       from the ports
   * - ``u_pwr_timer_checker``
     - bv_pfc_checker
     - ``X`` with a take or ``R != 0``, formed from the ports
   * - ``u_pwr_reg_checker``
     - bv_csr_reg, every shadow, control, interrupt and error counter register
     - ``load``, which includes the APB handshake
   * - ``u_pwr_access_checker``
     - bv_csr
     - a capture or ``stat_csr_ack``
   * - ``u_pwr_active_checker``
     - bv_csr_cfg
     - ``commit_en``, which includes the APB handshake
   * - ``u_pwr_s0_checker``
     - bv_lane
     - ``accept``
   * - ``u_pwr_credit_checker``
     - bv_credit
     - an accept, a transfer or a low ready
   * - ``u_pwr_slot_checker``
     - bv_fifo
     - ``slot_wr``, a write into the entry
   * - ``u_pwr_ctrl_checker``
     - bv_fifo
     - a read, a store write, a store read or a bypass
   * - ``u_pwr_enq_s1_checker``, ``u_pwr_rel_s1_checker``,
       ``u_pwr_enq_s2_checker``, ``u_pwr_rel_s2_checker``
     - bv_adm_operands
     - lane valid in the stage before
   * - ``u_pwr_batch_s1_checker``, ``u_pwr_batch_s2_checker``
     - bv_adm_operands
     - any lane valid in the stage before
   * - ``u_pwr_enq_s3_checker``, ``u_pwr_rel_s3_checker``,
       ``u_pwr_batch_s3_checker``
     - bv_adm
     - lane valid at S2, any lane valid at S2
   * - ``u_pwr_enq_prefetch_checker``, ``u_pwr_rel_prefetch_checker``,
       ``u_pwr_depth_s2_checker``, ``u_pwr_depth_s3_checker``
     - bv_acct
     - lane valid at S0, S1 and S2
   * - ``u_pwr_group_res_checker``, ``u_pwr_group_sh_checker``,
       ``u_pwr_group_hr_checker``, ``u_pwr_queue_res_checker``,
       ``u_pwr_queue_sh_checker``
     - bv_acct
     - ``group_update``, ``queue_update``, an effective slot on the set
   * - ``u_pwr_in_total_checker``, ``u_pwr_out_total_checker``,
       ``u_pwr_pool_checker``
     - bv_acct
     - ``in_update``, ``out_update``, ``pool_update``

Every word of the bank in the flop build is compared, and
``bv_stat_checker`` also asserts that a word changes only at an edge that ends a
cycle with a bank write to it (``a_word_written``, in both builds of the bank).
The enable of a word gate and of the read gate is the write or read decode
itself, so for these the change check carries the weight. ``dv/power/run.py
--compare-force`` runs the same seed with ``CG_FORCE`` clear and set and
requires the same value on every output of bv_top in every cycle. Both runs are
also checked against the model. ``test_cg_toggle`` sets and clears
``CG_FORCE`` at random during traffic, commits and PFC changes and checks every
output against the model.

The checkers above cover the cycles that the tests reach. ``make formal``
(``bv_gate_hold``, described in Belvedere-TM formal verification, Clock gates)
proves at the formal size that in every reachable cycle each flop behind a
closed gate would keep its value if it were clocked.

The commit-path testbench (``dv/unit/commit``) compiles the same checker file
with bv_commit alone. There the testbench drives the enables, formed from its
own record of the lanes in the way bv_pwr forms them, with extra enabled cycles
at random and forced stretches mixed in.

Measurement
-----------

Flop table
~~~~~~~~~~

``dv/power/flops.py`` reads the design with Yosys (``read_slang``, ``proc``,
``flatten``, ``opt_clean``) and counts the bits of every flip-flop cell. A gate
is found by the nets of its four ports, and a flop belongs to the gate whose
``gclk`` drives its clock. A flop clocked by ``clk_core`` is always on, and a
flop on any other clock fails the tool. A gate whose ``clk`` is the ``gclk`` of
another gate is enabled only in a cycle where every enable up its chain is high,
and a gate on any other clock also fails the tool. bv_ram_1r1w builds an array
of at most 4,096 bits from one register per word, so the table lists every word
under its own gate. Any other array of that size counts as flops of the gate in
front of its clock, as the synthesis flow builds it from flops. A larger array
is a plain array, for a RAM macro that the integrator supplies, and is listed
(as ``RAM macro``) but not counted. The table also names the net to
read for each enable, the widest vector that carries it.

.. code-block:: text

   python3 dv/power/flops.py --build default --groups

Count in simulation
~~~~~~~~~~~~~~~~~~~

``dv/power/monitor.py`` samples every enable once per cycle, after the falling
edge, where the gate latches it. In that cycle a flop is enabled when the enable
of its gate is high, and a flop on ``clk_core`` is always enabled. The fraction
of a scope is its enabled flops over all its flops. The mean over the measured
cycles, the 99th percentile and the worst cycle are reported. A scope is a list
of units (instances below bv_top, or bv_top itself for its own registers).

``dv/power/run.py`` builds the table, takes the Verilator build of the top-level
tests (``bv_top`` with every checker of ``dv/sva``) and runs ``dv/power/load.py``.
The run applies a random configuration with marking, lossless groups and PFC
enabled, keeps every output ready and lets each of the four request lanes offer
a request with probability 0.1 in every cycle. After 2,000 cycles of warm-up it
counts 20,000 cycles, with one statistics read every 1,000 cycles, and then
drains the buffer. Every verdict, response and register read of the run is
checked against the reference model, and a run with a mismatch writes no
result.

The tool fails when the mean of the ``bv_top`` scope is above 15%. This scope
holds every flop of the block, so the flops of a unit without gates count as
enabled in every cycle. The tool also fails when the accepted enqueues per
lane and cycle differ from the offered load by more than five standard
deviations of a binomial count, because with every output ready no enqueue
lane is ever held off. ``--scope`` holds other scopes to the limit instead, and
``--worst-limit`` adds a limit on the worst cycle. The mean, the 99th percentile
and the worst cycle of every scope are printed and added to
``build/pwr/enabled_fraction.json``, one entry per build.

.. code-block:: text

   python3 dv/power/run.py --build default --compare-force

A unit that puts its registers behind ``bv_clk_gate`` needs no change to the
tools. The table picks up every gate, every unit is reported as a scope of its
own, and the ``bv_top`` scope covers them all.

The same measurement runs under ``make test`` from ``dv/tests/test_top_power.py``.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Checks
   * - ``test_enabled_fraction``
     - default, all-minimum, all-maximum
     - mean of the ``bv_top`` scope at most 15%, and the enqueue lanes
       carrying the offered load
   * - ``test_cg_force``
     - default
     - every output of bv_top equal in every cycle with ``CG_FORCE`` clear and
       set, both runs matching the model

The gated run of the default build is made once per pytest run and shared by
both tests.

Results
~~~~~~~

Seed 1, load 0.1 on every request lane, 20,000 measured cycles, measured by
``test_enabled_fraction`` in the ``make test`` step of the ``.ci/run`` that the
README reports, with every unit gated. ``python3 dv/power/run.py`` runs the
same measurement. The ``bv_top`` row holds every flop of the block. The 58
flops that stay on ``clk`` in the default build (28 in bv_commit, 11 in bv_pwr,
8 in bv_stat, 4 in bv_lanes, 3 in bv_csr, 2 in bv_ecn and the 2 of the reset
synchronizer) count as enabled in every cycle.

.. list-table::
   :header-rows: 1

   * - Build
     - Scope
     - Flops
     - Mean
     - 99th percentile
     - Worst cycle
   * - all-minimum
     - bv_ecn
     - 1,744
     - 1.59%
     - 7.57%
     - 13.42%
   * - all-minimum
     - bv_stat
     - 741
     - 1.26%
     - 4.45%
     - 22.00%
   * - all-minimum
     - bv_commit
     - 1,669
     - 13.21%
     - 36.07%
     - 55.48%
   * - all-minimum
     - bv_lanes
     - 744
     - 6.65%
     - 21.51%
     - 38.04%
   * - all-minimum
     - bv_csr
     - 2,783
     - 0.12%
     - 0.50%
     - 2.66%
   * - all-minimum
     - bv_pfc
     - 72
     - 3.48%
     - 8.33%
     - 30.56%
   * - all-minimum
     - bv_top
     - 7,766
     - 4.20%
     - 9.98%
     - 14.61%
   * - default
     - bv_ecn
     - 2,548
     - 0.88%
     - 4.00%
     - 6.67%
   * - default
     - bv_stat
     - 5,502
     - 0.23%
     - 0.87%
     - 2.84%
   * - default
     - bv_commit
     - 4,073
     - 6.26%
     - 17.28%
     - 25.19%
   * - default
     - bv_lanes
     - 744
     - 6.91%
     - 22.31%
     - 34.68%
   * - default
     - bv_csr
     - 3,536
     - 0.09%
     - 0.08%
     - 2.18%
   * - default
     - bv_pfc
     - 576
     - 1.37%
     - 3.47%
     - 4.17%
   * - default
     - bv_top
     - 16,992
     - 2.15%
     - 5.09%
     - 7.53%

With ``CG_FORCE`` set, every output of bv_top was the same in every cycle as
with the gates working, in all 22,451 cycles of the default run
(``test_cg_force``). The all-maximum build, measured in the same run, has
20,206 flops with a mean of 1.95%, a 99th percentile of 4.83% and a worst
cycle of 8.07% for the ``bv_top`` scope. Its 8,192-bit statistics bank, a
plain array for a RAM macro that the integrator supplies, is not counted.

Most enabled flops of bv_commit are lane stages, whose gates are open in about
one cycle of ten at this load. The all-minimum build has only four groups and
queues and one port, so its counter sets and port totals are enabled far more
often than in the default build, which puts bv_commit at 13.21% there. The
worst cycle of bv_stat fell from 77.31% to 2.84% in the default build and from
88.72% to 22.00% in the all-minimum build once a bank write clocked only the
word it lands on.
