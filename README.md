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
 +---+--------+---+                                 +--+---^---^--+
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
                      response FIFOs            bv_pwr: clock enables
                          rsp0/1
```

## Features

- Two enqueue verdicts and two releases accepted in every cycle, with no stall
  after acceptance and a request-to-verdict latency of 5 cycles.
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
  (`include/bv_regs.h`).
- Build parameters `NUM_PORTS` (1 to 8), `NUM_PRIOS` (4 to 8) and `NUM_CELLS`
  (4,096 to 65,536). The shipped builds are the default (4, 8, 16384), the
  all-minimum (1, 4, 4096) and the all-maximum (8, 8, 65536).

The behaviour at the ports and registers is specified in
`doc/interface.rst`. The units and their signals are in
`doc/microarchitecture.rst` and the unit documents beside it.

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang,
Python 3.11 with cocotb 2.1.0, pytest and NumPy, and the OpenROAD flow with
the ASAP7 platform. `.ci/run` installs the Python packages and runs the CI
targets.

| Command | What it does |
|---|---|
| `make test` | unit and top-level tests (pytest, cocotb on Verilator, bound SVA checkers on); this is the test command |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds |
| `make elab` | Yosys elaboration of the three builds, failing on latches outside the clock gate, loops, undriven and multiply driven nets |
| `make mutants` | runs the mutant table of `dv/mutants/mutants.tsv` |
| `make synth` | OpenROAD flow synthesis of the default build and OpenSTA at the slow corner |
| `make synth-commit` | the same for the commit path alone |
| `make pnr` | the flow to a routed layout, outside CI |

## Measured results

Each figure was measured on the default build unless the row says otherwise,
by the make target named beside it.

| Result | Target | Measured | Make target |
|---|---|---|---|
| request to verdict | at most 6 cycles | 5 cycles, response 7, with both enqueue lanes accepted every cycle | `make test` (`test_top_latency`) |
| accepted operations | 2 enqueues and 2 releases per cycle | 2+2 every cycle for 200,000 cycles with same-group and same-queue collisions at the commit path; 3,000 cycles at the top level | `make test` (`dv/unit/commit`, `test_top_latency`) |
| setup slack at 3.0 ns, slow corner, after synthesis | 0 or more | +905 ps, 172,748 cells, 16,987 registers | `make synth` |
| commit path alone | 0 or more | +1.02 ns, 74,177 cells | `make synth-commit` |
| lossless drops in a three-to-one incast | 0 | 0 over 528 frames, 41 threshold crossings | `make test` (`test_top_pfc`) |
| XOFF presented after the crossing update | within 4 cycles | 1 cycle at every crossing | `make test` (`test_top_pfc`) |
| mark fraction at 9 depths, 100,000 releases each | within 1 point of the curve | largest error 0.10 points, instantaneous and EWMA, every mark bit-exact | `make test` (`test_top_ecn`) |
| flops with an active enable at 10% load | at most 15% | 0.67% mean for bv_ecn and bv_stat, 53% to 69% for the whole block (see known issues) | `make power` |

## Known issues

Each line is a failing check, a missed target or a part not yet built, with
its reason.

- Clock gating covers bv_ecn and bv_stat only. The registers of bv_commit,
  bv_csr, bv_pfc and bv_top still run on the free clock, so the whole block
  enables 53% to 69% of its flops per cycle at 10% load, against the 15%
  target (`make power`). The enable ports those units need are listed in
  `doc/power.rst`.
- The worst cycle of bv_stat enables 77% of its flops, because a bank access
  clocks the whole array of `bv_ram_1r1w`, which has no per-word gates.
- The top level has no 200,000-cycle full-rate test yet. That length runs at
  the commit path only.
- `make pnr` has not been run to a routed layout. The all-minimum build
  synthesizes to about 75,000 cells, past the 40,000 at which the layout must
  go unit by unit, and the unit-by-unit configuration is not written. The
  gate-level run from X in Icarus has not been done either.
- The default build is 172,748 cells after synthesis, far above the plan's
  estimate of 60,000 to 70,000. The commit path alone is 74,177 cells
  (`make synth-commit`).
- `make coverage` does not exist yet, so line, branch and cover-point coverage
  are not measured and not in CI.
- The mutant table (`dv/mutants/mutants.tsv`, 30 rows of deliberate test bugs)
  has been drawn but not run, so no unit's share is in CI yet.
- No formal proof has landed. Conservation, no underflow and XOFF at the
  threshold are checked in simulation by the bound checkers only, and
  `make formal` does not exist yet.
- Saturation of the 32-bit statistics and error counters needs about 2^32
  events and is not reached in simulation. It was checked by reading the RTL
  only.
- CI takes longer than the ten minutes aimed at. One run of `.ci/run` took
  about 12 minutes on 8 cores (lint 12 s, elab 13 s, 104 tests in 677 s),
  most of it the 200,000-cycle commit-path run and the two marking sweeps.
