# Belvedere-TM

Belvedere-TM is the shared-buffer admission and congestion-signaling engine of
one 4 x 100GbE switch pipeline. Every cycle it takes two enqueue requests and
two releases over a buffer of 16,384 cells of 256 bytes. It answers each
enqueue with admit or drop, keeps the cell counts of every ingress priority
group and egress queue, marks ECN-capable packets on release, and sends
priority flow control requests to each MAC. The packet buffer, the egress
scheduler and the MACs sit outside it.

```
   enq0/1   rel0/1                                        APB4
     |        |                                            |
 +---v--------v---+        active configuration     +------v------+
 | bv_top  S0     |<--------------------------------+   bv_csr    +--> irq
 | credits, FIFOs |                                 +--+---^---^--+
 +---+--------+---+                                    |   |   |
     |        |                                        |   |   |
 +---v--------v------------------+   values    +-------v---+   |
 |          bv_commit            +------------>+  bv_pfc   +---+----> pfc[p]
 |  bv_adm  S1 S2 S3 (commit)    |             |  XOFF,    |   |
 |  bv_acct counters, S4 merge   |             |  timers   |   |
 +---+-----------------------+---+             +-----+-----+   |
     |                       |                       |         |
 verdict FIFOs         +-----v-----+           +-----v-----+   |
     |                 |  bv_ecn   +---------->+  bv_stat  +---+
  vrd0/1               |  S4-S6    |  events   |  bank     |
                       +-----+-----+           +-----------+
                             |
                      response FIFOs     bv_pwr: clock enables of every unit
                          rsp0/1
```

## Features

- Two enqueue verdicts and two releases accepted in every cycle, with no stall
  after acceptance, a request-to-verdict latency of 5 cycles and a
  request-to-response latency of 7.
- Two-view accounting: each packet is charged to its ingress group (reserve,
  shared pool, headroom) and to its egress queue (reserve, shared), and a
  release returns cells in the reverse order.
- Dynamic-threshold drop for lossy priorities with alpha from 1/16 to 8.
- Lossless priorities with headroom, per-group XOFF/XON with hysteresis,
  refresh timers and one live PFC request stream per port.
- ECN marking on release against four piecewise-linear curves with shift-add
  slopes, instantaneous or EWMA depth, and two 16-bit LFSR lanes.
- Per-queue drop and mark statistics and per-group XOFF-time and headroom
  overflow statistics, clear-on-read.
- APB4 registers with shadow and active sets committed atomically, and a C
  register header generated from the same include file
  (`include/bv_regs.h`, by `scripts/gen_regs_h.py`).
- Clock gating of every unit: each lane stage, counter set, FIFO entry, CSR
  register, PFC timer, EWMA, LFSR lane, statistics accumulator and bank word
  sits behind its own `bv_clk_gate`, with `CTRL.CG_FORCE` forcing every enable
  on.
- Build parameters `NUM_PORTS` (1 to 8), `NUM_PRIOS` (4 to 8) and `NUM_CELLS`
  (4,096 to 65,536). The shipped builds are the default (4, 8, 16384), the
  all-minimum (1, 4, 4096) and the all-maximum (8, 8, 65536).

The behaviour at the ports and registers is specified in
`doc/interface.rst`. The units and their signals are in
`doc/microarchitecture.rst` and the unit documents beside it. Verification is
described in `doc/verification.rst`, `doc/formal.rst` and `doc/power.rst`, and
the synthesis, layout and gate-level runs in `doc/signoff.rst`.

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang,
SymbiYosys and eqy, Icarus Verilog 13, Python 3.11 with cocotb 2.1.0, pytest
and NumPy, and the OpenROAD flow with the ASAP7 platform. `.ci/run` installs
the Python packages and runs the CI targets.

| Command | What it does | In CI |
|---|---|---|
| `make test` | unit and top-level tests (pytest, cocotb on Verilator, bound SVA checkers on), collecting coverage; this is the test command | yes |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds | yes |
| `make elab` | Yosys elaboration of the three builds, failing on latches outside the clock gate, loops, undriven and multiply driven nets | yes |
| `make coverage` | merges the coverage of `make test` and checks lines, branches and cover points | yes |
| `make formal` | SymbiYosys proofs at 2 ports, 2 priorities and 6-bit counters | yes |
| `make mutants` | runs the table of deliberate test bugs in `dv/mutants/mutants.tsv` | yes |
| `make power` | enabled-flop fraction at 10% load with the CG_FORCE comparison (also inside `make test`) | no |
| `make synth` | OpenROAD flow synthesis of the default build, OpenSTA at the slow corner, cells per unit | no |
| `make synth-commit` | the same for the commit path alone | no |
| `make pnr` | the all-minimum build laid out unit by unit (`pnr-commit`, `pnr-csr`, `pnr-pfc`, `pnr-ecn`, `pnr-stat`, `pnr-pwr`) | no |
| `make gls` | the synthesized all-minimum netlist in Icarus, from X and with top-level traffic | no |

## Measured results

Each figure was measured on the default build unless the row says otherwise,
by the make target named beside it.

| Result | Target | Measured | Make target |
|---|---|---|---|
| request to verdict | at most 6 cycles | 5 cycles, response 7 | `make test` (`test_top_latency`, `test_top_full_rate`) |
| accepted operations | 2 enqueues and 2 releases per cycle over 200,000 cycles with collisions | 2+2 in every cycle for 200,000 cycles at the top level, 35% of batches with all four on one group and queue, every verdict and response matching the model | `make test` (`test_top_full_rate`) |
| lossless drops in a three-to-one incast | 0 | 0 over 528 frames, 41 threshold crossings | `make test` (`test_top_pfc`) |
| XOFF presented after the crossing update | within 4 cycles | 1 cycle at every crossing | `make test` (`test_top_pfc`) |
| mark fraction at 9 depths, 100,000 releases each | within 1 point of the curve | largest error 0.049 points over the 18 depth points, instantaneous and EWMA, every mark bit-exact | `make test` (`test_top_ecn`) |
| flops with an active enable at 10% load, whole block | at most 15% | mean 2.16%, 99th percentile 5.10%, worst cycle 7.54%; all-minimum 4.22%, all-maximum 1.96% | `make test` (`test_top_power`), `make power` |
| line and branch coverage of rtl/ | 90% each, every cover point hit | 100% of lines (555), 100% of branches (446, with 4 saturation arms excluded; 99.1% with them), all 43 cover points hit | `make coverage` |
| formal proofs | conservation, no underflow, XOFF, one answer per request | 66 proofs and tasks pass: bv_pfc XOFF and hysteresis (abc pdr, unbounded); one answer per request in order and on time for every bv_top lane (k-induction, depth 3) and readiness after reset (bounded, depth 30); conservation and counter bounds of bv_acct for batches that meet its contract (k-induction); the enqueue decision's split, charges and agreement with the specification on both lanes; the rooms it is given; the admission leaf blocks; and that a closed clock gate changes nothing, over every gate of bv_top (k-induction). `bv_commit_acct.prove` (returns never exceed their counts) times out (see known issues) | `make formal` |
| mutants killed | 30 rows, at most 2 waived | 30 rows stand, 29 run against their killing test case and one (`m006`) proved equivalent by eqy, none waived | `make mutants` |
| setup slack at 3.0 ns, slow corner, after synthesis | 0 or more | +903.8 ps on the clock-gated RTL, 174,823 cells, 16,981 registers; the paths from the reset synchronizer, unbuffered before placement, are reported apart (see known issues) | `make synth` |
| commit path alone, after synthesis | 0 or more | +1.04 ns, 74,960 cells | `make synth-commit` |
| layout, all-minimum build, unit by unit | routed, no DRC, no negative setup or hold slack at WC and BC | on the clock-gated RTL, bv_pwr (+763.2 ps WC setup, +19.5 ps BC hold), bv_pfc (+463.1, +11.1) and bv_ecn (+648.5, +0.4) routed with no DRC violation and passed; bv_stat and bv_csr still in detailed routing (1 and 5,700 violations) when the figures were taken; bv_commit not routed (see known issues) | `make pnr` |
| gate-level run from X, all-minimum build | every control output known after reset, one top-level test passing | every control output known in the 224 cycles after reset, readies up 19 cycles after release; 2,087 cycles of traffic, a PFC exchange and a commit matching the model | `make gls` |
| CI wall time | 30 minutes on 8 cores, well inside 120 on 2 | 53.5 minutes for the whole `.ci/run` on 2 cores (`taskset -c 6,7`, fresh clone, empty HOME, other cores busy with layouts): lint 18 s, elab 21 s, test 27.3 min (162 tests), coverage 2 s, formal 20.4 min, mutants 5.0 min; not measured on 8 cores for this version (see known issues) | `.ci/run` |

## Known issues

Each line is a failing check, a missed target or a part not yet built, with
its reason.

- Conservation and the counter bounds are proven of bv_acct
  (`bv_acct_update`, unbounded) for every batch that meets its batch contract,
  and bv_commit is proven to drive such batches except for one term: that no
  return of a batch is larger than the count it leaves, with the input window
  of the release decision. That task (`bv_commit_acct.prove`) does not finish
  within its 600 s limit. It runs in every `make formal` and is reported there
  as a listed known issue, and the term is checked in simulation by
  `a_formal_returns_covered` in every test.
- The enqueue decision (`bv_adm_enq`) is proven to split every admitted
  packet exactly and to charge no more than the rooms it is given, on both
  lanes and with the first lane forwarded into the second, and those rooms are
  proven to equal each limit less the count that the batch meets at S3
  (`bv_adm_rooms`), with that count taken without wrapping. That no counter
  wraps rests on the counter bounds, which are proven only for batches that
  meet the batch contract, so the charge half of the enqueue guarantee is
  still assumed by `bv_acct_update`. The bound checkers assert it in every
  simulation.
- The layout of bv_commit (38,404 cells after synthesis, at 30% utilization)
  did not finish in either attempt. The best figure is 7,834 router
  violations, at 30% of the first optimization iteration of the second
  attempt, when the kernel stopped the router for lack of memory (13.1 GB on
  a 24 GB machine shared with other builds); the first pass had left 10,288.
  Its layout treats `rst_n` as a false path, because it was synthesized
  before the reset port of a unit was timed. On the clock-gated RTL, bv_stat
  (4,074 cells) and bv_csr (15,487) had not finished detailed routing when
  the figures were taken, bv_stat at 1 violation after its later optimization iterations
  and at 5,700 after the first pass. bv_csr passed in the first
  attempt, on the RTL before clock gating (+568.8 ps WC setup, +29.7 ps BC
  hold). The logic of bv_top itself (reset synchronizer, S0 registers,
  credits and FIFOs) has no layout of its own, and each unit's ports are
  timed against a budget (a neighbour clocked 150 ps after the port, 50 ps
  for bv_pwr) rather than against its real neighbours.
- `make synth` leaves the paths from the reset synchronizer out of its
  figure. The synchronized reset reaches the reset term of every clock enable,
  and before placement its net is one inverter with thousands of loads, which
  gives -58,939.8 ps on those paths. Inside each unit laid out alone the
  reset is an input that the flow buffers and times, but the net from
  bv_rst_sync to the units in bv_top is not laid out.
- The default build is 174,823 cells after synthesis. The units that are far
  larger than their function needs are u_commit (75,252 cells), u_stat
  (31,079, most of it the 4,096-bit flop bank), u_csr (25,588) and u_pfc
  (23,557, a threshold shift and compare for each of its 32 groups).
  `make synth` reports the counts per unit.
- Saturation of the 32-bit statistics and error counters needs about 2^32
  events and is not reached in simulation. Those branch arms are excluded from
  coverage with that reason and were checked by reading the RTL only.
- Clock enables that stay open without traffic: the XOFF state gate of a
  bv_pfc group is open in every cycle in which an eligible group holds cells
  (2 flops per group), and a lane's credit gate stays open while the lane is
  full behind a stalled output (4 or 5 flops per lane). bv_pwr, bv_csr and
  bv_pfc each keep an equal reset flag of their own.
- The bound checkers start at the second edge after reset, so the first cycle
  after a reset is checked only through the outputs compared with the model.
- The shared testbench can accept two requests meant for one batch at
  different edges when one lane's ready is low. The tests that need exact
  batches hold every output ready until the batch is accepted.
- Coverage counts from time zero, so a line or branch can count as hit from
  the register contents before the first reset.
- The eight-core time of `.ci/run` was not measured on this version. The
  last eight-core run, before the suite was split into shorter items, took
  36 minutes for `make test` alone, on cores shared with a layout. On two
  cores the whole run took 53.5 minutes, of which `make formal` took 20.4,
  about half of it the 600 s time-out of `bv_commit_acct.prove`.
