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
     - lint, elab, pnr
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
   * - ``make mutants``
     - pytest and eqy on copies of the design
     - yes
     - ``build/mutants/``
   * - ``make synth``
     - OpenROAD flow, OpenSTA
     - no
     - ``build/syn/*/asap7/belvedere/default/``
   * - ``make pnr``
     - OpenROAD flow
     - no
     - ``build/syn/*/asap7/belvedere/min/``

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
so recovery and removal checks are turned off and only data pins are timed. The
target prints the worst setup slack and the cell count, writes the ten worst
paths to ``synth_setup_wc.rpt``, and fails on negative slack or when no
register is clocked by ``clk_core``.

Place and route
---------------

``make pnr`` runs the same config through the whole flow on the ``min`` build
and checks the routed design with the extracted parasitics and propagated
clocks. It fails unless every net is routed, the router reports no DRC
violation, and both setup and hold slack are zero or more at the WC and BC
corners. It runs outside CI.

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
     - 40, 0.60
     -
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
   * - input delay, every input but ``clk_core``
     - max 900, min 50
   * - output delay, every output
     - max 900, min -50
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF
   * - false path
     - from ``rst_core_n``, which is asserted asynchronously and released
       through ``bv_rst_sync``

Continuous integration
----------------------

``.ci/run`` checks that Verilator, slang, Yosys, sby, OpenROAD and the flow are
present, installs make, g++ and the pinned Python packages (cocotb 2.1.0,
pytest, pytest-xdist, filelock, NumPy), and then runs ``make lint``,
``make elab`` and ``make test`` with ``-j$(nproc)``. It ends with one line per
target and fails if any target failed. A home folder is made in a temporary
folder when ``HOME`` is unset or not writable.
