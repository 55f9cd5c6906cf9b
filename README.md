# Belvedere-TM

This repository holds two blocks of one 4 x 100GbE switch pipeline, each usable
alone with its own top level, file list, registers, C register header,
documents and tests: the admission engine Belvedere-TM (`bv_top`, `rtl/bv.f`)
and the egress scheduler bv_sched (`bv_sched_top`, `rtl/sched.f`). They share
only the common wrappers in `rtl/common` (clock gate, FIFO, reset synchronizer,
RAM and credit counter) and the scripts.

## Admission engine

Belvedere-TM is the shared-buffer admission and congestion-signaling engine of
one 4 x 100GbE switch pipeline. Every cycle it takes two enqueue requests and
two releases over a buffer of 16,384 cells of 256 bytes. It answers each
enqueue with admit or drop, keeps the cell counts of every ingress priority
group and egress queue, marks ECN-capable packets on release, and sends
priority flow control requests to each MAC. The packet buffer, the egress
scheduler and the MACs sit outside it.

```
  enq0/1 rel0/1  vrd0/1 rsp0/1                               APB4
    |      |       ^      ^                                    |
 +--v------v-------+------+--+  active configuration    +------v------+
 | bv_lanes                  |<-------------------------+   bv_csr    +--> irq
 | S0, credits, FIFOs        |                          +--+---^---^--+
 +--+-----------^------^-----+                             |   |   |
    | S0        |      |                                   |   |   |
 +--v-----------+--+   |          values         +---------v-+ |   |
 |    bv_commit    +---+------------------------>+  bv_pfc   +-+---+--> pfc[p]
 | bv_adm  S1-S3   |   |                         |  XOFF,    | |   |
 | bv_acct S4      |   |                         |  timers   | |   |
 +--+--------------+   |                         +-----+-----+ |   |
    |                  | responses                     |       |   |
 +--v--------+         |                         +-----v-----+ |   |
 |  bv_ecn   +---------+                         |  bv_stat  +-+---+
 |  S4-S6    +-------------------events--------->+  bank     |
 +-----------+                                   +-----------+

 bv_top: reset synchronizer, port packing    bv_pwr: clock enables of every unit
```

### Features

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

This is release 1.0, and the `ID` register reads `0x42560100`. Every feature
above is built, each target below has its measured figure and the make target
that measured it, and the known issues that remain are listed at the end.

The behaviour at the ports and registers is specified in
`doc/interface.rst`. The units and their signals are in
`doc/microarchitecture.rst` and the unit documents beside it. Verification is
described in `doc/verification.rst`, `doc/formal.rst` and `doc/power.rst`, and
the synthesis, layout and gate-level runs in `doc/signoff.rst`.

### Measured results

Each figure was measured on the default build unless the row says otherwise,
by the make target named beside it.

| Result | Target | Measured | Make target |
|---|---|---|---|
| request to verdict | at most 6 cycles | 5 cycles, response 7 | `make test` (`test_top_latency`, `test_top_full_rate`) |
| accepted operations | 2 enqueues and 2 releases per cycle over 200,000 cycles with collisions | 2+2 in every cycle for 200,000 cycles at the top level, 35% of batches drawn with all four on one group and queue and 29,223 (14.6%) with all four there, every verdict and response matching the model | `make test` (`test_top_full_rate`) |
| lossless drops in a three-to-one incast | 0 | 0 over 528 frames, 41 threshold crossings | `make test` (`test_top_pfc`) |
| XOFF presented after the crossing update | within 4 cycles | 1 cycle at every crossing | `make test` (`test_top_pfc`) |
| mark fraction at 9 depths, 100,000 releases each | within 1 point of the curve | largest error 0.049 points over the 18 depth points, instantaneous and EWMA, every mark bit-exact | `make test` (`test_top_ecn`) |
| flops with an active enable per cycle at 10% load, whole block, mean over the run | at most 15% | mean 2.15%, 99th percentile 5.09%, worst cycle 7.53%; all-minimum 4.20%, all-maximum 1.95% (without its 8,192-bit statistics bank) | `make test` (`test_top_power`), `make power` |
| line and branch coverage of the engine's RTL | 90% each, every cover point hit | counted by `verilator_coverage` from the first reset release, every point of every build: 100% of line points (786 of 786), 99.4% of branch points (938 of 944, the 6 missed all in the all-maximum build), all 43 cover points hit, no exclusion | `make coverage` |
| formal proofs | conservation, no underflow, XOFF, one answer per request | 100 tasks pass, none undecided: bv_pfc XOFF and hysteresis (abc pdr, unbounded); one answer per request in order and on time for every lane (k-induction) and readiness after reset (bounded, depth 30); conservation and counter bounds of bv_acct (k-induction); that bv_commit only hands it batches it can take, with no return larger than its count (`bv_commit_returns`, k-induction helpers and one-step lemmas) and both halves of the enqueue guarantee (`bv_commit_enq`); the enqueue decision, its rooms and the admission leaf blocks; that a closed clock gate changes nothing (k-induction); and a bounded check of the returns from reset to depth 5 and 6 | `make formal` |
| mutants killed | 30 rows, at most 2 waived | 30 rows stand, 29 killed by their test case and one (`m006`) proved equivalent by eqy, none waived | `make mutants` |
| setup slack at 3.0 ns, slow corner, after synthesis | 0 or more | +909.8 ps, 175,841 cells, 16,981 registers; the paths from the reset synchronizer, unbuffered before placement, are reported apart (see known issues) | `make synth` |
| commit path alone, after synthesis | 0 or more | +1,040.0 ps, 74,960 cells, 4,067 registers, on the final RTL with the port budget of a unit laid out alone; the reset port reaches only asynchronous reset pins, so its report, kept apart as in `make synth`, holds no path | `make synth-commit` |
| layout, all-minimum build, unit by unit | routed, no DRC, no negative setup or hold slack at WC and BC | every unit routed with no DRC violation and passed: bv_lanes (+919.3 ps WC setup, +3.6 ps BC hold), bv_adm (+22.2, +0.7), bv_acct (+4.6, +14.7), bv_csr (+501.3, +26.6), bv_pfc (+467.6, +10.0), bv_stat (+1,274.3, +8.8), bv_ecn (+648.5, +0.4) and bv_pwr (+763.2, +19.5), every unit laid out again on the final RTL with the same figures; the reset synchronizer and port packing of bv_top are not laid out (see known issues) | `make pnr` |
| gate-level run from X, all-minimum build | every control output known after reset, one top-level test passing | on the final RTL: every control output known in the 224 cycles after reset, readies up 19 cycles after release; 2,087 cycles of traffic, a PFC exchange and a commit matching the model | `make gls` |

### Known issues

Each line is a failing check, a missed target or a part not yet built, with
its reason.

- The logic of bv_top itself (the reset synchronizer and the port packing) has
  no layout of its own, and each unit's ports are timed against a budget (a
  neighbour clocked 150 ps after the port, 50 ps for bv_pwr) rather than
  against its real neighbours. A path that crosses a unit from input to output
  in one cycle, as in bv_acct, gets 1.2 ns of the 3.0 ns period inside the
  unit under that budget.
- `make synth` leaves the paths from the reset synchronizer out of its
  figure. The synchronized reset reaches the reset term of every clock enable,
  and before placement its net is one inverter with thousands of loads, which
  gives -58,958.4 ps on those paths. Inside each unit laid out alone the reset
  is an input that the flow buffers and times, but the net from bv_rst_sync to
  the units is not laid out.
- The default build is 175,841 cells after synthesis. The units that are far
  larger than their function needs are u_commit (74,061 cells), u_stat
  (30,754, most of it the 4,096-bit flop bank), u_csr (25,738) and u_pfc
  (23,660, a threshold shift and compare for each of its 32 groups).
  `make synth` reports the counts per unit.
- The delivered synthesis flow has no RAM macro and stops at an inferred
  memory above 4,096 bits (its default `SYNTH_MEMORY_MAX_BITS`). The
  statistics bank (4 x 32 bits per group) is such a memory above 32 groups
  (`NUM_PORTS` x `NUM_PRIOS`), a plain array for a RAM macro that the
  integrator supplies, so the flow synthesizes builds of at most 32 groups and
  not the all-maximum build (64 groups, 8,192 bits). Only the default and
  all-minimum builds have been synthesized.
- The bounded check of the returns from reset (`bv_commit_bmc`) reaches depth
  6 for four counter kinds and 5 for the group reserve and the release window.
  A counter needs 7 cycles from reset to fill to its limit and drain again, so
  the check falls short of that. The same term is proven without bound by
  `bv_commit_returns`.
- The saturation tests run on the default and all-minimum builds only,
  because the all-maximum build keeps its statistics bank in an array with no
  word register to deposit into. The 4 saturation branch points of that build
  (the three error counters and the statistics write-back) and the 2 points of
  the statistics-bank forward, which `test_top_stat_flush` also reaches only
  on the other builds, are not hit there, and `c_four_ops_one_flow` and
  `c_reset_under_load` are hit on the default and all-minimum builds only.
- The model keeps the possible cut of a saturated statistic read as a range of
  counts, so a cut that falls between two events of one cycle would be
  accepted.
- Clock enables that stay open without traffic: the XOFF state gate of a
  bv_pfc group is open in every cycle in which an eligible group holds cells
  (2 flops per group), and a lane's credit gate stays open while the lane is
  full behind a stalled output (4 or 5 flops per lane).
- The bound checkers start at the second edge after reset, so the first cycle
  after a reset is checked only through the outputs compared with the model.
- The shared testbench can accept two requests meant for one batch at
  different edges when one lane's ready is low. The tests that need exact
  batches hold every output ready until the batch is accepted.
- The ports of bv_commit and bv_pwr that carry the S0 registers and the lane
  handshakes keep their `top_` prefix, although bv_lanes now drives them.

## Egress scheduler

bv_sched decides, for each egress port of the same pipeline, which queue sends
the next packet. The packet buffer sends a notice when it stores a packet,
takes the port's grants and reports the length of each granted packet when it
reads its descriptor. The MAC of each port passes on the PFC frames that the
link partner sends. Each port has four scheduling nodes and up to eight queues,
picked by strict priority and then by deficit weighted round robin at both
levels, with a token bucket per queue and a pause timer per priority.

```
  enq0/1          rpt[p]        rxpfc[p]                   APB4
    |               |              |                         |
 +--v-----------+   |       +------v-------+          +------v------+
 | bv_sched_    |   |       | bv_sched_    |          | bv_sched_   +--> irq
 | backlog      |   |       | pause        |          | csr         |
 | packet counts|   |       | tick, timers |          | registers   |
 +--+-------^---+   |       +------+-------+          +------+------+
    |       |       |              | paused                  | configuration
    |nonempty pick  |              |                         | and status
 +--v-------+-------v--------------v-------------------------v--+
 | bv_sched_arb, one per port                                   |
 | node pick, queue pick, deficits, grant register,             +--> grant[p]
 | 32 outstanding grants, report intake                         |
 +--------------------+-------------------------^---------------+
                      | charges                 | conform
               +------v-------------------------+--+
               | bv_sched_shaper: token buckets    |
               +-----------------------------------+

 bv_sched_top: reset synchronizer, input ready flag, port packing
```

### Features

- One grant per port per cycle, picked in one cycle over two levels: the strict
  member of highest index, else DWRR among the eligible members, with byte
  deficits at the node and the queue level, refills that lose no cycle, and a
  deficit floor that only configuration changes under outstanding grants can
  reach.
- Charges on reports in grant order, with up to 32 grants outstanding per port;
  a zero-length report keeps the outstanding list in step.
- A token bucket per queue in wire bytes (the reported length plus a per-port
  overhead), with 16 fractional bits of rate.
- Received PFC: a pause timer per port and priority, counted in pause quanta
  from a fractional tick, and loaded with `0xFFFF` by a reset of the scheduler,
  so the reset does not cut short a pause received before it.
- Two enqueue notices per cycle, and every enqueue, report and PFC input ready
  in every cycle outside reset.
- APB4 registers with `pslverr`, fields locked while their port is enabled,
  sticky error bits with interrupt enables, and status reads of every count,
  deficit, token bucket and pause timer. The C header
  `include/bv_sched_regs.h` is generated from the same include file by
  `scripts/gen_regs_h.py`.
- The same build parameters as the engine, with the same three shipped builds.

This is release 1.0 of bv_sched, and its `ID` register reads `0x42530100`.
Every feature above is built, each target below has its measured figure and
the make target that measured it, and the known issues that remain are listed
after them. The behaviour at the ports and registers is specified in
`doc/sched_interface.rst`, the units in `doc/sched_microarchitecture.rst` and
the documents beside it, verification in `doc/sched_verification.rst` and
`doc/sched_formal.rst`, and synthesis, layout and the gate-level run in
`doc/signoff.rst`.

### Measured results

Each figure was measured at the top level of bv_sched by the test named,
which `make test` runs, or by the make target named, on the default build
unless the row says otherwise.

| Result | Target | Measured | Test or target |
|---|---|---|---|
| notice to presented grant, idle enabled port | at most 3 cycles | 1 cycle for every notice, on every port and queue of the three builds (48, 4 and 96 notices) | `test_notice_to_grant_latency` |
| work conservation | a grant loaded in every cycle that the throughput rule allows, all ports, 100,000 cycles, random readies | no allowed cycle missed in 106,044 over 100,000 cycles on 4 ports, grant readies random on three of them and always high on the fourth, and no grant loaded where the rule allowed none | `test_work_conservation` |
| one queue of 64-byte frames, line-rate MAC, reports 64 cycles after the take | line rate | 0.99997 to 1.00004 of line rate (0.446 grants a cycle) on each of 4 ports over 19,999 cycles, and no port more than 0.12 grants short of line rate over the window | `test_line_rate_64_byte_reports_64_late` |
| DWRR byte shares, unequal quanta, lengths 64 to 9,216 bytes, reports 1 to 64 cycles late | within 1 percentage point over 100,000 grants a port, at node and queue level | largest error 0.186 points over 100,000 grants on each of 2 ports, with a zero-length report in the run | `test_dwrr_byte_shares` |
| shaped wire rate at 1%, 10%, 50% and 100% of the port rate, 64-byte frames, burst 4,096 bytes, reports 1 to 4 cycles after the take at 1% and 10% and 1 to 64 at 50% and 100% | within 1% over 10,000 packets | 1.00000, 1.00000, 1.00000 and 1.00001 of the configured rate over 10,090 to 10,319 packets each, all-minimum build | `test_shaped_wire_rate_64_byte` |
| the same with mixed lengths (64 to 16,383 bytes) | within 1% over 10,000 packets | 1.00000, 1.00000, 1.00001 and 0.99998 over 10,092 to 10,322 packets each, all-minimum build | `test_shaped_wire_rate_mixed` |
| pause | no pick of a paused priority from the cycle after the frame, a pause lasts its time within one tick, a zero-time frame resumes in the next cycle, a reset keeps a pause | 32, 8 and 64 timed pauses on the default, all-minimum and all-maximum builds, each ending within its tick; zero-time frames and `PAUSE_CLEAR` resume in the next cycle; after a reset 200 cycles into a 1,000-quantum pause, the priority stayed paused until a zero-time frame or `PAUSE_CLEAR` at least 3,000 cycles later (resuming in the next cycle) or, with `PAUSE_INCR` raised to `0xFFFF`, until the `0xFFFF` loaded by the reset ran out (within one tick), while another priority was granted | `test_pause_timing` |
| strict priority | an eligible strict queue or node never passed over | no violation in 24,968, 5,905 and 24,928 picks on the three builds | `test_strict_priority` |
| model against the RTL | every grant and status read matching | about 20,000 cycles of random traffic on each of the three builds, every grant, `irq` and read matching | `test_random` |
| deficit and token bounds | a deficit never above 1,048,575 and held at -2,097,152, tokens never above 1,048,575 bytes and held at -2,097,152 bytes | every floor reached through the ports on the three builds (a queue made a DWRR member, a queue moved to another node and a node made a DWRR member, each with 32 grants of 16,383 bytes outstanding, and shaping switched on under outstanding grants), read back and held; the queue floor and the moved queue's node floor recovered under traffic and the token floor refilled, while the node made a DWRR member was not run on after its floor; a deficit and a bucket of exactly 1,048,575 bytes; the upper bounds proven (below) | `test_sched_bounds`, `make formal` |
| line and branch coverage of bv_sched's RTL | 90% each, every cover point hit | counted by `verilator_coverage` from the first reset release over the three builds: 100% of line points (195 of 195) and of branch points (344 of 344), all 25 cover points hit on every build that must hit them, one exclusion (a loop that has no iteration at eight priorities) | `make coverage` |
| formal proofs, 2 ports and 4 queues | eligibility of every pick, counts, work conservation, strict order, pause, the outstanding list, deficit and token bounds | 10 tasks pass in 61 s of the formal run, 9 of them proofs without a bound and one a cover task that reaches every case of the arbiter from reset within 36 steps: at the arbiter alone, a pick names only an eligible queue of the picked node, work conservation, strict order at both levels and the refill rule (`bv_sched_arb.pick`), the outstanding list never overflows, its count equals its entries and a report charges the oldest grant (`list`), every deficit at most 1,048,575 with the update rule and its floor (`deficit`), each by k-induction; at the top level, every pick's queue non-empty, unpaused, conforming and on an enabled port, and a frame binding from the next cycle (`bv_sched_top.picks`); counts equal accepted notices less picks (`bv_sched_backlog`, abc pdr), timers as the specification gives them (`bv_sched_pause`, abc pdr) and tokens never above the largest burst (`bv_sched_shaper`) | `make formal` |
| mutants killed | 30 rows, at most 2 waived | 30 rows stand and all are killed by their tests, none waived; 4 rows of the first draw did not build, and 2 left when their lines were removed | `make mutants` |
| setup slack at 3.0 ns, slow corner, after synthesis | 0 or more | +522.0 ps, 86,595 cells (35,661 in the shaper), 6,641 registers, on the final RTL | `make synth-sched` |
| layout, all-minimum build whole and the arbiter at eight queues | routed, no DRC, no negative setup or hold slack at WC and BC | both routed with no DRC violation and passed on the final RTL at 3.0 ns: the all-minimum build whole (14,041 cells after synthesis) +650.1 ps WC setup, +13.8 ps BC hold; the arbiter alone (9,097 cells) +52.1 ps WC setup, +17.7 ps BC hold; the second attempt, with a 40 ps hold margin for outputs straight from flops | `make pnr-sched` |
| gate-level run from X, all-minimum build | every control output known after reset, one top-level test passing | on the final RTL, 14,041 cells: every control output known in every cycle from reset on, readies up at the third edge after release; 7,032 cycles of traffic with a reset under traffic, 3,004 grants, 2,974 reports, 39 PFC frames and 199 register accesses matching the model | `make gls-sched` |

### Known issues

- The proofs hold at the formal size (2 ports, 4 queues, `NUM_CELLS` 15). The
  eight-queue pick and the shipped builds are checked by the concurrent twins
  of the properties in simulation only.
- The proofs show that no pause timer is cleared without a `PAUSE_CLEAR`
  write, but not that every completed write clears, and not that a frame
  offered while `rxpfc_ready` is low leaves the timers alone. The first is
  checked by `test_pause_timing`. No test offers a frame while
  `rxpfc_ready` is low.
- The arbiter's proofs assume that its locked configuration changes only
  while `cfg_enable` is low, and allow a change at the edge that raises it,
  which the register block never makes. The shaper's floor property is
  checked only at edges that charge the queue.
- The gate-level run is functional (zero-delay cell models, the netlist
  before placement), on one seed of the one-port build.
- `bv_sched_deficit` takes no parameter, so its coverage points are shared by
  the default and all-maximum builds, and a point hit on one counts for both
  in the merged figure. The per-build figures are reported apart.
- The shaper is still the largest unit (35,661 of 86,595 cells). Each queue
  keeps a 39-bit refill adder, its charged sum and two compares of its
  tokens with its burst, one of them only for the clock enable of a full
  bucket.
- The 64-cycle report rule of the buffer is asserted by `test_sched_bounds`
  only. The other tests keep their report delays within it by construction.

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang,
SymbiYosys and eqy, Icarus Verilog 13, Python 3.11 with cocotb 2.1.0, pytest
and NumPy, and the OpenROAD flow with the ASAP7 platform. `.ci/run` installs
the Python packages and runs the CI targets.

| Command | What it does | In CI |
|---|---|---|
| `make test` | unit and top-level tests of both blocks (pytest, cocotb on Verilator, bound SVA checkers on), collecting the coverage of both; this is the test command | yes |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds of each block | yes |
| `make elab` | Yosys elaboration of the three builds of each block, failing on latches outside the clock gate, loops, undriven and multiply driven nets | yes |
| `make coverage` | merges the coverage of each block from `make test` and checks lines, branches and cover points, one report a block | yes |
| `make formal` | SymbiYosys proofs of the engine at 2 ports, 2 priorities and 6-bit counters, and of bv_sched at 2 ports, 4 queues and 4-bit counts | yes |
| `make mutants` | runs the table of deliberate test bugs in `dv/mutants/mutants.tsv`, 30 standing rows for each block | yes |
| `make power` | enabled-flop fraction at 10% load with the CG_FORCE comparison (also inside `make test`) | no |
| `make synth` | OpenROAD flow synthesis of the engine's default build, OpenSTA at the slow corner, cells per unit | no |
| `make synth-commit` | the same synthesis and check for bv_commit alone, with the port budget of a unit | no |
| `make synth-sched` | the same for the default build of bv_sched | no |
| `make pnr` | the engine's all-minimum build laid out unit by unit (`pnr-lanes`, `pnr-adm`, `pnr-acct`, `pnr-csr`, `pnr-pfc`, `pnr-ecn`, `pnr-stat`, `pnr-pwr`) | no |
| `make gls` | the engine's synthesized all-minimum netlist in Icarus, from X and with top-level traffic | no |
| `make pnr-sched` | bv_sched's all-minimum build laid out whole (`pnr-sched-min`) and its arbiter alone at eight queues (`pnr-sched-arb`) | no |
| `make gls-sched` | the same gate-level run for bv_sched's all-minimum build | no |

The whole `.ci/run` was run once on a fresh clone of commit 6df00f9 with an
empty HOME, pinned to two cores (`taskset -c 6,7`, the other cores busy with
`make pnr`), and passed in 56.6 minutes against the aim of staying within 90
minutes on two cores: lint 22 s, elab 20 s, test 30.7 min (290 tests),
coverage 16 s (both blocks), formal 18.4 min (110 tasks) and mutants 6.5 min
(60 rows). Its CPU time was not measured. After it, only documents changed.
