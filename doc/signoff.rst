Belvedere-TM sign-off
=====================

The design is read through one file list, ``rtl/bv.f``, which names the include
folder and then every source file. Each check is a make target run from the top
of the repository, and the builds of one target run in parallel under
``make -j``. A target that cannot run its tool, finds no input or cannot parse a
result fails.

.. list-table:: Shipped builds
   :header-rows: 1

   * - Build
     - ``NUM_PORTS``
     - ``NUM_PRIOS``
     - ``NUM_CELLS``
     - Checked by
   * - ``default``
     - 4
     - 8
     - 16384
     - lint, elab, synth
   * - ``min``
     - 1
     - 4
     - 4096
     - lint, elab, pnr, gls
   * - ``max``
     - 8
     - 8
     - 65536
     - lint, elab

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Tools
     - In CI
     - Output
   * - ``make lint``
     - Verilator, slang
     - yes
     - ``build/lint/<tool>-<build>/``
   * - ``make elab``
     - Yosys with read_slang
     - yes
     - ``build/elab/<build>/``
   * - ``make test``
     - pytest, cocotb, Verilator
     - yes
     - the tests' own build folders
   * - ``make coverage``
     - verilator_coverage on the data of ``make test``
     - yes
     - ``build/coverage/``
   * - ``make formal``
     - SymbiYosys
     - yes
     - ``build/formal/``
   * - ``make mutants``
     - pytest and eqy on copies of the design
     - yes
     - ``build/mutants/``
   * - ``make synth``
     - OpenROAD flow, OpenSTA
     - no
     - ``build/syn/*/asap7/belvedere/default/``
   * - ``make synth-commit``
     - OpenROAD flow, OpenSTA
     - no
     - ``build/syn/*/asap7/belvedere/default-commit/``
   * - ``make pnr``
     - OpenROAD flow
     - no
     - ``build/syn/*/asap7/belvedere/min-<unit>/``
   * - ``make gls``
     - OpenROAD flow, Icarus, cocotb
     - no
     - ``build/gls/``

``JOBS`` sets the number of pytest workers and mutant runs (``nproc`` by
default). ``BV_FLIST`` and ``BV_TOP`` replace the file list and the top module
for lint and elab, so that one unit can be checked alone. ``BV_FLIST`` also
names the files from which a mutant draw takes its lines.

Lint
----

Each build is linted twice, by ``verilator --lint-only -Wall`` and by
``slang -Wextra -Werror``, with the build parameters set on the top module. Any
warning fails the target.

Waivers are kept in ``scripts/lint_waivers.txt`` and nowhere else. A
``lint_off`` or diagnostic pragma in ``rtl/`` fails lint. Each line of the
waiver file has five fields separated by blanks:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - tool
     - ``verilator`` or ``slang``
   * - rule
     - the warning name (``UNUSEDSIGNAL``, ``unused-but-set-net``)
   * - file
     - a path pattern relative to the top of the repository
   * - match
     - a pattern on the warning text, ``*`` for any
   * - reason
     - the rest of the line, why the warning is accepted

Verilator lines become ``lint_off`` entries of a configuration file. slang can
only turn a warning off for the whole design, so its lines give ``*`` for file
and match.

Elaboration
-----------

``scripts/elab.sh`` reads the design with ``read_slang --keep-hierarchy`` at
each build, without ``BV_ASAP7``, so the clock gates appear as their latch
models. After ``hierarchy -check`` and ``proc`` every latch cell is listed with
its module. The enable latch of ``bv_clk_gate`` is the only one allowed, and
each ``bv_clk_gate`` module must hold exactly one. The design is then flattened
and ``check -assert`` fails on a combinational loop, a net that is used but not
driven, or a net with more than one driver. The log ends with the latch count.

Tests
-----

``make test`` runs ``python3 -m pytest -n $(JOBS) dv``. The cocotb tests build
their own Verilator models, so the target needs nothing else built first.

Coverage and formal
-------------------

``make coverage`` merges the coverage data that ``make test`` leaves and checks
it, and ``make formal`` runs the SymbiYosys proofs. Both are described in
Belvedere-TM verification (Coverage) and Belvedere-TM formal verification.

Mutants
-------

``make mutants`` runs the mutant table against the tests. The table, its
draws and the way each row is run are described in Belvedere-TM verification
(Mutants).

Synthesis
---------

``make synth`` takes the default build through the synthesis step of the
OpenROAD flow (``syn/config.mk``, ``syn/constraint.sdc``) and times the netlist
with OpenSTA at the WC corner. The reset tree is still unbuffered at this point,
so recovery and removal checks are turned off and only data pins are timed.
The synchronized reset also reaches the reset term of every clock enable, and
before placement that net is one inverter driving thousands of loads, which
puts about 60 ns on each of its paths. The paths from the two registers of
``bv_rst_sync`` are therefore written to ``synth_reset_wc.rpt``, their slack is
printed, and they are then left out of the figure. They are timed in the
layout of each unit, where the reset port is an input like any other and is
buffered by the flow. The target prints the worst setup slack and the cell
count, writes the ten worst paths to ``synth_setup_wc.rpt``, and fails on
negative slack or when no register is clocked by ``clk_core``.

The flow flattens the design at the start of synthesis (``synth -flatten``),
so the timed netlist has no unit boundaries left. ``SYNTH_HIERARCHICAL=1``
would keep every module, or every module above ``SYNTH_MINIMUM_KEEP_SIZE`` gate
equivalents, and hand a hierarchical netlist to the later steps, which changes
the netlist that is timed. ``SYNTH_KEEP_MODULES`` instead sets
``keep_hierarchy`` on named modules within the flat script. After the flat run
``make synth`` therefore runs the flow's synthesis script a second time on the
same canonical design, into ``build/syn/units/default/``, with
``SYNTH_KEEP_MODULES`` set to the modules of ``u_lanes``, ``u_commit``,
``u_csr``, ``u_pfc``, ``u_ecn``, ``u_stat`` and ``u_pwr``. The modules are found
by instance name inside yosys, because their names carry the build suffix of
slang. Everything below a unit is flattened into it, and the logic left in
``bv_top`` (the reset synchronizer and the port packing) is counted as its own.
The counts come from ``stat`` with the WC libraries and are written to
``synth_units.rpt`` beside the cell count of the flat netlist. The target fails
if that report is missing, if a unit is not found, or if a unit still holds a
submodule. No logic is optimized across a kept boundary, so the sum of the
units can differ from the flat count.

One run of ``make synth`` on the default build at commit 3112b29 gave the
figures below. The flat netlist had a worst setup slack of +909.8 ps at WC
without the paths from the reset synchronizer (-58,958.4 ps with them,
unbuffered) and 16,981 registers on ``clk_core``. The run took about 25 minutes
on eight cores shared with a layout, a gate-level run and the proofs.

.. list-table:: Cells by unit, default build (areas in square micrometres)
   :header-rows: 1

   * - Unit
     - Cells
     - Area
   * - ``u_lanes``
     - 3,833
     - 548.2
   * - ``u_commit``
     - 74,061
     - 8,767.3
   * - ``u_csr``
     - 25,738
     - 3,244.7
   * - ``u_pfc``
     - 23,660
     - 2,523.7
   * - ``u_ecn``
     - 20,444
     - 2,615.0
   * - ``u_stat``
     - 30,754
     - 4,468.1
   * - ``u_pwr``
     - 973
     - 95.9
   * - ``bv_top`` own logic
     - 13
     - 1.6
   * - sum with the units kept
     - 179,476
     - 22,264.5
   * - flat netlist, as timed
     - 175,841
     - 21,952.8

Synthesis of the commit path
----------------------------

``make synth-commit`` takes bv_commit through the same synthesis step and
report as ``make synth`` at the default build, with ``rtl/commit.f`` as the
file list. It runs as a unit, like the units of ``make pnr``, so its ports are
``clk`` and ``rst_n`` and they get the budget of a unit laid out alone (see
the constraints under Place and route). bv_commit takes the same three build
parameters as bv_top.

The reset of a unit comes from ``bv_rst_sync``, so ``rst_n`` is timed as an
input, and before placement its net is as unbuffered as the synchronizer's
net in the block. The paths from ``rst_n`` are therefore written to
``synth_reset_wc.rpt``, their slack is printed, and they are then left out of
the figure. In bv_commit the reset port reaches only asynchronous reset pins,
whose recovery is not checked before placement, so that report holds no path.
The target fails on negative setup slack or when no register is clocked by
``clk_core``. It makes no cell counts by unit.

The clock-gate enables need no report of their own. The ``ENA`` pin of
``ICGx1_ASAP7_75t_R`` has a setup check against its clock pin in the library,
so every enable path is a clock-gating check within the worst slack.

.. list-table:: ``make synth-commit``, default build, final RTL (commit 2ac463b)
   :header-rows: 1

   * - Item
     - Result
   * - worst setup slack at WC, 3.0 ns
     - +1,040.0 ps, passed
   * - the same with the paths from ``rst_n``
     - +1,040.0 ps (no such path)
   * - cells
     - 74,960
   * - registers on ``clk_core``
     - 4,067
   * - area
     - 8,856 µm²
   * - run time
     - about 8 minutes on an eight-core machine, beside a layout

The worst path starts at ``u_adm.adm_rel_eff_s3[0]``, the effective flag of
release lane 0 at S3, and ends at ``u_acct.g_depth3[1].depth_end_q[1]``, the
register behind ``acct_rel_depth_end_s3`` of release lane 1, which it reaches
after 1,940.0 ps.

Synthesis of bv_sched
---------------------

``make synth-sched`` takes the default build of bv_sched (4 ports, 8 queues,
16,384 cells) through the same synthesis step and the same SDC as
``make synth``, with ``bv_sched_top`` as the design and ``rtl/sched.f`` as the
file list, into ``build/syn/reports/asap7/belvedere/sched-default/``. The
cells by unit come from the same second run with the units kept, here
``u_csr``, ``u_backlog``, ``u_shaper``, ``u_pause`` and each
``g_port[p].u_arb``.

One run on the final RTL (commit ef79e4e), with the flow limited to two cores
beside two layouts and a CI run, took about 30 minutes. The flat netlist had a
worst setup slack of +522.0 ps at WC, the same with the paths from the reset
synchronizer included, and 6,641 registers on ``clk_core``. The worst path
runs from ``rpt_len`` (an input timed 1,050 ps after the clock edge) through
the deficit charge of a queue of an arbiter to its flop.

.. list-table:: Cells by unit of bv_sched, default build (areas in square micrometres)
   :header-rows: 1

   * - Unit
     - Cells
     - Area
   * - ``u_csr``
     - 20,601
     - 2,635.0
   * - ``u_backlog``
     - 5,474
     - 678.9
   * - ``u_shaper``
     - 35,661
     - 4,082.0
   * - ``u_pause``
     - 5,278
     - 670.2
   * - ``g_port[p].u_arb``, each of four
     - 9,576
     - 1,120.8
   * - ``bv_sched_top`` own logic
     - 27
     - 3.7
   * - sum with the units kept
     - 105,345
     - 12,552.9
   * - flat netlist, as timed
     - 86,595
     - 10,900.6

The first synthesis, before the shaper formed its charge once per port, had
92,968 cells, 39,513 of them in the shaper, and +610.6 ps. The shaper is still
the largest unit. Each of its queues keeps its refill ``T + r`` in a 39-bit
adder, its charged sum in a 23-bit adder after one carry-save row, and two
compares of its tokens with its burst (one for the cap, one for the clock
enable of a full bucket). The register block was resynthesized alone before
and after its write selects were shared per port, and fell from 20,639 to
20,113 cells. The default build is past the 40,000 cells of a whole-block
layout, so bv_sched is laid out at its all-minimum build (see Place and route
of bv_sched).

Place and route
---------------

The all-minimum build synthesizes to about 76,000 cells, past the 40,000 at
which a layout of the whole block is no longer practical on the flow's
machines. ``make pnr`` therefore lays out the all-minimum build unit by unit,
with the same config and SDC for every unit. ``pnr-<unit>`` runs one of them
(``adm``, ``acct``, ``lanes``, ``csr``, ``pfc``, ``ecn``, ``stat`` and
``pwr``), with the unit as
the top module, its own file list ``rtl/<unit>.f`` and its ports ``clk`` and
``rst_n`` in place of ``clk_core`` and ``rst_core_n``. The logic that bv_top
holds itself (the reset synchronizer and the port packing) is not laid out.
Every port of a unit gets the budget of
bv_top's ports (900 ps of each path used outside, 50 ps of hold needed
outside), moved by the clock-tree delay of the neighbouring register. In the
block one tree reaches every unit, so the register on the other side of a
unit port is clocked about as late as the unit's own registers, while a unit
laid out alone has nothing in front of its clock port. The SDC takes that
neighbour to be clocked 150 ps after the port (``nbr_latency``), within the 75
to 290 ps that the units' own trees reached in the first layout. Without it,
bv_ecn failed hold repair on the configuration inputs that load its curve
registers directly (worst hold -181 ps in the first layout), a violation that
the block would not have. bv_pwr, a few hundred cells whose own tree was about
55 ps deep, takes its neighbour at 50 ps. At 150 ps every output would have to
be held 100 ps past its own clock, and hold repair reached the flow's buffer
limit for a design that small.

The reset of bv_top is asserted asynchronously and released through
``bv_rst_sync``, so its port is a false path. A unit laid out alone takes its
reset from that synchronizer, a register on ``clk_core``, so there the reset
port is timed like any other input, including the recovery and removal checks
of the registers it resets and the reset terms of the clock enables.

Each unit's run checks the routed design with the extracted parasitics and
propagated clocks. It fails unless every net is routed, the router reports no
DRC violation, and both setup and hold slack are zero or more at the WC and BC
corners. It runs outside CI.

The units are laid out one at a time or a few side by side on an eight-core
machine with 24 GB. Each run reads the flow's logs for its figures: the run
time is the sum of the elapsed times of the flow steps and the peak memory is
the largest of them. A unit whose RTL, config and SDC settings have not changed
since its passing layout keeps that layout's figures, with the commit it was
laid out from.

.. list-table:: Layout of the all-minimum build by unit
   :header-rows: 1

   * - Unit
     - Laid out from
     - Cells after synthesis
     - Cells after layout
     - WC setup, WC hold, BC setup, BC hold (ps)
     - Run time, peak memory
     - Result
   * - bv_lanes
     - 744e4b4
     - 3,797
     - 11,876
     - +919.3, +37.0, +1,075.0, +3.6
     - 36 min, 4.6 GB
     - passed
   * - bv_adm
     - 343762f
     - 26,243
     - 65,756
     - +22.2, +36.2, +989.9, +0.7
     - 58 min, 9.7 GB
     - passed
   * - bv_acct
     - 343762f, hold margin of 3112b29
     - 11,927
     - 39,699
     - +4.6, +72.6, +634.2, +14.7
     - 35 min, 6.7 GB
     - passed
   * - bv_csr
     - 9e35707
     - 15,295
     - 47,499
     - +501.3, +20.4, +876.0, +26.6
     - 129 min, 8.0 GB
     - passed
   * - bv_pfc
     - 9e35707
     - 5,181
     - 13,155
     - +467.6, +58.3, +1,147.1, +10.0
     - 53 min, 4.1 GB
     - passed
   * - bv_stat
     - 343762f
     - 4,074
     - 11,363
     - +1,274.3, +29.1, +1,634.4, +8.8
     - 74 min, 4.8 GB
     - passed
   * - bv_ecn
     - b5c398f
     - 12,966
     - 38,458
     - +648.5, +39.1, +1,368.6, +0.4
     - 29 min, 6.7 GB
     - passed
   * - bv_pwr
     - b5c398f
     - 184
     - 683
     - +763.2, +47.7, +1,004.7, +19.5
     - 3 min, 1.2 GB
     - passed

The other six units were laid out again, bv_stat from b5c398f and the rest
from fe03399, whose RTL differs from b5c398f in one comment and whose config
and SDC are the same. Each gave the figures above to the tenth of a picosecond
with no DRC violation. Their rows keep the commits and run times of their
first passing layouts. In that run, some units beside another layout or a CI run,
bv_adm took 38 min and 10.0 GB, bv_acct 24 min, bv_lanes 14 min, bv_csr 46
min, bv_pfc 13 min and bv_stat 17 min.

bv_adm, bv_acct, bv_csr and bv_lanes were first routed side by side. The
kernel stopped bv_acct's detailed routing for lack of memory at 5.3 GB, and
bv_adm's router (9.8 GB, 3,719 violations at 70% of its first optimization
iteration) was then stopped to leave memory for the others. bv_acct's detailed
routing was run again beside bv_csr, and it was routed with no DRC violation
and met setup (WC +9.5 ps), but one counter output missed BC hold by 4.1 ps.
bv_acct was laid out a third time from clock-tree synthesis with a hold margin
of 40 ps, and passed. bv_adm's detailed routing was then run again with no
other layout beside it, and fell from 6,921 violations after the first pass to
none after four optimization iterations. The run time of bv_acct and bv_adm is that of the flow steps of
their final runs, with the earlier steps of their first runs.

Two earlier attempts laid out bv_commit whole, in place of bv_adm and bv_acct,
and bv_top's lanes were not laid out. The first ran on the RTL before the
clock gating of bv_commit, bv_top, bv_csr, bv_pfc and the statistics bank,
with a minimum input delay of 50 ps and no neighbour clock delay. bv_csr
(WC setup +568.8 ps, BC hold +29.7 ps), bv_pfc (+500.0, +33.5) and bv_pwr
(+972.4, +27.2) passed, bv_ecn failed hold repair in clock-tree synthesis
(worst hold -181 ps) and bv_stat did not finish. The second ran on the
clock-gated RTL with the constraints above. bv_ecn and bv_pfc first missed BC
hold by 3.4 ps and 9.8 ps and passed with ``HOLD_SLACK_MARGIN``, and bv_pwr
passed with its neighbour at 50 ps. bv_stat and bv_csr did not finish, and
bv_commit (38,404 cells after synthesis, at 30% utilization) left 7,834 router
violations when the kernel stopped its router for lack of memory at 13.1 GB.

.. list-table:: Flow settings
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - same front end as lint and elab
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - keeps the fast adders, which abc would turn into ripple chains
   * - ``ADDER_MAP_FILE``
     - empty
     - no mapping onto the full-adder cells, for the same reason
   * - ``VERILOG_DEFINES``
     - ``-D BV_ASAP7``
     - ``bv_clk_gate`` instantiates ``ICGx1_ASAP7_75t_R``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - slow corner for setup, both corners for sign-off
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 (30 for bv_acct), 0.60
     - bv_commit, which held bv_acct, left 6,041 router violations at 80% of
       its first detailed pass at 40%
   * - ``HOLD_SLACK_MARGIN``
     - 20 (40 for bv_acct)
     - hold repair keeps a margin for the routed parasitics, which left
       bv_pwr at -0.5 ps of BC hold without one, and bv_acct at -4.1 ps
       with 20
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     -
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - fakeram macros have no layout
   * - ``NUM_CORES``
     - ``nproc``
     -

.. list-table:: Constraints (ASAP7 times in ps)
   :header-rows: 1

   * - Constraint
     - Value
   * - ``clk_core`` period
     - 3000
   * - ``nbr_latency``
     - 150, 50 for bv_pwr
   * - input delay, every input but the clock
     - max 900, min 50, each plus ``nbr_latency``
   * - output delay, every output
     - max 900, min -50, each less ``nbr_latency``
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF
   * - false path
     - from ``rst_core_n`` of bv_top, which is asserted asynchronously and
       released through ``bv_rst_sync``. A unit's ``rst_n`` is timed.

Place and route of bv_sched
---------------------------

The all-minimum build of bv_sched (1 port, 4 queues, 4,096 cells) synthesizes
to 14,041 cells, under the 40,000 of a whole-block layout, so
``make pnr-sched-min`` lays it out whole, with ``bv_sched_top`` as the top and
its ports ``clk_core`` and ``rst_core_n``. That build holds only a four-member
pick at the queue level, so ``make pnr-sched-arb`` also lays out
``bv_sched_arb`` alone at ``NUM_PRIOS`` 8 (``BV_TOP_PARAMS``, since the
arbiter takes no other parameter), with its ports ``clk`` and ``rst_n``.
``make pnr-sched`` runs both. Both use the config and SDC of the engine's
units, with the same port budgets and the same pass rules. The reset of
``bv_sched_top`` is released through ``bv_rst_sync`` and is a false path,
and the arbiter's reset port is timed like any other input.

The first attempt ran both on the RTL before the shaper formed its charge once
per port and before the deficit lost its unreachable limits. Both were routed
with no DRC violation and met setup, but each missed BC hold on an output
that comes straight from a flop: the arbiter by 8.8 ps on a node deficit
output and the all-minimum build by 10.5 ps on ``prdata``, at the 20 ps
margin of hold repair. The second attempt ran on the final RTL with a margin
of 40 ps for both designs, set in ``syn/config.mk`` with its reason as for
bv_acct, and passed.

.. list-table:: Layout of bv_sched, second attempt, final RTL (commit 85dedc7), 3.0 ns
   :header-rows: 1

   * - Design
     - Cells after synthesis
     - Cells after layout
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Run time
     - Peak memory
   * - all-minimum build, whole
     - 14,041
     - 37,274
     - +650.1 ps
     - +85.1 ps
     - +1,370.7 ps
     - +13.8 ps
     - 0
     - 66 min
     - 5.9 GB
   * - ``bv_sched_arb``, eight queues
     - 9,097
     - 24,335
     - +52.1 ps
     - +63.7 ps
     - +672.3 ps
     - +17.7 ps
     - 0
     - 58 min
     - 4.6 GB

Both ran side by side on four of eight cores, beside a synthesis, a gate-level
run and a CI run. The cells after layout include the tap, filler and hold
buffer cells of the flow. Every net was routed in both.

Gate-level simulation
---------------------

``make gls`` runs ``dv/gls/run.py``. It takes the ``min`` build through the
synthesis step of the flow with ``syn/config.mk`` into ``build/gls/`` and
simulates the netlist in Icarus under cocotb, with the platform's cell models
(the ``*RVT*.v`` files and ``empty.v``). The target is not run in CI, because
the synthesis takes several minutes and the traffic test about as long again.
The script takes the top (``--top``, ``bv_top`` unless given) and the build
(``--build``, ``min`` unless given), so ``make gls-sched`` runs the same steps
on bv_sched, as described in bv_sched verification (Gate-level run). Each
build is synthesized under its own flow variant, logs to ``synth-<variant>.log``
and simulates in ``build/gls/sim/<variant>/``.

The flops and the clock-gate latches of the cell models keep their state in
user-defined primitives that have no initial value, so every one of them starts
at X. The target fails if the cell models or the netlist hold an ``initial``
statement or a ``$deposit``. A second root module, ``bv_gls_probe``, is
generated from the netlist into the simulation folder and gathers the state net of
every flop and latch into one vector that the tests read.

.. list-table:: Gate-level tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``from_x``
     - every input driven known, ``rst_core_n`` low for 8 cycles with the clock
       running, then released for ``NUM_STAT + 8 + 200`` cycles with every
       output ready
     - every state bit at X before any input is driven, every request ready,
       output valid and ``pready`` low through reset, every control output 0 or
       1 in every cycle from the release on, no output valid raised, and every
       request ready high within ``NUM_STAT + 8`` cycles
   * - ``traffic``
     - the top-level testbench with the MAC model: a configuration commit of a
       lossless group with PFC on port 0 and a read-back of seven registers, one
       enqueue on each lane that takes the group past its threshold, the XOFF
       taken by the MAC, both releases at one edge and the XON, then 1,500
       cycles of random traffic on a random lossless configuration, drained and
       followed by a read of every statistic
     - every verdict, response, PFC request and APB answer against the Python
       model, one XOFF then one XON taken, transfers on every request and
       output lane, and every control output known in every cycle, with each
       payload known while its valid is high

The control outputs are ``enq0_ready``, ``enq1_ready``, ``rel0_ready``,
``rel1_ready``, ``vrd0_valid``, ``vrd1_valid``, ``rsp0_valid``, ``rsp1_valid``,
``pfc_valid``, ``pready``, ``pslverr`` and ``irq``. The valid of each request
lane and the ready of each output lane are inputs and are driven known by the
testbench. The script fails when the synthesis, the Icarus build or a test fails,
when a test writes no result, when a cell of the netlist has no model, and when
the cells it parses from the netlist differ in number from the synthesis report.
``--no-synth`` reuses the netlist already in ``build/gls/``, and ``--test``
runs one test.

.. list-table:: Gate-level results, ``min`` build, commit 3112b29
   :header-rows: 1

   * - Item
     - Result
   * - netlist
     - 76,233 cells, 7,987 flops and latches, 245 of them latches
   * - ``from_x``, state at time 0
     - all 7,987 state bits X
   * - ``from_x``, control outputs
     - known in every one of the 224 cycles checked after the release
   * - ``from_x``, first ready
     - all four request readies first high 19 cycles after the release (limit
       24)
   * - ``from_x``, state still X at the end
     - 2,075 bits, all in flops without reset (``DFFHQx4``): 1,312 in
       ``u_commit``, 194 in ``u_ecn``, 103 in ``u_stat`` and 466 in the verdict
       and response FIFOs of ``u_lanes``
   * - ``traffic``
     - passed over 2,087 cycles: 903 and 916 enqueues, 778 and 698 releases on
       lanes 0 and 1, 1,819 verdicts, 1,476 responses, 270 APB accesses and the
       PFC outputs of 2,082 cycles checked, no error
   * - run time, 8 shared cores
     - synthesis 5 min, ``from_x`` under 1 min, ``traffic`` about 1 min

Continuous integration
----------------------

``.ci/run`` checks that Verilator, slang, Yosys, sby, OpenROAD and the flow are
present, installs make, g++ and the pinned Python packages (cocotb 2.1.0,
pytest, pytest-xdist, filelock, NumPy), and then runs ``make lint``,
``make elab``, ``make test``, ``make coverage``, ``make formal`` and
``make mutants`` with ``-j$(nproc)``. It ends with one line per
target and fails if any target failed. A home folder is made in a temporary
folder when ``HOME`` is unset or not writable.
