Belvedere-TM microarchitecture
==============================

The engine is one clock domain (``clk_core``) with a synchronized active-low
reset. Accepted operations flow through a fixed pipeline that never stalls, so
the distance from acceptance to commit is constant and the ordering model of
the interface specification holds under any backpressure.

.. code-block:: text

            enq0/1   rel0/1                                    APB
              |        |                                        |
         +----v--------v----+      config      +----------------v---+
         | bv_lanes S0 regs |<-----------------+      bv_csr        |
         +----+--------+----+                  +--+------^------^---+
              |        |                          |      |      |
         +----v--------v----+  deltas  +----------v-+    |      |
         |     bv_adm       +--------->+  bv_acct   +----+      |
         | S1 S2 S3 commit  +<---------+  counters  |           |
         +--+----------+----+  values  +--+------+--+           |
            |          |                  |      |              |
       verdict FIFOs   |             +----v--+ +-v------+  +----+----+
            |          +------------>+bv_ecn | |bv_pfc  +->+ bv_stat |
         vrd0/1                      | S4-S6 | |XOFF,   |  |  bank   |
                                     +---+---+ |timers  |  +----^----+
                                         |     +---+----+       |
                                  response FIFOs   |  pfc[p]    |
                                      rsp0/1       +------------+
                                                   (events from adm, ecn, pfc)

Units
-----

bv_top holds the reset synchronizer, the packing of the request and output
ports and one instance of each unit. ``make pnr`` lays out bv_lanes, bv_adm,
bv_acct, bv_ecn, bv_pfc, bv_stat, bv_pwr and bv_csr, each as a block of its
own.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``u_rst_sync``
     - ``bv_rst_sync``
     - reset synchronizer
   * - ``u_lanes``
     - ``bv_lanes``
     - the four request lanes: ``g_enq[0..1].u_lane`` and
       ``g_rel[0..1].u_lane``, each a ``bv_lane``
   * - ``u_commit``
     - ``bv_commit``
     - ``u_adm`` (``bv_adm``, S1 to S3) and ``u_acct`` (``bv_acct``,
       counters)
   * - ``u_ecn``
     - ``bv_ecn``
     - EWMA, curves and marking, S4 to S6
   * - ``u_pfc``
     - ``bv_pfc``
     - XOFF states and PFC timers
   * - ``u_stat``
     - ``bv_stat``
     - statistics bank
   * - ``u_pwr``
     - ``bv_pwr``
     - clock enables
   * - ``u_csr``
     - ``bv_csr``
     - APB registers and configuration sets

bv_lanes takes ``clk`` and ``rst_n`` from bv_top, and its buses pack lane ``i``
at ``[i*W +: W]`` like every other unit.

.. list-table:: bv_lanes ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - From, to
   * - ``clk``, ``rst_n``
     - in
     - 1
     - ``clk_core`` and the synchronized reset
   * - ``top_enq_valid``, ``top_rel_valid``, ``top_rel_ect``,
       ``top_vrd_ready``, ``top_rsp_ready``
     - in
     - 2
     - request and output ports, packed by bv_top
   * - ``top_enq_in_port``, ``top_enq_prio``, ``top_enq_out_port``,
       ``top_enq_queue`` and the same for ``top_rel_``
     - in
     - ``2*3``
     - request ports
   * - ``top_enq_len``, ``top_rel_len``
     - in
     - ``2*6``
     - request ports
   * - ``top_enq_tag``, ``top_rel_tag``
     - in
     - ``2*16``
     - request ports
   * - ``adm_vrd_valid_s3``, ``adm_vrd_admit_s3``, ``adm_vrd_reason_s3``,
       ``adm_vrd_tag_s3``
     - in
     - as listed under bv_adm outputs
     - verdict FIFO writes
   * - ``ecn_rsp_valid_s5``, ``ecn_rsp_mark_s5``, ``ecn_rsp_error_s5``,
       ``ecn_rsp_tag_s5``
     - in
     - as listed under Other units
     - response FIFO writes
   * - ``stat_init_done``
     - in
     - 1
     - every lane credit
   * - ``pwr_force``
     - in
     - 1
     - every FIFO gate
   * - ``pwr_enq_s0_en``, ``pwr_rel_s0_en``, ``pwr_enq_credit_en``,
       ``pwr_rel_credit_en``
     - in
     - 2
     - S0 payload and credit gates of each lane
   * - ``lanes_enq_ready``, ``lanes_rel_ready``
     - out
     - 2
     - request ready ports
   * - ``lanes_enq_accept``, ``lanes_rel_accept``, ``lanes_vrd_taken``,
       ``lanes_rsp_taken``
     - out
     - 2
     - bv_pwr, the accepts and the output transfers of each lane
   * - ``lanes_enq_*_s0``, ``lanes_rel_*_s0``
     - out
     - as listed under bv_lanes to bv_adm
     - bv_commit, bv_pwr (valids only)
   * - ``lanes_vrd_valid``, ``lanes_rsp_valid``
     - out
     - 2
     - verdict and response valid ports
   * - ``lanes_vrd_data``
     - out
     - ``2*20``
     - verdict ports, ``{tag, admit, reason}`` of each lane
   * - ``lanes_rsp_data``
     - out
     - ``2*19``
     - response ports, ``{tag, mark, error}`` of each lane

.. list-table:: bv_lane ports, parameters ``REQ_W``, ``OUT_W`` and ``DEPTH``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Notes
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``s0_gate_en``, ``credit_gate_en``
     - in
     - 1
     - enables of the S0 payload gate and of the credit gate
   * - ``gate_force``
     - in
     - 1
     - opens every gate of the FIFO
   * - ``init_done``
     - in
     - 1
     - holds the ready low until it is high
   * - ``in_valid``, ``in_data``
     - in
     - 1, ``REQ_W``
     - the request
   * - ``in_ready``, ``accept``
     - out
     - 1
     - the registered ready, and valid and ready together
   * - ``valid_s0``, ``data_s0``
     - out
     - 1, ``REQ_W``
     - the S0 register, loaded at an accept
   * - ``out_wr_en``, ``out_wr_data``
     - in
     - 1, ``OUT_W``
     - FIFO write
   * - ``out_valid``, ``out_data``
     - out
     - 1, ``OUT_W``
     - the FIFO head
   * - ``out_ready``, ``taken``
     - in, out
     - 1
     - output ready, and valid and ready together

Pipeline
--------

An operation accepted at edge ``n`` is loaded into its lane's S0 register at
that edge. A signal with the suffix ``_sN`` is valid in cycle ``n + N`` for
batch ``n``, whether it is the stage's register or logic computed from it.

.. list-table::
   :header-rows: 1

   * - Register
     - Enqueue lanes
     - Release lanes
   * - S0
     - input register (bv_lanes)
     - input register (bv_lanes)
   * - S1
     - decode, range check, committed set read, counter prefetch
     - same
   * - S2
     - forwarding of older batches, compare operands, lane 1 cases
     - same
   * - S3
     - verdicts and counter deltas
     - return deltas and the count check
   * - S4
     - verdict in the FIFO head, counters updated
     - counters updated, depth sample, EWMA read and update, curve segment
   * - S5
     -
     - curve shift-add and saturation
   * - S6
     -
     - LFSR compare and mark, response in the FIFO head

The commit logic of batch ``n`` works in cycle ``n + 2``. The counter registers
then hold every batch up to ``n - 2``, and the deltas of batch ``n - 1`` sit in
the S3 registers, so each compare takes the counter and the delta as operands.
Lane 1 is computed for every case of lane 0's split and selected at the end.
The deltas are added in S4, where up to four updates on one counter merge.

Index encoding
--------------

Inside the RTL, group ``g = in_port * NUM_PRIOS + prio`` and queue
``q = out_port * NUM_PRIOS + queue`` are dense. Register addresses use a fixed
stride of 8 per port, and bv_csr maps between the two.

Unit interfaces
---------------

Buses pack lane or index ``i`` at ``[i*W +: W]``. ``NG``, ``NQ`` and ``NP`` are
``NUM_GROUPS``, ``NUM_QUEUES`` and ``NUM_PORTS``. All widths come from
``bv_defs.vh`` and ``bv_widths.vh``.

.. list-table:: Active configuration, bv_csr to every unit
   :header-rows: 1

   * - Signal
     - Width
     - Notes
   * - ``cfg_shared_size``, ``cfg_hdrm_size``
     - ``CNT_W``
     -
   * - ``cfg_ewma_weight``
     - 4
     - already limited to 10
   * - ``cfg_cg_force``
     - 1
     - not shadowed, read by bv_pwr and bv_stat only; the other units take
       ``pwr_force`` from bv_pwr
   * - ``cfg_gprof_reserve``, ``cfg_gprof_hdrm_limit``, ``cfg_gprof_xon_offset``
     - ``8*CNT_W``
     -
   * - ``cfg_gprof_alpha``
     - ``8*3``
     -
   * - ``cfg_gprof_lossless``
     - 8
     -
   * - ``cfg_qprof_reserve``
     - ``8*CNT_W``
     -
   * - ``cfg_qprof_alpha``
     - ``8*3``
     -
   * - ``cfg_qprof_ecn_en``, ``cfg_qprof_ewma_en``
     - 8
     -
   * - ``cfg_qprof_curve``
     - ``8*2``
     -
   * - ``cfg_gsel``, ``cfg_qsel``
     - ``NG*3``
     - dense index
   * - ``cfg_curve_k``
     - ``4*5*CNT_W``
     - curve ``c``, breakpoint ``k`` at index ``5c + k``
   * - ``cfg_curve_p``
     - ``4*4*16``
     - index ``4c + i``
   * - ``cfg_curve_slope``
     - ``4*4*12``
     - index ``4c + i``, term 0 in ``[5:0]``, term 1 in ``[11:6]``
   * - ``cfg_pfc_en``
     - ``NP``
     -
   * - ``cfg_pfc_quanta``, ``cfg_pfc_refresh``
     - ``NP*16``
     -
   * - ``csr_commit``
     - 1
     - high in the first cycle of a newly committed set

A unit that reads configuration after S1 keeps the fields it needs aligned with
its batch, by carrying them down the pipeline or by a copy loaded a fixed
number of cycles after ``csr_commit``.

.. list-table:: bv_lanes to bv_adm (S0 registers)
   :header-rows: 1

   * - Signal
     - Width
   * - ``lanes_enq_valid_s0``, ``lanes_rel_valid_s0``, ``lanes_rel_ect_s0``
     - 2
   * - ``lanes_enq_in_port_s0``, ``lanes_enq_prio_s0``,
       ``lanes_enq_out_port_s0``, ``lanes_enq_queue_s0`` and the same for
       ``lanes_rel_``
     - ``2*3``
   * - ``lanes_enq_len_s0``, ``lanes_rel_len_s0``
     - ``2*6``
   * - ``lanes_enq_tag_s0``, ``lanes_rel_tag_s0``
     - ``2*16``

bv_commit takes these on ports named ``top_enq_*_s0`` and ``top_rel_*_s0``,
and bv_pwr takes the lane valids and the accept, ready and take pulses of
bv_lanes on ports named ``top_*``.

.. list-table:: bv_adm outputs
   :header-rows: 1

   * - Signal
     - Width
     - To
   * - ``adm_vrd_valid_s3``, ``adm_vrd_admit_s3``
     - 2
     - bv_lanes verdict FIFOs, written at edge ``n + 4``
   * - ``adm_vrd_reason_s3``
     - ``2*3``
     - bv_lanes
   * - ``adm_vrd_tag_s3``
     - ``2*16``
     - bv_lanes
   * - ``adm_rel_valid_s3``, ``adm_rel_ect_s3``, ``adm_rel_ecn_en_s3``,
       ``adm_rel_ewma_en_s3``
     - 2
     - bv_ecn. ``valid`` is set for every accepted release, with or
       without error. The profile bits are those of the batch's set.
   * - ``adm_rel_error_s3``
     - ``2*2``
     - bv_ecn
   * - ``adm_rel_queue_s3``
     - ``2*QIDX_W``
     - bv_ecn
   * - ``adm_rel_curve_s3``
     - ``2*2``
     - bv_ecn
   * - ``adm_rel_tag_s3``
     - ``2*16``
     - bv_ecn
   * - ``adm_ewma_weight_s3``
     - 4
     - bv_ecn, weight of the batch's set
   * - ``adm_drop_valid_s3``, ``adm_hovf_valid_s3``
     - 2
     - bv_stat, bv_csr. A drop is every reason but ``ADMIT`` and ``MALFORMED``
   * - ``adm_drop_queue_s3``
     - ``2*QIDX_W``
     - bv_stat
   * - ``adm_hovf_group_s3``
     - ``2*GIDX_W``
     - bv_stat
   * - ``adm_relerr_valid_s3``
     - 2
     - bv_csr, releases answered ``COUNT``
   * - ``adm_malformed_s3``
     - 4
     - bv_csr, ``{rel1, rel0, enq1, enq0}``
   * - ``adm_enq_valid_s1``, ``adm_rel_valid_s1``, ``adm_enq_valid_s2``,
       ``adm_rel_valid_s2``
     - 2
     - bv_pwr, the lane valids at S1 and S2
   * - ``adm_rel_group_s3``
     - ``2*GIDX_W``
     - bv_pwr, the group of each release lane at S3

.. list-table:: bv_acct outputs
   :header-rows: 1

   * - Signal
     - Width
     - Notes
   * - ``acct_g_res_use``, ``acct_g_sh_use``, ``acct_g_hr_use``
     - ``NG*CNT_W``
     - registered counters
   * - ``acct_q_res_use``, ``acct_q_sh_use``
     - ``NQ*CNT_W``
     - registered counters
   * - ``acct_in_total``, ``acct_out_total``
     - ``NP*CNT_W``
     - registered counters
   * - ``acct_in_sh_use``, ``acct_out_sh_use``, ``acct_hr_use``
     - ``CNT_W``
     - registered counters
   * - ``acct_rel_depth_s3``
     - ``2*CNT_W``
     - ``QR + QS`` of each release lane's queue at the start of its batch
   * - ``acct_rel_depth_end_s3``
     - ``2*CNT_W``
     - the same queue's depth at the end of the batch

.. list-table:: Other units
   :header-rows: 1

   * - Signal
     - Width
     - From, to
   * - ``ecn_rsp_valid_s5``, ``ecn_rsp_mark_s5``
     - 2
     - bv_ecn to bv_lanes response FIFOs, written at edge ``n + 6``
   * - ``ecn_rsp_error_s5``
     - ``2*2``
     - bv_ecn to bv_lanes
   * - ``ecn_rsp_tag_s5``
     - ``2*16``
     - bv_ecn to bv_lanes
   * - ``ecn_mark_valid_s5``
     - 2
     - bv_ecn to bv_stat
   * - ``ecn_mark_queue_s5``
     - ``2*QIDX_W``
     - bv_ecn to bv_stat
   * - ``ecn_q_ewma``
     - ``NQ*EWMA_W``
     - bv_ecn to bv_csr
   * - ``pfc_xoff``
     - ``NG``
     - bv_pfc to bv_csr and bv_stat, the registered XOFF states
   * - ``csr_stat_req``, ``csr_stat_index``
     - 1, ``STAT_IDX_W``
     - bv_csr to bv_stat, held until acknowledged
   * - ``stat_csr_ack``, ``stat_csr_data``
     - 1, 32
     - bv_stat to bv_csr, the value read, cleared in the same access
   * - ``stat_init_done``
     - 1
     - bv_stat to bv_lanes, bv_top and bv_csr, the bank sweep after reset
       has ended
   * - ``pwr_*_en``, ``pwr_force``
     -
     - bv_pwr to the gated units, listed in Clock gating (Enables)

Statistics entries are numbered queue drops ``0`` to ``NQ-1``, queue marks
``NQ`` to ``2NQ-1``, group XOFF cycles ``2NQ`` to ``2NQ+NG-1`` and group
headroom overflows ``2NQ+NG`` to ``2NQ+2NG-1``.

Common pieces
-------------

.. list-table::
   :header-rows: 1

   * - Module
     - Purpose
   * - ``bv_rst_sync``
     - two-stage reset synchronizer, asynchronous assertion
   * - ``bv_fifo``
     - synchronous FIFO with optional fall-through when empty
   * - ``bv_credit``
     - credit count and registered ready of one request lane
   * - ``bv_ram_1r1w``
     - array wrapper, one read and one write port, registered read
   * - ``bv_clk_gate``
     - latch-based clock gate in simulation, the PDK's integrated clock gate
       in synthesis
