Belvedere-TM formal verification
================================

The proofs run SymbiYosys on bv_pfc, on the commit path (bv_commit, which holds
bv_adm and bv_acct), on the request lanes (bv_lanes, inside bv_top) and on the
clock gates of the whole of bv_top. Every harness
elaborates the design at 2 ports, 2 priorities and ``NUM_CELLS`` = 32, so every
count is 6 bits wide. Each proof is a ``.sby`` file in ``formal/``, or one task
of it, and its harness is a module ``formal/bv_*_formal.sv`` written with
immediate assertions. ``make formal`` runs every proof into ``build/formal/``
and prints one line per proof with its status and wall time.

A proof passes only when SymbiYosys reports PASS. An error, an unknown result
of an induction step, a failed assertion or a time-out (``FORMAL_TIMEOUT``,
600 s per proof) fails the target. A proof named in ``FORMAL_KNOWN`` of
``formal/formal.mk`` is reported and does not fail it, and that list is empty.
``make formal`` runs as many proofs at once as ``make`` has jobs, which is
``nproc`` unless ``JOBS`` is given.

Harnesses
---------

Every harness drives all inputs of its unit freely in every cycle. Reset is
asserted in the first cycle only (in ``bv_gate_formal`` it is also free after
that), and registers without reset start from any value. Configuration inputs may change in any cycle, so every shrink of a pool,
a reserve or a limit below its use is covered.

.. list-table::
   :header-rows: 1

   * - Harness
     - Unit
     - Assumes
   * - ``bv_pfc_formal``
     - bv_pfc
     - nothing beyond reset. Counts, pool use and configuration take any value
       in every cycle.
   * - ``bv_acct_update_formal``
     - bv_acct
     - the ingress half of the configuration rule, the proven contract of the
       slot totals, the batch contract and the charge half of the enqueue
       guarantee below
   * - ``bv_commit_formal``
     - bv_commit
     - the proven contracts of the release decision and the slot totals, the
       contract window of the release decision proven by
       ``bv_commit_returns``, the split half of the enqueue guarantee and the
       counter bound proven by ``bv_acct_update``
   * - ``bv_commit_returns_formal``
     - bv_commit
     - nothing beyond reset in its helper task. The other tasks assume the
       helpers, the proven contracts of the release decision and the slot
       totals, the split and the counter bound of the batch in S3, and the
       lemmas of the tasks before them.
   * - ``bv_top_formal``
     - bv_top
     - nothing beyond reset. APB accesses, PFC ready and every request and
       output ready are free.
   * - leaf and decision-block harnesses
     - bv_adm_fwd, bv_adm_grp, bv_adm_que, bv_adm_ret, bv_adm_rls, bv_acct
     - nothing. Each contract holds only inside the input window its caller
       guarantees, and the caller asserts that window.
   * - ``bv_adm_enq_formal``
     - bv_adm_enq
     - the proven contracts of bv_adm_fwd, bv_adm_grp and bv_adm_que, and the
       carry-save steps proven by the ``rooms`` task of the same proof
   * - ``bv_adm_enq_window_formal``
     - bv_adm
     - nothing beyond reset. Every input of bv_adm is free.
   * - ``bv_adm_rooms_formal``
     - bv_commit
     - nothing beyond reset. The checks of bv_adm_enq and bv_adm_rls and the
       slot totals of bv_acct are cut and left free.
   * - ``bv_commit_enq_formal``
     - bv_commit
     - in ``window`` nothing beyond reset. The other tasks assume the proven
       contracts of bv_adm_enq, the operand rooms and the slot totals, the
       window of ``window`` and the counter bound of the cycle before (see
       Enqueue guarantee)
   * - ``bv_commit_bmc_formal``
     - bv_commit
     - both halves of the enqueue guarantee, the proven contract of the release
       decision, the ingress half of the configuration rule and the counter
       bound of the cycle before (see Bounded returns)

The configuration rule is stated on the counts the harness can see. In every
cycle, the sum over the groups of ``max(reserve, GR)``, plus
``max(SHARED_POOL_SIZE, US)``, plus ``max(HDRM_POOL_SIZE, UH)``, is at most
``NUM_CELLS``. Each limit in it is the largest value the limit took in the
current cycle and the three cycles before, because a batch reads its
configuration at S0 and charges the counters four cycles later. A shrinking
limit therefore keeps counting at its old size for three cycles, which is
slightly stricter than the specification's rule. The egress half of the rule is
not assumed.

Clock gates
~~~~~~~~~~~

Every proof reads ``formal/bv_clk_gate_open.v`` in place of the gate of
``rtl/common``. It defines ``bv_clk_gate`` with ``gclk`` equal to ``clk``, and
``read_slang --blackboxed-module bv_clk_gate`` makes every instance use it, so
every gated register clocks in every cycle and loads only under its own
enable. The proofs therefore cover the logic with every clock enable high, as
with ``CTRL.CG_FORCE`` set. ``bv_gate_hold`` proves that a closed gate changes
nothing, so the results also hold for the design with working gates.

A harness connects no ``pwr_*_en`` port of its unit. ``formal/enables.ys``
ties every such port left undriven to 1 after flattening, so a new enable port
needs no change to any harness. Changing ``-one`` to ``-anyseq`` in that file
drives them freely instead. Any other input a harness leaves open is driven
freely, as ``pwr_force`` of bv_pfc is in ``bv_pfc_xoff``. Inside bv_top the
enables come from bv_pwr and the units themselves.

The gate latches its enable while ``clk`` is low, so a register behind it loads
at a rising edge exactly when the enable was high in the cycle that ended at
that edge. ``bv_gate_hold`` elaborates the whole of bv_top at the formal size
in the harness ``formal/bv_gate_formal.sv``, which drives every input freely
and asserts reset in the first cycle. Reset is free after that, so a reset in
any later cycle is covered as well. In every cycle, for every gate whose
``en | test_en`` is low, the proof asserts that every flop behind the gate has
its D input equal to its Q output, so the flop would keep its value if it were
clocked. The design with working gates and the design with every gate open
then pass through the same states and drive the same outputs, by induction
over the cycles. The enables are covered wherever they are formed, in bv_pwr,
in the units and in the FIFO, credit and RAM wrappers, together with the state
they are formed from.

The assertions are built from the netlist by ``formal/bv_gate_hold.tcl``, so a
new register or gate needs no change to the harness. The script runs right
after ``proc`` and ``flatten``, with every ``bv_clk_gate`` kept as a cell, and
before any optimization that could merge a flop or move its enable. It matches
the clock of each flop with the ``gclk`` of exactly one gate or with
``clk_core``, adds one assertion per gate over every flop behind it, named
``gate_hold.`` followed by the gate's instance path, and the gates are then
flattened to the open model. At the formal size it finds 252 gates with 547
flop cells (6,306 bits) behind them, and 32 flop cells (56 bits) on
``clk_core``, one of which is the harness's own. The memory of the statistics
bank is built from flops at this size, so each of its words is checked behind
its own gate. The script stops the proof with an error if it finds any of the
following:

- no gate, or no flop behind any gate
- a flop clocked by anything other than ``clk_core`` or the output of a gate,
  or a gate clocked by anything other than ``clk_core``
- two gates that drive one clock, a gate with no flop behind it, or a flop
  behind a gate that samples the falling edge
- a flop other than ``$dff``, ``$dffe``, ``$adff`` or ``$aldff``, or a memory,
  latch or other storage cell
- a task whose patterns select no gate

Before the match, ``opt_clean`` removes storage that nothing reads. These are
the latches slang infers for the loop variables of combinational blocks in
bv_csr_cfg and the flops it infers for function locals in clocked blocks of
bv_acct, bv_adm_operands and bv_ecn_lfsr. Synthesis removes them too.

A flop with an asynchronous reset takes its reset value while its reset is
asserted, whether it is clocked or not, so its check applies in the cycles
where its reset is released. A flop without reset is checked in every cycle,
reset included, and every flop starts from any value.

Several enables read copies of state held in another unit, or registers that
match the load condition only in reachable states, so the checks alone are not
inductive. The harness adds the following helper assertions, which are proven
together with the checks.

.. list-table::
   :header-rows: 1

   * - Helper assertion
     - Needed by
   * - bv_pwr's ``rel_valid_s4`` and ``rel_valid_s5`` equal ``valid_s4`` and
       ``valid_s5`` of each bv_ecn lane. A compare flag of bv_ecn at S4 or S5
       implies that of bv_pwr, which implies the lane's valid.
     - S5 stage, curve S5 registers and LFSR of bv_ecn, mark accumulators of
       bv_stat
   * - The two-cycle commit delays of bv_pwr and bv_ecn are equal.
     - batch curve copy of bv_ecn
   * - At S3 the effective, drop and headroom overflow flags of a lane imply
       its valid.
     - counter sets and pools of bv_acct, drop and overflow accumulators of
       bv_stat
   * - A valid lane at S1, S2 or S3 names a group of its ingress port and a
       queue of its egress port (the index divided by ``NUM_PRIOS`` equals the
       port).
     - port totals of bv_acct
   * - In the statistics state of bv_csr, the captured access is a read with
       no error and selects no global register.
     - error counters and configuration shadows of bv_csr

The proof is split into five tasks by the instance path of the gate:
``commit``, ``csr``, ``ecn`` and ``stat`` take the gates of those units, and
``lanes`` takes every other gate (the S0 registers, credits and FIFOs of
bv_lanes and the gates of bv_pfc). The patterns split the 252 gates into 36, 122,
16, 34 and 44, in that order, and each task logs its count. Every task
elaborates the whole of bv_top and identifies every gate and flop, but asserts
only the checks of its own gates together with every helper, so the cone of
influence is much smaller than the design. Each task is 2-inductive with yices.
One task over every gate, run before the bv_csr helper was added, spent 6
minutes in its induction step before it reached the failure that this helper
removes. The model build takes most of the time of each task, 74 to 90 s of
process time in Yosys before the solver starts. The times of the five tasks
under Results come from one run of ``make -f formal/formal.mk -j2`` with only
these tasks as goals, on the same shared machine at a load average near 15.
Together they used 660 s of process time, and the longest task 153 s.

Undefined values are driven freely. The out-of-range bits of every variable
part select (``$shiftx``, mapped to gates first) and every other ``x`` of the
netlist become ``$anyseq`` before the logic is optimized, so the proof rests on
no choice of a don't-care value that synthesis could make differently. This
frees about 51,000 bits at the formal size, nearly all of them from the part
selects, and costs time. With the undefined bits resolved by ``opt -full``
instead, as in the other proofs, the five tasks used 384 s of process time in a
run on the same machine.

Two enable faults were put into a copy of the RTL and run once, outside
``make formal``. With the release lanes left out of ``pwr_pool_en`` the task
``commit`` fails on ``u_acct.u_pool_gate``, and with ``rd_en`` left out of the
head enable of bv_fifo the task ``lanes`` fails on the ``u_ctrl_gate`` of a
FIFO. A flop clocked from a gate output through an XOR stops ``lanes`` in the
script.

The proof has the following limits:

- It covers the formal size only. A build whose statistics bank exceeds 4,096
  bits builds the bank as a plain array, whose words are not behind gates, and
  no such build is elaborated here.
- It works on the model with one clock, where the enable is the value in the
  cycle that ends at the edge. That the enable settles before the edge reaches
  the gate is a timing check, and the ``ICGx1_ASAP7_75t_R`` cell used under
  ``BV_ASAP7`` is not modelled.
- Every instance ties ``test_en`` low. The checks include it, so scan would
  need no change to them.
- A unit proof holds for the gated unit inside bv_top, because the open unit
  does not depend on its enables and the gated bv_top behaves as the open one.
  It does not hold for a gated unit alone with enables other than those of
  bv_pwr.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine and depth
   * - ``bv_pfc_xoff``
     - bv_pfc. In every cycle in which an eligible group is at or above its set
       condition (``GH > 0`` or ``GS > 0`` and ``GS >= TG``), its next XOFF
       state is set, and ``X`` is set in the next cycle. A group in XOFF stays
       in it until it falls below the XON level, and a group below the XON
       level and below its threshold is cleared. An eligible empty group with
       ``X`` clear stays clear, an ineligible group leaves XOFF after one
       cycle, ``X`` follows the state rule of the specification exactly, a
       change of ``X`` is pending and a stalled request stays pending.
     - abc pdr, unbounded
   * - ``bv_gate_hold.commit``, ``.csr``, ``.ecn``, ``.stat``, ``.lanes``
     - bv_top. In every cycle, every flop behind a gate of the task whose
       ``en | test_en`` is low has D equal to Q, unless its asynchronous reset
       is asserted. See Clock gates above.
     - smtbmc yices, k-induction, depth 2
   * - ``bv_acct_update``
     - bv_acct. Cells are conserved across simultaneous charges and returns.
       The sums of group counts, queue counts, ingress port totals and egress
       port totals are equal, each port total equals its groups or queues, and
       ``US``, ``UH`` and the egress shared use each equal the sum of their
       per-group or per-queue counts. Every counter moves by exactly the lanes
       that hit it and stays within 0 to ``NUM_CELLS``, and the batch in S3
       leaves every counter within 0 to ``NUM_CELLS``, so none underflows or
       wraps. Each property is a task of its own.
     - smtbmc yices, k-induction, depth 1, 20 tasks, and one cover task
   * - ``bv_commit_acct``
     - bv_commit. The batch in S3 meets the batch contract of the counter bank.
       An effective request fills both views and names the ports of its group
       and queue (``split``), a release answered with an error changes no
       counter and an enqueue that is not admitted charges nothing
       (``verdicts``), the S2 counts of the release lanes are the counts of
       the counters (``stage2``), and the S1 and S2 fields are well formed and
       the S1 counts fetched right (``fields``), and the S2 and S3 registers
       load their next values (``regs``). That no return is larger than
       the count it leaves, and the contract window of the release decision,
       are proven by ``bv_commit_returns``.
     - smtbmc yices, k-induction, depth 1, 5 tasks
   * - ``bv_commit_returns``
     - bv_commit. The counts the release decision forwards lie in the window
       of its contract, and no return of the next batch is larger than the
       count it leaves. See Release returns.
     - smtbmc yices, k-induction, depth 2 for the helpers, and smtbmc
       bitwuzla, one step, for the other 20 tasks
   * - ``bv_top_lanes.order``
     - bv_top. Every accepted enqueue gets exactly one verdict and every
       accepted release exactly one response, in acceptance order per lane. A
       request's answer is not valid before its latency and is valid with its
       tag in the cycle its latency ends if every earlier answer of its lane has
       been taken (after ``n + 4`` for a verdict, after ``n + 6`` for a
       response). Once the statistics bank is ready it stays ready, and from
       the cycle after, every request ready stays high while its output has
       taken every answer.
     - smtbmc yices, k-induction, depth 3
   * - ``bv_top_lanes.ready``
     - bv_top. With every output ready held high since reset, every request
       ready is high ``NUM_STAT + 8`` edges after the release of reset.
     - smtbmc yices, bounded, depth 30
   * - ``bv_adm_rls``
     - bv_adm_rls gives the count check and the returns of both release lanes
       of the specification, lane 1 after lane 0.
     - smtbmc bitwuzla, one step
   * - ``bv_adm_fwd``
     - bv_adm_fwd carries base plus returns less charges, modulo 2^13.
     - smtbmc bitwuzla, one step
   * - ``bv_adm_ret``
     - bv_adm_ret gives the count checks and the return order headroom,
       shared, reserve.
     - smtbmc bitwuzla, one step
   * - ``bv_adm_grp``
     - bv_adm_grp gives the reserve, shared and headroom split, the pool and
       headroom checks and the shared case of the specification.
     - smtbmc bitwuzla, one step per task
   * - ``bv_adm_que``
     - bv_adm_que gives the queue reserve split and the threshold check.
     - smtbmc bitwuzla, one step
   * - ``bv_adm_enq``
     - bv_adm_enq gives the enqueue guarantee of both lanes and the verdicts
       and parts of the specification's enqueue rule, lane 1 after lane 0.
     - smtbmc bitwuzla, one step per task
   * - ``bv_adm_enq_window``
     - bv_adm presents bv_adm_enq the operand window of its contract.
     - smtbmc yices, k-induction, depth 2
   * - ``bv_adm_rooms.helpers``
     - bv_commit. The S1 and S2 registers of every valid enqueue lane agree
       with the counters and the limits its batch read.
     - smtbmc yices, k-induction, depth 2
   * - ``bv_adm_rooms.lanes``, ``.pools``, ``.pairs``
     - bv_commit. The rooms forwarded to bv_adm_enq equal the limit each
       batch read less the count it meets in S3, and lanes of one group or
       queue are given equal rooms. See Operand rooms.
     - smtbmc bitwuzla, one step under the helpers
   * - ``bv_acct_slots``
     - every update slot of bv_acct carries the whole change of the counter it
       targets.
     - smtbmc yices, one step
   * - ``bv_commit_enq.window``
     - bv_commit. bv_adm_enq is given operands inside its contract window.
     - smtbmc yices, k-induction, depth 2
   * - ``bv_commit_enq.split``, ``.carried``
     - bv_commit. The split half of the enqueue guarantee, and the pool use
       carried for the statement of ``bv_adm_rooms`` does not wrap. See
       Enqueue guarantee.
     - smtbmc yices, k-induction, depth 1
   * - ``bv_commit_enq.pools``, ``.gr``, ``.gh``, ``.qr``
     - bv_commit. The charge half of the enqueue guarantee, one counter kind
       per task.
     - smtbmc bitwuzla, k-induction, depth 1
   * - ``bv_commit_bmc.gr``, ``.gs``, ``.gh``, ``.qr``, ``.qs``, ``.domain``
     - bv_commit from reset. No return of a batch exceeds the count it leaves,
       one counter kind per task, and the release decision is given counts in
       its contract window. See Bounded returns.
     - btormc, bounded, depth 6 (gs, gh, qr, qs) or 5 (gr, domain)

A proof of combinational logic runs as a one-step check. The harness has no
state, so the step covers every input value and the check is complete.

``bv_adm_grp`` is split into tasks, one per output term of its contract, and
the headroom check further by the shared case, by whether the reserve takes
part of the packet and, in the pool case with a partial reserve, by its two
headroom compares. The case of each task is assumed on the block's own
outputs, and the cases of one term together cover every input. A single query
over all terms took 446 s of process time, and the tasks take 283 s together.

Commit path
~~~~~~~~~~~

The admission decisions compare 13-bit rooms kept in carry-save form. The leaf
blocks (bv_adm_fwd, bv_adm_grp, bv_adm_que and bv_adm_ret), the release
decision bv_adm_rls and the slot totals of bv_acct are proven equal to
word-level contracts (``formal/bv_*_contract.sv``, ``bv_adm_rls_spec.sv``). In
the proof above them, a proven block's outputs are cut with the Yosys
``cutpoint`` command and its contract is assumed in their place. The cuts are
taken right after elaboration, before any optimization. Taken after ``prep``,
Yosys can merge a contract with the logic it replaces, so the assumption
becomes a constant and the cut net is left free.

The commit path is proven in two parts that meet at the batch in S3, the one
the counters take at the next edge. ``bv_acct_update`` proves conservation and
the counter bounds of bv_acct alone, with its S3 inputs free except for the
batch contract (``formal/bv_acct_update_contract.sv``). ``bv_commit_acct``
shows that the admission pipeline of bv_commit drives batches that meet it,
and proves all of it but the returns term, which ``bv_commit_returns``
proves. The batch contract holds three
terms:

- Every effective slot has a nonzero length, its reserve, shared and headroom
  parts add up to it and so do its queue parts, and its ingress and egress
  ports are the upper bits of its group and queue.
- For every group and queue counter, the returns of the batch that hit it are
  at most its count.
- No slot is effective while ``rst_n`` is low.

In the other direction, ``bv_acct_update`` proves that every counter plus the
charges and less the returns of the batch lies within 0 to ``NUM_CELLS``.
``bv_commit_acct`` assumes this of the batch in S3 and uses it only for the
batch that follows. The release decision reads counts forwarded past the batch
in S3, so the bound tells it that the count it checks is the count the counter
will hold. The bound in a cycle rests on the
batch contract of that cycle and the ones before, and the batch contract of a
cycle rests on the bound of the cycles before, so by induction over the cycles
both hold in every cycle.

The enqueue decision bv_adm_enq is cut in ``bv_commit_acct``. Its guarantee
is assumed in two halves. ``bv_commit_acct``
assumes the split half: an admitted request is live and answered ``ADMIT``,
and its reserve, shared and headroom parts add up to its length and so do its
queue parts, summed at 8 bits so that the sum cannot wrap. ``bv_acct_update``
assumes the charge half: the charges of the batch in S3 leave ``GR``, ``GH``,
``QR``, ``US`` and ``UH`` at or below the larger of their count and the limit
the batch read three cycles before. Enqueue decision below proves the
guarantee at the cut, and Enqueue guarantee shows both halves at bv_commit in
the form assumed here. The guarantee is
also checked in simulation by ``a_formal_enqueue_split`` and
``a_formal_enqueue_fits`` and by the model comparison.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Assumed by
     - Discharged by
   * - contract of the slot totals
     - ``bv_acct_update``, ``bv_commit_acct``, ``bv_commit_returns.next``, the
       charge tasks of ``bv_commit_enq``
     - ``bv_acct_slots``
   * - contract of the release decision
     - ``bv_commit_acct``, ``bv_commit_returns`` (``window``, the lane tasks
       and ``returns``), ``bv_commit_bmc``
     - ``bv_adm_rls``
   * - batch contract
     - ``bv_acct_update``, and its split term ``bv_commit_returns.totals``
     - ``bv_commit_acct``, and ``bv_commit_returns.returns`` for the returns
       term
   * - contract window of the release decision
     - ``bv_commit_acct``, the lane tasks and ``returns`` of
       ``bv_commit_returns``
     - ``bv_commit_returns.window``
   * - counter bound of the batch in S3
     - ``bv_commit_acct``, ``bv_commit_returns.bounds``, and one cycle late
       ``bv_commit_enq.carried``, the charge tasks of ``bv_commit_enq`` and
       ``bv_commit_bmc``
     - ``bv_acct_update.next``
   * - enqueue guarantee, split half
     - ``bv_commit_acct``, ``bv_commit_bmc``
     - ``bv_commit_enq.split``, from ``bv_adm_enq`` and ``bv_commit_enq.window``
   * - enqueue guarantee, charge half
     - ``bv_acct_update``, ``bv_commit_bmc``
     - ``bv_commit_enq.pools``, ``.gr``, ``.gh`` and ``.qr``, from
       ``bv_adm_enq``, ``bv_adm_rooms``, ``bv_commit_enq.window`` and
       ``.carried`` and the counter bound of the cycles before
   * - configuration rule, ingress half
     - ``bv_acct_update``, ``bv_commit_bmc``
     - an assumption on the environment

Every row is discharged without bound, except the configuration rule, which the
environment must meet. ``bv_commit_bmc`` adds a check from reset to a bound of
the returns term and the window (see Bounded returns).

The harness of ``bv_acct_update`` keeps a shadow copy of every counter at 12
bits, which moves by exactly the slots that hit it in every cycle. Each
property is stated twice, of the current shadows and counters and of the
values they take at the next edge, and every task proves one property of the
next state from properties of the current one. A shadow loads its next value
in every cycle, and the task ``regs`` shows that every counter of bv_acct
loads the value the harness computes for it, so a property of the next state
holds of the state one cycle later. The task ``init`` shows every property of
the first state. A task assumes the properties of the current state it uses,
and properties of its own cycle only from tasks of a lower rank, so the tasks
together hold no circle. The counter match is split by counter kind into seven
tasks. The task ``reach`` covers a full buffer and a batch with all four slots
effective, to show that the assumptions leave them reachable.

The shadows have no reset and are stated without guards, because the solvers
substitute an unguarded equality but not one behind a reset mux. Stated the
other way, as a property of the shadows one cycle after the property of the
cycle before, even the pool sums (``US`` against the sum of the shared counts)
did not finish in 100 s, while each next-state task takes 2 to 40 s. Unpacked
shadow arrays are avoided as well, because Yosys keeps them as memories that
reach the solver as SMT arrays.

The harness of ``bv_commit_acct`` uses the same next-state form for the S2
counts of the release lanes and for the batch that S3 takes at the next edge.
It computes both from the S1 and S2 values and the next values of the
counters (the ``*_next`` wires of bv_acct). The task ``regs`` shows that the
S2 and S3 registers load these values, as ``bv_acct_update.regs`` does for the
counters. The task ``fields`` shows by plain induction that the S1 and S2 fields stay well formed and that the S1
registers fetch the counts of their group and queue. Every task but ``fields``
and ``regs`` assumes the counter bound of the current batch, which ``bv_acct_update.next``
proves from the batch contract of this cycle and the ones before, and uses it
only for the batch of the next cycle.

The contract window of the release decision, which every task but ``fields``
and ``regs`` assumes, and the returns term of the next batch are proven by
``bv_commit_returns``. Before that proof, both terms were one task of this
harness (``prove``, since removed), which timed out at 600 s in every
``make formal``. Split by counter kind, by lane or into the window alone, no
part of it finished in 120 s in this harness.

Release returns
~~~~~~~~~~~~~~~

``bv_commit_returns`` proves two terms of the release decision. The counts
bv_adm_rls is given lie in the input window of its contract, which
``bv_commit_acct`` assumes, and no return of the next batch is larger than the
count it leaves, which is the returns term of the batch contract that
``bv_acct_update`` assumes. The harness ``formal/bv_commit_returns_formal.sv`` elaborates
bv_commit with every request and configuration input free and reset in the
first cycle only.

Both terms are stated against the count of each group and queue counter after
the batch in S3. This is the counter plus the charges and less the returns of
that batch that hit it, taken at 16 bits without wrapping. The harness forms it
for every index from the counter registers and the S3 registers, slot by slot,
and a lane picks its own by its index. The release decision forms the same
count from its S2 count and the slots its match bits name, and it checks a
length against the total of a group (``GR + GS + GH``) or of a queue
(``QR + QS``). The proof is a chain of lemmas, one per task, and each task
assumes only proven contracts and the lemmas of the tasks above it.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Assumes
   * - ``helpers``
     - For every valid release lane, the S1 prefetch holds the counters of its
       group and queue. At S2 the five counts (the group total, ``GS``, ``GH``,
       the queue total and ``QS``) equal the counters, the match bits agree with
       the group and queue of every effective slot in S3, and with both lanes
       valid the pair flags and the pair length agree with the lanes. The S1 and
       S2 fields of a valid lane are well formed.
     - nothing
   * - ``forward``
     - The five counts that bv_adm_rls forms for a valid lane equal the counts
       after the batch. A total is compared with the total formed the same way
       from the sum of the counters and the slot lengths.
     - ``helpers``
   * - ``totals``
     - For every group and queue, that total equals the sum of the counters and
       the parts of the slots that hit it.
     - batch split of the batch in S3
   * - ``parts1`` to ``parts4``
     - After the first one to four slots, the sum of the counters and the slot
       parts equals the sum of the counts of the parts, for every group and
       queue. ``parts4`` covers the whole batch.
     - the step before, whose sums are cut and left free
   * - ``bounds``
     - Every count after the batch lies within 0 to ``NUM_CELLS``.
     - counter bound of the batch in S3
   * - ``next``
     - Every group and queue counter loads the low six bits of its count after
       the batch.
     - contract of the slot totals
   * - ``window``
     - The counts given to bv_adm_rls lie in the input window of its contract.
     - ``helpers``, ``forward``, ``totals``, ``parts4``, ``bounds`` and the
       contract of the release decision
   * - ``ret_gr0`` to ``ret_qs1``
     - For one lane and one counter kind, a lane that returns takes at most the
       count after the batch of its counter. Lane 1 adds the return of lane 0
       when both hit one counter, so the two lane terms of a kind cover the sum.
     - as ``window``, and ``window``
   * - ``returns``
     - The returns term of the batch contract holds for the next batch against
       the next values of the counters, in the form ``bv_acct_update`` assumes.
     - as ``window``, and ``window``, ``next`` and the ten lane terms

The helpers are 2-inductive with yices. In that task the outputs of
bv_adm_enq, the count checks and returns of bv_adm_rls and the slot totals of
bv_acct are cut and left free, as in ``bv_adm_rooms``, so the helpers hold for
any decision and any update. Every other task checks one step (``mode prove``,
depth 1) with bitwuzla. These tasks cut the outputs of bv_adm_rls and assume
its proven contract in their place, and ``next`` assumes the contract of the
slot totals. ``window``, the lane tasks and ``returns`` also cut the counts
after the batch, so that they see them only through the lemmas they assume.

The batch split and the counter bound are facts of the batch in S3. The split
is shown by ``bv_commit_acct.split`` one cycle earlier, and the bound by
``bv_acct_update.next`` from the batch contract of this cycle and the ones
before, whose returns term ``returns`` showed one cycle earlier. The induction
over the cycles described above therefore carries the two terms as well.

The reordering of a total into the sum of the counts of its parts is the hard
step for the solvers. As one query over the whole batch it had not finished
after 69 s of process time with yices when it was stopped. Taken one slot at a
time with the step before left in place, the four steps took 14 to 130 s each,
with a wide spread between runs and solvers. With the sums of the step before
cut and assumed, each step is a reordering of six terms. The cut of the counts
after the batch in the lane tasks is kept for the same reason. In earlier forms
without it, ``ret_gr0`` took 7 s of process time in one run and ran out the
600 s limit in another.

Two faults were put into a copy of the RTL under ``build/`` and run once,
outside ``make formal``. With the update slots left out of the S1 forwarding of
the release ``GH`` count in bv_acct, ``helpers`` fails its S2 assertion, in
induction and in a bounded check from reset at step 5. With bv_adm handing the
``GH`` returns of the batch in S3 to the ``GS`` forwarding of bv_adm_rls,
``ret_gs0`` and ``window`` fail their one-step check. No bounded run from reset
was made of the second fault.

The twins in ``bv_formal_commit_props`` state the helpers of the release lanes,
the forwarded counts, the window and the lane terms at every build size. The
larger builds saturate a count above 256 at S1, so the twins take the S2 count
as the saturated sum of the counters and the forwarded count as the count after
the batch less what saturation took off. The bounds, the loads of the counters
and the returns term have their twins in ``a_formal_counts_bounded``,
``a_formal_counts_follow`` and ``a_formal_returns_covered``. The twins are
compiled into the top-level test builds only, not into the unit builds of
``dv/unit/commit``. With them compiled in, ``test_config_traffic`` passed in
its ``sizes`` run on the all-minimum build. On the copy of the RTL with the
first fault, the same run failed on ``a_formal_release_counts`` at 878 ns,
before any other check.

Enqueue decision
~~~~~~~~~~~~~~~~

``bv_adm_enq`` proves bv_adm_enq alone, with every input free. Its contract
(``formal/bv_adm_enq_contract.sv``) is stated at the ports where
``bv_commit_acct`` cuts the block and holds inside an operand window. A lane is
live when its request is valid and well formed. In the window every live lane
has a length above zero and rooms within the S1 saturation window (-128 to
256), the pool rooms lie in that window when a lane is live, and when both lanes
are live the pair length is the sum of their lengths and two requests of one
group agree on lossless. ``bv_adm_enq_window`` proves that bv_adm presents this
window in every cycle after reset for any input, and in the reset cycle no lane
is live, so the contract holds in every cycle of bv_commit.

Inside the window the contract has four terms, and each is proven by its own
task. A fifth task proves a lemma the others assume.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
   * - ``split``
     - An admitted lane is live and answered ``ADMIT``, its ``GR``, ``GS`` and
       ``GH`` parts add up to its length, and so do its ``QR`` and ``QS``
       parts. The sums are taken two bits wider than a length, so they cannot
       wrap.
   * - ``fits``
     - The admitted charges fit the rooms forwarded past the batch in S3 (the
       S2 room plus the returns and less the charges of the lanes of that batch
       that hit it). A charge fits a room when it is at most the room, and zero
       when the room is negative. The ``GR``, ``GH`` and ``QR`` charges of a
       lane fit its own room, or both lanes together fit the room of lane 0
       when lane 0 is admitted and the two share the group or queue. The
       ``GS`` charges of both lanes together fit the ``US`` room and their
       ``GH`` charges the ``UH`` room.
   * - ``lane0``
     - The admit bit of lane 0 and, when it is live, its verdict and five parts
       equal those of the specification's enqueue rule.
   * - ``lane1``
     - The same for lane 1, which sees the charges of an admitted lane 0 in
       both pools and, when they share it, in the group or queue.
   * - ``rooms``
     - Each of the thirteen carry-save steps that form the pool rooms of lane
       1 for the cases of lane 0 carries the sum it stands for, modulo 2^13.

The rule is written in ``formal/bv_adm_enq_spec.sv`` at the word level, after
the enqueue rule and ordering rules 2 and 4 of the interface specification. It
takes every counter as the room forwarded past the batch in S3 and takes the
threshold rooms (``TG - GS`` and ``TQ - QS``) as presented. How the thresholds
are formed, and at which lag, is left to bv_adm_operands and is not covered
here.

The leaf blocks are cut right after elaboration, as in the commit path, and
their proven contracts are assumed in place of 12 bv_adm_fwd, 11 bv_adm_grp and
3 bv_adm_que instances. The ``rooms`` task assumes no contract. The other four
tasks cut the outputs of the thirteen steps and assume the lemma in their
place. With the steps left in, the ``split`` task took 231 s of process time.
Splitting ``lane1`` by the case of lane 0 was tried and took longer in total.
Each task was also run once against a changed copy of bv_adm_enq (a wrong pool
room in one case of lane 0, a lane 1 part not reduced by lane 0, swapped drop
priorities of lane 0 and a wrong carry-in in one step), and every change failed
the task that covers it. A window narrowed to -127 fails ``bv_adm_enq_window``
in the same way.

The ``split`` term is the split half of the guarantee that ``bv_commit_acct``
assumes, at the same signals. The charge half cannot be proven at the cut in the
form ``bv_acct_update`` assumes, because it compares the batch in S3 with the
counters of bv_acct. What holds at the cut is the
``fits`` term. It gives the assumed form when the forwarded room of every live
lane equals the limit its batch read less the count the batch meets in S3, and
when two lanes that share a group or queue are given equal rooms. Saturation
keeps the bound. A difference above 256 is saturated to 256, which only lowers
the room, and one below -128 is saturated to -128, which the returns of one
batch (at most 126 cells) cannot lift above zero. Both conditions are
properties of bv_adm_operands and bv_acct, proven by ``bv_adm_rooms`` (see
Operand rooms).
The contract can be instantiated with ``ASSUME`` set at the cut in place of the
split half.

Operand rooms
~~~~~~~~~~~~~

``bv_adm_rooms`` proves the two conditions that the charge half of the enqueue
guarantee needs besides the ``fits`` term. Its statement
(``formal/bv_adm_rooms_contract.sv``) is made at the ports where
``bv_commit_acct`` cuts bv_adm_enq. It forms the rooms forwarded past the batch
in S3 with ``bv_adm_enq_spec``, which gives the rooms the ``fits`` term
compares the charges with, and compares them with limits and counts that the
harness keeps itself.

The limit a batch read is the value in the cycle the batch was at S0, which is
two cycles before S2 and three before S3. For ``GR`` and ``GH`` it is the
reserve and the headroom limit of the profile that the group select named for
the lane's group in that cycle, and for ``QR`` the reserve of the queue's
profile. For ``US`` and ``UH`` it is ``SHARED_POOL_SIZE`` and
``HDRM_POOL_SIZE`` of that cycle. A limit written later does not change the
room of a batch already past S0.

The count a batch meets in S3 is taken without wrapping. For a group or queue
counter it is the counter in the batch's S2 cycle plus the charges and less the
returns of the batch in S3 that hit it. For a pool it is the pool in the
batch's S1 cycle plus the changes of the two batches ahead of it. Both equal the
counter the batch meets in S3 unless one of these updates wraps a counter past
0 or 63. The two forms differ because the S1 prefetch of bv_acct reads a group
or queue counter after the update of the batch ahead, wrapped to the counter
width, while the S1 pool room subtracts that update as a 13-bit delta.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
   * - ``lanes``
     - For every live lane the forwarded ``GR``, ``GH`` and ``QR`` rooms equal
       the limit the batch read less the count it meets in S3.
   * - ``pools``
     - When a lane is live, the forwarded ``US`` and ``UH`` rooms equal the
       limit the batch read less the count it meets in S3.
   * - ``pairs``
     - When both lanes are live, the pair flags are set exactly when the lanes
       share a group or queue, and lanes that share one are given equal ``GR``
       and ``GH`` rooms, or equal ``QR`` rooms.
   * - ``helpers``
     - Each pool equals the harness's unwrapped use modulo 2^6. At S1 every
       valid lane holds the limits read one cycle ago, the prefetch of bv_acct
       holds the counters of its group and queue, and the pool rooms are the
       pool sizes of one cycle ago less the pools. At S2 the ``GR``, ``GH`` and
       ``QR`` rooms of a valid lane are the limits of two cycles ago less the
       counters (modulo 2^13), its match bits agree with the group and queue of
       every effective lane in S3, the pool rooms are the S1 window of the pool
       sizes less the unwrapped use, and the pair flags agree with the indices
       of two valid lanes.

In place of equality, ``lanes`` and ``pools`` also accept a room that is
negative and above the exact value, or at least 130 and below it. These are the
rooms that a difference saturated by the S1 window below -128 or above 256
leads to, and both lie on the safe side. The tasks do not check that they occur
only after saturation.

The harness ``formal/bv_adm_rooms_formal.sv`` elaborates bv_commit with every
request and configuration input free and reset in the first cycle only. The
checks of bv_adm_enq (the verdict reasons and the parts), the count checks and
returns of bv_adm_rls and the slot totals of bv_acct are cut right after
elaboration and left free, with no contract assumed in their place. Every
decision, charge and return can therefore take any value. An admitted lane
stays live and a release without error stays valid, because the admit bit of
bv_adm_enq and the fine bit of bv_adm_rls are still formed from the live bit
and a free check. The proof therefore does not rest on the enqueue guarantee it
serves. At the formal size a group or queue difference lies between -63 and 63
and is never saturated. With free charges a pool difference lies between -189
and 189, so the statement also meets pool rooms saturated at -128.

The ``helpers`` task is 2-inductive with yices. The other three tasks assume
the helpers and check their part of the statement in one step with bitwuzla
(``mode prove``, depth 1), since the helpers tie every register the statement
reads to the counters and the limits. A single induction over the helpers and
the statement together had not finished its first step with yices after 10
minutes. One task for the whole statement took 149 to 173 s of process time
with bitwuzla, and timed out at 400 s with yices.

Two faults were put into a copy of the RTL under ``build/`` and run once,
outside ``make formal``. With the batch in the update slots left out of the S1
prefetch of ``GH`` in bv_acct, ``helpers`` fails its S2 assertion, in induction
and in a bounded check from reset at step 5. With bv_adm handing the ``GS``
charges of the batch in S3 to the ``GH`` forwarding of bv_adm_enq, ``lanes``
and ``pools`` fail, in one step and in a bounded check from reset at step 4.
No fault was run against ``pairs``.

The twins in ``bv_formal_rooms_props`` state the same three parts at every
build size, where group and queue rooms do saturate. They forward the rooms
with the fields bv_adm_enq receives and take the counts from the fields the
counters receive, as the proof does. With them compiled in,
``test_config_traffic`` passed in its ``sizes`` runs on the all-minimum and
default builds. On the copy of the RTL with the ``GS`` charges handed to the
``GH`` forwarding, the all-minimum run failed on ``a_formal_rooms_pools`` at
737 ns, before the scoreboard's first mismatch.

With ``fits`` this gives the charge half in the form ``bv_acct_update``
assumes. A room equal to the exact difference admits a charge only up to the
limit. A room saturated below -128 is negative, so it admits nothing, and one
saturated above 256 is below the exact difference and larger than any batch
can charge. Two lanes of one group or queue that are checked together against
the room of lane 0 are checked against the room of lane 1 as well. The
assumed form takes the count from the counter registers in S3, which equal the
unwrapped counts of this proof only while no counter wraps, and Enqueue
guarantee closes that step. The threshold rooms (``TG - GS`` and ``TQ - QS``)
are not covered. The release lanes are given counts rather than rooms, and
their counts are proven under Release returns.

Enqueue guarantee
~~~~~~~~~~~~~~~~~

``bv_commit_enq`` shows both halves of the enqueue guarantee at bv_commit, at
the signals where ``bv_commit_acct`` and ``bv_acct_update`` assume them, from
the proven contracts of ``bv_adm_enq`` and ``bv_adm_rooms``. The harness
``formal/bv_commit_enq_formal.sv`` elaborates bv_commit with every request and
configuration input free and reset in the first cycle only. The outputs of
bv_adm_enq and bv_adm_rls and the slot totals of bv_acct are cut right after
elaboration, as in ``bv_commit_acct``, and the outputs of bv_adm_rls stay free.
The charge half is written once, in ``formal/bv_commit_enq_charge.sv``, in the
same form as the assumption of ``bv_acct_update_formal``.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
   * - ``window``
     - bv_adm_enq is given operands inside the window of its contract in every
       cycle after reset. The outputs of bv_adm_enq are left free and no
       contract is assumed, as in ``bv_adm_enq_window``, which proves the same
       of bv_adm alone.
   * - ``split``
     - The split half, with the contract of bv_adm_enq assumed inside the
       window.
   * - ``carried``
     - The pool use that the statement of ``bv_adm_rooms`` carries from the S1
       cycle of a batch equals the pool counter, so it has not wrapped.
   * - ``pools``, ``gr``, ``gh``, ``qr``
     - The charge half for ``US`` and ``UH`` together, and for ``GR``, ``GH``
       and ``QR``.

The charge tasks assume the whole contract of bv_adm_enq inside the window,
the statement of ``bv_adm_rooms``, the contract of the slot totals and the
property of ``carried``. The statement of bv_adm_rooms is formed from limits
and counts that the harness keeps with the same registers as
``formal/bv_adm_rooms_formal.sv``. It is proven there with the checks of
bv_adm_enq and bv_adm_rls and the slot totals free, so it also holds where
they are constrained. bv_adm_rooms and bv_adm_enq assume nothing of bv_commit
beyond reset and the window, so their results hold in it.

The charge half of the batch in S3 in cycle t is shown from cycle t - 1, when
the batch was decided in S2. Its charges fit the forwarded rooms (the ``fits``
term), each room equals the limit the batch read less the count it meets in S3
taken without wrapping, and the S3 registers and counters of bv_commit carry
both into cycle t. The count taken without wrapping equals the counter of
cycle t when no counter wrapped under the batch in S3 of cycle t - 1 and, for
the pools, of cycle t - 2, which ``carried`` covers. That is the counter bound
(``next_within``) that ``bv_acct_update.next`` proves. The harness registers
the bound and assumes it one cycle late, so no task assumes a fact of the
cycle it proves.

The argument is an induction over the cycles. The charge half of cycle t
rests on the bounds of the cycles before t, and the bound of cycle t rests on
the batch contract, the charge half and the configuration rule of cycle t and
the cycles before. Both hold in the reset cycle, where the batch in S3 is
empty, so both hold in every cycle up to the first in which the batch contract
or the rule fails. The batch contract is discharged as the assumption table
above gives.

Every task is 1-inductive, except ``window``, which is 2-inductive. A single
task over all five counter kinds was stopped after 7 minutes of wall time at a
load average near 50. Two faults were run once, outside ``make formal``.
Without the assumed bound, the induction step of ``gr`` fails. With the ``GR``
part of each enqueue lane's S3 register loaded from its ``GH`` part, in a copy
of the RTL under ``build/``, ``gr`` run as a bounded check from reset fails at
step 4.

Bounded returns
~~~~~~~~~~~~~~~

``bv_commit_bmc`` checks the returns term of the batch contract and the
contract window of the release decision in every cycle of a run from reset, up
to a bound. Its harness ``formal/bv_commit_bmc_formal.sv`` elaborates
bv_commit with every request and configuration input free and reset in the
first cycle only. bv_adm_enq is cut, and its outputs are bound by the two
halves of the enqueue guarantee alone. bv_adm_rls is cut and its proven
contract is assumed in its place. The harness also assumes the ingress half of
the configuration rule, stated on the counts of the bank, and the counter
bound of the cycle before, registered as in Enqueue guarantee.

Each of these assumptions rests on the returns and the window of the cycles
before the one checked, never on those of the same cycle. In a run where a
return first exceeds its count, or a count first leaves the window, in cycle
t, every assumption still holds up to cycle t, so the check finds that cycle.
The tasks ``gr``, ``gs``, ``gh``, ``qr`` and ``qs`` each check the returns
that hit one kind of counter, which together make the returns term, and
``domain`` checks the window. Each task assumes the other terms only through
the cycles before, so together the tasks find the first failure of any term
within the smallest depth they reach, and a task of larger depth covers its
own term one cycle further.

The depth that lets a counter fill to its limit and drain again follows from
the formal size. Under the configuration rule no counter exceeds
``NUM_CELLS`` = 32, which a 6-bit counter holds. A packet is 1 to 63 cells long
and two enqueues and two releases are accepted per cycle, so one cycle of
enqueues fills any counter to 32 and one cycle of releases drains it. A batch
accepted at S0 in cycle n is in S3, where the term is checked, in cycle n + 3,
and is counted from cycle n + 4. With reset in cycle 0, a fill in cycle 1, a
drain in cycle 2 and one more release in cycle 3, the last check falls in
cycle 6, so the run needs 7 cycles (SymbiYosys depth 7). With packets of one
cell the fill and the drain take 16 cycles each, and the same sequence needs
1 + 16 + 16 + 1 + 3 = 37 cycles.

The check falls short of both. ``gs``, ``gh``, ``qr`` and ``qs`` pass at depth
6 and ``gr`` and ``domain`` at depth 5. Every term therefore holds through
cycle 4, the first cycle in which a batch accepted after reset reaches S3, so
there a release is checked only against counters that no batch has charged.
The returns of ``GS``, ``GH``, ``QR`` and ``QS`` hold through cycle 5 as well,
where a drain meets the counts of a fill accepted one cycle before it. No
release is checked after a drain. At depth 6, ``gr`` and ``domain`` were each
stopped after 600 s of process time without a result for cycle 5. As one task,
the whole returns term did not get past cycle 5 in 75 s of process time with
btormc, nor in about 2 minutes with abc bmc3. These runs shared eight cores at
a load average near 45.

Two faults were put into a copy of the RTL under ``build/`` and run once,
outside ``make formal``. With the group match of the release lanes comparing
only the port bits, ``gs`` fails at step 5. With the ``GH`` count of a release
lane fetched from the ``GS`` counter, ``gh`` still passes at depth 6. The
fetched counts stay zero until a batch is counted in cycle 5, so this fault
needs a release accepted in cycle 3 or later, which reaches S3 in cycle 6.

Request lanes
~~~~~~~~~~~~~

``bv_top_lanes.order`` watches one request per lane, picked by a free input
when it is accepted, and follows it to its answer. Because any accepted
request can be picked, the assertions on the picked request hold for every
request. A sequence number per lane counts accepted requests and taken answers
modulo 32. Helper assertions state that the lane credits equal the requests in
flight, that these are the valid stages plus the entries of the output FIFO,
that the FIFO pointers agree with its count, and where the picked request and
its tag are for each of its ages. With them the proof is 3-inductive and
independent of the admission and marking datapaths, which drop out of its cone
of influence.

``bv_top_lanes.ready`` is bounded. At 2 ports and 2 priorities ``NUM_STAT`` is
16, so ready is due 24 edges after the release of reset, and depth 30 covers
the reset synchronizer, the sweep of the statistics bank, the registered ready
and six cycles after the deadline. That ready stays high after it is shown by
the unbounded task, so the pair covers every cycle. The bound depends on no
internal signal of bv_stat.

The read is followed by ``memory_map``, ``splitcells`` and ``simplemap`` of the
flip-flops, so that the unused payload bits of the FIFO words and of the
pipeline registers are removed before the model is written.

Concurrent twins
----------------

Each property has a concurrent twin in a bound checker of ``dv/sva``, which is
compiled into every top-level Verilator test build.

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker, bound in
     - Twins
   * - ``bv_pfc_xoff``
     - ``bv_formal_pfc_props``, bv_pfc
     - ``a_formal_xoff_at_threshold``, ``a_formal_xoff_state_at_threshold``,
       ``a_formal_xoff_held_above_xon``, ``a_formal_xoff_clear_below_xon``,
       ``a_formal_empty_stays_clear``, ``a_formal_ineligible_leaves``,
       ``a_formal_xoff_update``, ``a_formal_change_pending``,
       ``a_formal_stall_pending``
   * - ``bv_acct_update``
     - ``bv_formal_commit_props``, bv_commit
     - ``a_formal_counts_follow``, ``a_formal_counts_bounded``,
       ``a_formal_views_equal``, ``a_formal_in_totals_equal``,
       ``a_formal_out_totals_equal``, ``a_formal_ports_equal``,
       ``a_formal_pools_equal``, and for the assumed charge half of the
       enqueue guarantee ``a_formal_enqueue_fits``
   * - ``bv_commit_acct``
     - ``bv_formal_commit_props``, bv_commit
     - ``a_formal_returns_covered``, ``a_formal_release_rejected_whole``,
       ``a_formal_drop_charges_nothing``, and for the enqueue lanes of the
       batch split ``a_formal_enqueue_split``
   * - ``bv_commit_returns``
     - ``bv_formal_commit_props``, bv_commit
     - ``a_formal_release_fetch``, ``a_formal_release_counts``,
       ``a_formal_release_forward``, ``a_formal_release_window``,
       ``a_formal_release_returns``
   * - ``bv_adm_rooms``
     - ``bv_formal_rooms_props``, bv_commit
     - ``a_formal_rooms_lanes``, ``a_formal_rooms_pools``,
       ``a_formal_rooms_pairs``
   * - ``bv_adm_enq_window``, ``bv_commit_enq.window``
     - ``bv_formal_enq_props``, bv_commit
     - ``a_formal_enq_window``
   * - ``bv_commit_enq``, the other tasks
     - ``bv_formal_commit_props``, bv_commit
     - ``a_formal_enqueue_split``, ``a_formal_enqueue_fits``
   * - ``bv_commit_bmc``
     - ``bv_formal_commit_props``, bv_commit
     - ``a_formal_returns_covered``
   * - ``bv_top_lanes``
     - ``bv_formal_lane_props``, bv_top, one instance per lane
     - ``a_answer_has_request``, ``a_in_flight_window``,
       ``a_answer_not_early``, ``a_answer_on_time``, ``a_ready_after_reset``,
       ``a_ready_held``

The simulation twins keep every request in flight rather than one picked
request. The helper assertions other than those of the release lanes, the
contracts of the leaf and decision blocks, and the release lanes, port fields
and reset term of the batch contract have no concurrent twin.
``bv_commit_enq.carried`` is a helper of this kind, and ``bv_commit_bmc.domain``
checks the window of a decision-block contract, so neither has a twin.
``a_formal_enq_window`` checks the window at every build size, because the
saturation window of bv_adm_operands (-128 to 256) does not depend on the size.
With it compiled in, ``test_config_traffic`` passed in its ``sizes`` runs on
the all-minimum and default builds.

Results
-------

In the ``.ci/run`` that the README reports, on eight cores, every one of the
100 tasks of ``make formal`` passed and the target took 596 s. A run of
``taskset -c 6,7 make formal JOBS=2`` on the same tree, on two cores while the
other six ran a synthesis, a gate-level run and a layout, passed every task in
815 s. An earlier ``.ci/run`` on two cores took 1,226 s, about half of it the
600 s time-out of ``bv_commit_acct.prove``, which ``bv_commit_returns`` has
replaced. The tables below come from earlier runs, as each introduction says,
and give the process time of each proof.

The figures of the first table, except those of ``bv_adm_enq`` and ``bv_adm_rooms``,
come from one run of ``taskset -c 0,1 make formal`` on a machine whose eight cores were shared with other jobs at a load
average near 28, so the wall times are longer than on two idle cores. Process
time is the CPU time SymbiYosys reports for the proof's own processes. That run
took 721 s, and its passing proofs used 400 s of process time together. It
predates the present commit-path proofs, whose figures are in the second
table.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Process time (s)
     - Wall time (s)
   * - ``bv_pfc_xoff``
     - PASS
     - 7
     - 10
   * - ``bv_top_lanes.order``
     - PASS
     - 38
     - 103
   * - ``bv_top_lanes.ready``
     - PASS
     - 15
     - 43
   * - ``bv_gate_hold.commit``
     - PASS
     - 140
     - 192
   * - ``bv_gate_hold.csr``
     - PASS
     - 153
     - 207
   * - ``bv_gate_hold.lanes``
     - PASS
     - 124
     - 152
   * - ``bv_gate_hold.ecn``
     - PASS
     - 116
     - 148
   * - ``bv_gate_hold.stat``
     - PASS
     - 127
     - 121
   * - ``bv_adm_rls``
     - PASS
     - 53
     - 58
   * - ``bv_adm_grp``, 17 tasks
     - PASS
     - 283
     - 614
   * - ``bv_adm_fwd``
     - PASS
     - 1
     - 1
   * - ``bv_adm_que``
     - PASS
     - 1
     - 3
   * - ``bv_adm_ret``
     - PASS
     - 2
     - 4
   * - ``bv_acct_slots``
     - PASS
     - 0
     - 1
   * - ``bv_adm_enq.lane1``
     - PASS
     - 234
     - 278
   * - ``bv_adm_enq.fits``
     - PASS
     - 51
     - 67
   * - ``bv_adm_enq.split``
     - PASS
     - 29
     - 38
   * - ``bv_adm_enq.rooms``
     - PASS
     - 27
     - 38
   * - ``bv_adm_enq.lane0``
     - PASS
     - 11
     - 15
   * - ``bv_adm_enq_window``
     - PASS
     - 4
     - 7
   * - ``bv_adm_rooms.helpers``
     - PASS
     - 11
     - 14
   * - ``bv_adm_rooms.lanes``
     - PASS
     - 29
     - 39
   * - ``bv_adm_rooms.pools``
     - PASS
     - 32
     - 40
   * - ``bv_adm_rooms.pairs``
     - PASS
     - 5
     - 6

The largest ``bv_adm_grp`` tasks are ``hdrm4`` and three of the four ``hdrm6``
tasks, at 53 to 58 s of process time each.

The ``bv_adm_enq`` rows come from a later run of only those six proofs, with
``make -j2`` at a load average near 14. They used 356 s of process time
together and 277 s of wall time. In three earlier runs ``lane1`` took 176 to
245 s of process time.

The commit-path figures come from one run of ``make -f formal/formal.mk -j2``
with the targets ``formal-bv_acct_update.<task>`` and
``formal-bv_commit_acct.<task>`` of every task below, on the same machine at a
load average near 20. The passing ``bv_commit_acct`` tasks were run again on
the final harness, one at a time, and their figures are from that run. The
passing tasks used 219 s of process time together.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Process time (s)
     - Wall time (s)
   * - ``bv_acct_update``, 20 tasks and ``reach``
     - PASS
     - 178
     - 219
   * - ``bv_commit_acct.stage2``
     - PASS
     - 24
     - 29
   * - ``bv_commit_acct.split``
     - PASS
     - 4
     - 6
   * - ``bv_commit_acct.verdicts``
     - PASS
     - 4
     - 6
   * - ``bv_commit_acct.fields``
     - PASS
     - 4
     - 5
   * - ``bv_commit_acct.regs``
     - PASS
     - 5
     - 7
   * - ``bv_commit_acct.prove``, since removed
     - time-out
     - not reported
     - 600

The largest ``bv_acct_update`` tasks are the five group and queue counter
matches, at 23 to 28 s of process time each, and the port match at 13 s. Every
other task takes 8 s or less.

The ``bv_commit_returns`` rows come from one run of ``make -f formal/formal.mk
-j2`` with the targets of its 21 tasks only, on the same shared machine at a
load average near 35. They used 216 s of process time together and 275 s of
wall time. The five ``bv_commit_acct`` tasks above were run again on the
harness without ``prove``, in a run of the same kind, and passed with 43 s of
process time together.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Process time (s)
     - Wall time (s)
   * - ``bv_commit_returns.helpers``
     - PASS
     - 8
     - 36
   * - ``bv_commit_returns.forward``
     - PASS
     - 18
     - 80
   * - ``bv_commit_returns.totals``
     - PASS
     - 8
     - 36
   * - ``bv_commit_returns.parts1``
     - PASS
     - 17
     - 49
   * - ``bv_commit_returns.parts2``
     - PASS
     - 3
     - 12
   * - ``bv_commit_returns.parts3``
     - PASS
     - 4
     - 12
   * - ``bv_commit_returns.parts4``
     - PASS
     - 4
     - 12
   * - ``bv_commit_returns.bounds``
     - PASS
     - 4
     - 8
   * - ``bv_commit_returns.next``
     - PASS
     - 51
     - 93
   * - ``bv_commit_returns.window``
     - PASS
     - 3
     - 8
   * - ``bv_commit_returns.ret_gr0``
     - PASS
     - 5
     - 11
   * - ``bv_commit_returns.ret_gr1``
     - PASS
     - 39
     - 68
   * - ``bv_commit_returns.ret_gs0``
     - PASS
     - 5
     - 12
   * - ``bv_commit_returns.ret_gs1``
     - PASS
     - 5
     - 12
   * - ``bv_commit_returns.ret_gh0``
     - PASS
     - 5
     - 11
   * - ``bv_commit_returns.ret_gh1``
     - PASS
     - 5
     - 13
   * - ``bv_commit_returns.ret_qr0``
     - PASS
     - 5
     - 13
   * - ``bv_commit_returns.ret_qr1``
     - PASS
     - 10
     - 21
   * - ``bv_commit_returns.ret_qs0``
     - PASS
     - 6
     - 12
   * - ``bv_commit_returns.ret_qs1``
     - PASS
     - 5
     - 11
   * - ``bv_commit_returns.returns``
     - PASS
     - 6
     - 11

The ``bv_adm_rooms`` rows come from a run of only its four tasks, with
``make -j2`` at a load average near 17. They used 77 s of process time together
and 55 s of wall time.

The ``bv_commit_enq`` and ``bv_commit_bmc`` rows come from runs of
``make -f formal/formal.mk`` with only those targets as goals, at most three
proofs at once, on the same shared machine at a load average near 45, so the
wall times are several times the process times. The ``gh`` and ``qr`` rows of
``bv_commit_enq`` come from an earlier run of the same files.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Process time (s)
     - Wall time (s)
   * - ``bv_commit_enq.window``
     - PASS
     - 2
     - 12
   * - ``bv_commit_enq.split``
     - PASS
     - 3
     - 15
   * - ``bv_commit_enq.carried``
     - PASS
     - 4
     - 20
   * - ``bv_commit_enq.pools``
     - PASS
     - 7
     - 26
   * - ``bv_commit_enq.gr``
     - PASS
     - 99
     - 334
   * - ``bv_commit_enq.gh``
     - PASS
     - 86
     - 321
   * - ``bv_commit_enq.qr``
     - PASS
     - 61
     - 203
   * - ``bv_commit_bmc.gs``, depth 6
     - PASS
     - 11
     - 34
   * - ``bv_commit_bmc.gh``, depth 6
     - PASS
     - 11
     - 32
   * - ``bv_commit_bmc.qs``, depth 6
     - PASS
     - 10
     - 32
   * - ``bv_commit_bmc.qr``, depth 6
     - PASS
     - 49
     - 155
   * - ``bv_commit_bmc.gr``, depth 5
     - PASS
     - 6
     - 19
   * - ``bv_commit_bmc.domain``, depth 5
     - PASS
     - 7
     - 19

Known issues
------------

- ``bv_commit_bmc`` reaches depth 6 for four counter kinds and depth 5 for
  ``GR`` and the window of the release decision, short of the depth of 7 that
  a fill to the limit and a drain need (37 with packets of one cell). The
  terms it checks are discharged without bound as the assumption table gives.
  See Bounded returns.
