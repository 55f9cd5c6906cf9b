bv_pfc
======

bv_pfc keeps the XOFF state, the pending bit and the refresh timer of every
ingress group, and drives one PFC request stream per port. It reads the
registered counters of bv_acct and the active configuration set, and it holds
no copy of either. The XOFF condition of every group is evaluated in every
cycle, because the free shared pool moves with the traffic of all other groups,
but the registers of a group are clocked only in cycles where they can change.

Ports
-----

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
   * - ``pwr_force``
     - in
     - 1
     - bv_pwr, high while ``CTRL.CG_FORCE`` is set and from reset to the
       first edge after release
   * - ``cfg_shared_size``
     - in
     - ``CNT_W``
     - bv_csr
   * - ``cfg_gsel``
     - in
     - ``NG*3``
     - bv_csr, group profile of each dense group
   * - ``cfg_gprof_alpha``
     - in
     - ``8*3``
     - bv_csr
   * - ``cfg_gprof_lossless``
     - in
     - 8
     - bv_csr
   * - ``cfg_gprof_xon_offset``
     - in
     - ``8*CNT_W``
     - bv_csr
   * - ``cfg_pfc_en``
     - in
     - ``NP``
     - bv_csr
   * - ``cfg_pfc_quanta``, ``cfg_pfc_refresh``
     - in
     - ``NP*16``
     - bv_csr
   * - ``acct_g_sh_use``, ``acct_g_hr_use``
     - in
     - ``NG*CNT_W``
     - bv_acct, ``GS`` and ``GH``
   * - ``acct_in_sh_use``
     - in
     - ``CNT_W``
     - bv_acct, ``US``
   * - ``pfc_valid``
     - out
     - ``NP``
     - top level
   * - ``pfc_ready``
     - in
     - ``NP``
     - top level
   * - ``pfc_class_en``
     - out
     - ``8*NP``
     - top level
   * - ``pfc_quanta``
     - out
     - ``128*NP``
     - top level
   * - ``pfc_xoff``
     - out
     - ``NG``
     - bv_csr and bv_stat, the registered XOFF states

Group ``g`` belongs to port ``g / NUM_PRIOS`` and priority ``g % NUM_PRIOS``.
The stream lanes of priorities at or above ``NUM_PRIOS`` are tied to zero.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Per
     - Width
     - Reset
     - Update
   * - XOFF state ``X`` (``pfc_xoff``)
     - group
     - 1
     - 0
     - every cycle with the state gate open
   * - pending ``P``
     - group
     - 1
     - 0
     - every cycle with the state gate open
   * - refresh timer ``R``
     - group
     - 16
     - 0
     - a reload or a count down while ``X`` is set

Threshold datapath
------------------

The free pool ``F = cfg_shared_size -. acct_in_sh_use`` is computed once. The
eight alpha thresholds are wired shifts of ``F``. Codes below 4 shift right and
truncate, code 4 passes ``F``, and codes above 4 shift left and saturate at
``2^CNT_W - 1`` when a bit would be lost. Each of the eight group profiles then
selects its threshold ``TG`` by its alpha code and forms its XON level
``TG -. XON_OFFSET`` with one subtractor. A group picks both values of its
profile through a one-hot AND-OR select, which Yosys maps to less logic than an
indexed part-select.

Each group then forms

.. code-block:: text

   set   = GH != 0  or  (GS != 0 and GS >= TG)
   clear = GH == 0  and (GS == 0 or GS < XON level)
   xoff  = eligible and (set or (X and not clear))

A group is eligible when its profile is lossless and its port has
``PFC_CTRL.ENABLE`` set.

Request stream
--------------

Port ``p`` presents its pending priorities with their current states.

.. list-table::
   :header-rows: 1

   * - Output
     - Value in cycle ``t``
   * - ``pfc_valid[p]``
     - OR of ``P`` over the port's groups
   * - ``pfc_class_en[8p+i]``
     - ``P`` of priority ``i``
   * - ``pfc_quanta[16(8p+i) +: 16]``
     - ``PFC_QUANTA`` of the port when ``P`` and ``X`` of priority ``i`` are
       set, otherwise 0

The payload is live and may change while valid is high. A priority is taken at an
edge where it is pending and the port's ready is high. The next state of a
group is

.. code-block:: text

   take   = P and pfc_ready[p]
   expire = X and R == 1 and not take
   P     <= (P and not take) or (xoff != X) or expire
   X     <= xoff
   R     <= PFC_REFRESH   if X and take
            R - 1         if X and not take and R != 0
            R             otherwise

``P`` implies ``pfc_valid[p]``, so ``take`` needs only the port's ready. An XOFF
that meets a take on the same priority stays pending with its new state, and a
take that meets an expiry reloads the timer and raises nothing. Because the
stream carries no queue, a stalled port never holds an XOFF behind an older
request.

A counter update at edge ``n`` is seen by ``xoff`` in cycle ``n``, and the
request is presented in cycle ``n + 1``.

Eligibility and timers
----------------------

A commit that makes a profile lossy, or clears the port enable, drops ``xoff``
in the same cycle. ``X`` clears at the next edge and the change raises one XON.
The timer of a group is written only while its ``X`` is set and it reloads or
counts down. A timer at zero waits for its take without a clock, and an idle
timer keeps its last count until the first XOFF taken after the group enters
XOFF again. A refresh interval of 0 loads 0 and never expires.

Clock gates
-----------

Each group has two gates, one for ``X`` and ``P`` and one for ``R``. Their
enables are formed inside the unit from its own registers and inputs and are
listed under Enables inside the units in the Clock gating document.
``pwr_force`` opens both. In a cycle with the state gate closed, the next-state
equations above give back the current ``X`` and ``P``, so the gate changes no
result.

Timing
------

The critical path runs from the ``US`` register through the ``F`` subtract and
clamp, the alpha select, the XON subtract, the profile select and one compare,
to the ``D`` inputs of ``X`` and ``P``. The select of a group's profile and of a
profile's alpha code comes from configuration registers and settles early.

.. list-table:: Synthesis at the slow corner (OpenROAD flow, ASAP7, 3.0 ns clock,
   inputs 0.1 ns after the edge, no placement)
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Worst arrival
     - Slack
   * - default (4, 8, 16384)
     - 23,715
     - 576
     - 1.52 ns
     - 1.45 ns
   * - all-maximum (8, 8, 65536)
     - 49,120
     - 1,152
     - 1.69 ns
     - 1.27 ns

These figures were taken before the clock gates were added and have not been
rerun. The gate enables use the zero tests of ``GS`` and ``GH``, not the
threshold compare, so they stay off the critical path.

Assertions
----------

The bound checker ``bv_pfc_checker`` recomputes the threshold and the set
condition from the inputs. Besides the ports it reads three internal signals of
the unit: ``pfc_xoff_next`` (the combinational ``xoff``), ``pfc_pending`` and
``pfc_refresh_timer``. It checks the following.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked
   * - stream valid
     - ``pfc_valid[p]`` equals the OR of the port's pending bits
   * - unused classes
     - class enable and quanta are zero at priorities from ``NUM_PRIOS`` up
   * - payload
     - class enable equals ``P``, quanta follows ``P`` and ``X``
   * - change raised
     - a change of ``X`` is pending in the cycle it is seen
   * - stall
     - a pending priority stays pending while its port is not ready
   * - take
     - a taken priority whose state does not change leaves the pending set
   * - expiry
     - an untaken group in XOFF with ``R = 1`` is pending at the next edge
   * - XOFF at threshold
     - an eligible group whose set condition holds has ``xoff`` high, and
       ``X`` at the next edge
   * - hold
     - an eligible group in XOFF that is not below its XON level keeps ``xoff``
       high
   * - release
     - a group without the set condition has ``xoff`` low when it is below its
       XON level or when ``X`` is clear
   * - empty group
     - a group with ``GS`` and ``GH`` at zero has ``xoff`` low
   * - eligibility
     - an ineligible group has ``xoff`` low
   * - idle timer
     - the timer of a group with ``X`` clear holds its value
   * - clock gates
     - every change of ``X``, take, expiry, reload and count finds its gate
       open, and ``X``, ``P`` and ``R`` change only at an edge whose gate was
       open (``bv_pwr_checker``, with the update terms formed from the ports)

The checker also covers an XOFF change meeting a take, an expiry during a stall,
an expiry meeting a take, and a group leaving eligibility while in XOFF.
