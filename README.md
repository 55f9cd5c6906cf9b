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
| formal proofs | conservation, no underflow, XOFF, one answer per request | bv_pfc XOFF and hysteresis unbounded (abc pdr), one answer per request in order and on time for every bv_top lane (k-induction, depth 3), readiness after reset (bounded, depth 30) and the admission leaf blocks all pass; the commit-path conservation and no-underflow proof times out (see known issues) | `make formal` |
| mutants killed | 30 rows, at most 2 waived | 30 rows stand, 29 run against their killing test case and one (`m006`) proved equivalent by eqy, none waived | `make mutants` |
| setup slack at 3.0 ns, slow corner, after synthesis | 0 or more | +903.8 ps on the clock-gated RTL, 174,823 cells, 16,981 registers; the paths from the reset synchronizer, unbuffered before placement, are reported apart (see known issues) | `make synth` |
| commit path alone, after synthesis | 0 or more | +1.04 ns, 74,960 cells | `make synth-commit` |
| layout, all-minimum build, unit by unit | routed, no DRC, no negative setup or hold slack at WC and BC | bv_csr, bv_pfc and bv_pwr routed with no DRC violation and positive setup and hold slack at WC and BC, on the RTL before this session's clock gating; bv_commit, bv_ecn and bv_stat not yet (see known issues) | `make pnr` |
| gate-level run from X, all-minimum build | every control output known after reset, one top-level test passing | every control output known in the 224 cycles after reset, readies up 19 cycles after release; 2,087 cycles of traffic, a PFC exchange and a commit matching the model | `make gls` |
| CI wall time | 30 minutes on 8 cores, well inside 120 on 2 | on 8 cores shared with a layout, `make test` alone took 36 minutes (112 tests); on 2 loaded cores, timed target by target, the suite took 44 minutes, `make mutants` 7 and `make formal` about 12 (see known issues) | `.ci/run`, `taskset -c 0,1` |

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
- The layout was started on the RTL as it stood before bv_commit, bv_top,
  bv_csr, bv_pfc and the statistics bank were put behind clock gates, and the
  clock-gated RTL has not been laid out. Of the units, bv_csr (WC setup
  +568.8 ps, BC hold +29.7 ps), bv_pfc (+500.0 ps, +33.5 ps) and bv_pwr
  (+972.4 ps, +27.2 ps) were routed with no DRC violation. bv_commit (38,052
  cells at that size) was stopped in its first detailed-routing pass, at 80%
  with 6,041 violations after 27 minutes, on a machine shared with the other
  builds. bv_ecn stopped in clock-tree synthesis, where hold repair reached the
  buffer limit on inputs that feed its curve registers directly (worst hold
  -181 ps). Each port of a unit laid out alone gets the 50 ps minimum input
  delay of bv_top's ports, which does not model the clock-tree delay of the
  neighbouring register, so the SDC has to describe that neighbour before the
  unit can be closed. bv_stat had not finished when the session's figures were
  taken. The logic of bv_top itself (reset synchronizer, S0 registers, credits
  and FIFOs) has no layout of its own.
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
- CI is slower than the half hour aimed at on eight cores, mostly because of
  the two 100,000-release marking sweeps and the three power runs. `.ci/run`
  was run once, on eight cores shared with a layout. The two-core figure is
  the sum of the targets timed alone with `taskset -c 0,1` on a machine shared
  with other jobs, with the suite timed before the last clock-gating merge,
  and not one run of `.ci/run`.
