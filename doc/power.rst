Clock gating
============

Most of the dynamic power of the engine goes into its clock tree, so a register
group is clocked only in a cycle where an event can land on it. Each gated group
sits behind its own ``bv_clk_gate``. bv_pwr forms the enables from signals that
are registers or a short decode of registers, and it never uses a result of the
commit logic. The registers of a group keep their own load condition, so an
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
   * - ``adm_vrd_valid_s3``
     - in
     - 2
     - bv_adm, every accepted enqueue
   * - ``adm_drop_queue_s3``, ``adm_hovf_group_s3``
     - in
     - ``2*QIDX_W``, ``2*GIDX_W``
     - bv_adm, read with ``adm_vrd_valid_s3``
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
edge, and the running clock then applies the reset.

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

A compare candidate is a valid release with ``ect`` and ``ECN_EN``. It leaves
out the error code, whose count check is the latest compare of the commit logic,
so the curve and LFSR enables can be high for a release that is answered with an
error. For the same reason an accumulator of drops is enabled by any enqueue of
its queue, an accumulator of headroom overflows by any enqueue of its group, and
an accumulator of marks by any compare candidate of its queue.

Every input is a register: the S3 outputs of bv_adm, ``csr_commit``,
``csr_stat_req``, ``csr_stat_index`` and ``cfg_cg_force`` of bv_csr,
``pfc_xoff`` and ``ecn_mark_queue_s5`` (the S5 queue register of bv_ecn). The
drop queue and overflow group of an enqueue that is neither dropped nor
overflowed do not matter, because the enable then only has extra cycles.
bv_pwr keeps its own copies of the release lane valids and compare candidates at
S4 and S5, and of the two-cycle commit delay.

Enable terms inside bv_stat
~~~~~~~~~~~~~~~~~~~~~~~~~~~

bv_pwr does not see the flush pointer or the accumulators, so bv_stat adds two
terms from its own registers to the enables it receives.

.. list-table::
   :header-rows: 1

   * - Gate
     - Enable
   * - accumulator ``e``
     - ``pwr_stat_acc_en[e]``, or the flush pointer is at ``e`` and the
       accumulator requests a flush
   * - bank and its control
     - ``pwr_stat_bank_en``, the reset sweep, the entry under the flush pointer
       requests a flush, or a write-back, forward or acknowledge is pending

The flush term of the bank gate is the same pointer select that issues the
flush, so it comes from registers only.

Gated register groups
---------------------

The flop counts come from the elaborated netlist, as described under
Measurement. The bank array is built from flops up to 4,096 bits and counts as
part of its group. In the all-maximum build it is a RAM macro and is not
counted.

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
   * - bank array, read register and bank control
     - ``u_stat.u_bank_gate``
     - 1
     - 624, 624, 4214, 120

The builds have 4, 4, 32 and 64 queues and 16, 16, 128 and 256 statistics
entries.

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
     - sweep flag and index, flush pointer
     - ``1 + 2*STAT_IDX_W``
   * - bv_pwr
     - reset flag, commit delay, lane valids and compare candidates at S4 and
       S5
     - 11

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

The bank array itself is not compared, but every bank write is part of the load
condition. ``dv/power/run.py --compare-force`` runs the same seed with
``CG_FORCE`` clear and set and requires the same value on every output of
bv_top in every cycle. Both runs are also checked against the model.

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
and a gate on any other clock also fails the tool. An array of at most 4,096
bits counts as flops of the gate in front of its clock, as the synthesis flow
builds it from flops. A larger array is a RAM macro and is listed but not
counted. The table also names the net to read for each enable, the widest vector
that carries it.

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
enabled in every cycle. ``--scope`` holds other scopes to the limit instead, and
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
     - mean of the ``bv_top`` scope at most 15%
   * - ``test_cg_force``
     - default
     - every output of bv_top equal in every cycle with ``CG_FORCE`` clear and
       set, both runs matching the model

The gated run of the default build is made once per pytest run and shared by
both tests. ``test_enabled_fraction`` fails on every build today and is listed
in ``dv/known_issues.txt``.

Results
~~~~~~~

Seed 1, load 0.1 on every request lane, 20,000 measured cycles, measured by
``test_enabled_fraction`` and ``python3 dv/power/run.py``. The ``bv_top`` row
includes every unit, and only bv_ecn and bv_stat are gated. The ``bv_top`` mean
is above the 15% target in every build, and the two runs of the default build
with ``CG_FORCE`` clear and set gave equal outputs in all 22,451 cycles.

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
     - 745
     - 2.21%
     - 4.97%
     - 88.72%
   * - all-minimum
     - bv_ecn and bv_stat
     - 2,489
     - 1.78%
     - 6.59%
     - 33.31%
   * - all-minimum
     - bv_top
     - 7,770
     - 68.54%
     - 70.08%
     - 78.64%
   * - default
     - bv_ecn
     - 2,548
     - 0.88%
     - 4.00%
     - 6.67%
   * - default
     - bv_stat
     - 5,509
     - 0.57%
     - 1.00%
     - 77.31%
   * - default
     - bv_ecn and bv_stat
     - 8,057
     - 0.67%
     - 1.68%
     - 54.41%
   * - default
     - bv_top
     - 16,999
     - 52.92%
     - 53.40%
     - 78.39%
   * - all-maximum
     - bv_ecn
     - 3,564
     - 0.94%
     - 4.29%
     - 6.29%
   * - all-maximum
     - bv_stat
     - 2,953
     - 0.77%
     - 2.07%
     - 6.50%
   * - all-maximum
     - bv_ecn and bv_stat
     - 6,517
     - 0.86%
     - 2.93%
     - 5.77%
   * - all-maximum
     - bv_top
     - 20,214
     - 68.04%
     - 68.70%
     - 69.62%

The worst cycle of bv_stat in the all-minimum and default builds is a cycle with
a bank operation, in which every word of the array is clocked, because
``bv_ram_1r1w`` has a single clock. The default build had 57 such cycles out of
20,000, and outside them the worst cycle of bv_ecn and bv_stat together was
2.31%. In the all-maximum build the array is a RAM macro. The other units have no
gates yet, so the ``bv_top`` rows count their flops as always on.
