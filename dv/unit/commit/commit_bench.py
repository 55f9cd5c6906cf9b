import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import bv_regs as regs
from bv_model import BvModel, RelOp, threshold
from commit_cfg import Config, Limits, mutate, random_config
from commit_stim import Profile, Traffic

CLOCK_NS = 3

# lane fields of both S0 buses, with the operation attribute behind each
LANE_FIELDS = (("in_port", "in_port", regs.PORT_W), ("prio", "prio", regs.PRIO_W),
               ("out_port", "out_port", regs.PORT_W), ("queue", "queue", regs.PRIO_W),
               ("len", "length", regs.LEN_W), ("tag", "tag", regs.TAG_W))

# outputs that must be zero in a cycle without a batch, and event flags
FLAG_WIDTHS = {
    "adm_vrd_valid_s3": 2,
    "adm_rel_valid_s3": 2,
    "adm_drop_valid_s3": 2,
    "adm_hovf_valid_s3": 2,
    "adm_relerr_valid_s3": 2,
    "adm_malformed_s3": 4,
}
PAYLOAD_OUTPUTS = (
    "adm_vrd_admit_s3", "adm_vrd_reason_s3", "adm_vrd_tag_s3", "adm_rel_ect_s3",
    "adm_rel_ecn_en_s3", "adm_rel_ewma_en_s3", "adm_rel_error_s3", "adm_rel_queue_s3",
    "adm_rel_curve_s3", "adm_rel_tag_s3", "adm_ewma_weight_s3", "adm_drop_queue_s3",
    "adm_hovf_group_s3", "acct_rel_depth_s3", "acct_rel_depth_end_s3",
)

# split of enqueue lane 0 when lane 1 is on the same group, from the counts at
# the start of the batch; these must all be seen in a long run
REQUIRED_SPLITS = (
    ("lossy", "reserve", "admit"), ("lossy", "reserve+shared", "admit"),
    ("lossy", "shared", "admit"), ("lossy", "shared", "drop_thresh"),
    ("lossy", "shared", "drop_pool"),
    ("lossless", "reserve", "admit"), ("lossless", "reserve+shared", "admit"),
    ("lossless", "shared", "admit"), ("lossless", "shared+headroom", "admit"),
    ("lossless", "headroom", "admit"), ("lossless", "headroom", "drop_hdrm"),
    ("lossless", "shared+headroom", "drop_hdrm"), ("lossless", "reserve+headroom", "admit"),
    ("lossless", "reserve+shared+headroom", "admit"), ("lossy", "reserve+shared", "drop_pool"),
)
# verdicts of both lanes on one group, lane 0 first
REQUIRED_PAIRS = (
    ("admit", "admit"), ("admit", "drop_hdrm"), ("admit", "drop_thresh"), ("admit", "drop_pool"),
    ("drop_hdrm", "admit"), ("drop_thresh", "admit"), ("drop_pool", "admit"),
)
VERDICT_NAMES = {
    regs.RSN_ADMIT: "admit", regs.RSN_DROP_THRESH: "drop_thresh", regs.RSN_DROP_POOL: "drop_pool",
    regs.RSN_DROP_HDRM: "drop_hdrm", regs.RSN_MALFORMED: "malformed",
}
REFRESH = 64
MAX_REPORTED = 12
MAX_FAILURES = 200

# clock enables of the unit, which bv_pwr drives in the engine
LANE_ENABLES = ("pwr_enq_s1_en", "pwr_rel_s1_en", "pwr_enq_s2_en", "pwr_rel_s2_en",
                "pwr_enq_s3_en", "pwr_rel_s3_en")
BATCH_ENABLES = ("pwr_batch_s1_en", "pwr_batch_s2_en", "pwr_batch_s3_en")
SET_ENABLES = ("pwr_group_en", "pwr_queue_en", "pwr_in_total_en", "pwr_out_total_en", "pwr_pool_en")
# chance per cycle and enable of an extra enabled cycle, and of a forced stretch
EXTRA_ENABLE = 0.05
FORCE_START = 1 / 3000


def env_int(name, default):
    return int(os.environ.get(name, default))


def describe(op):
    if op is None:
        return "-"
    text = "p%d.%d>p%d.%d len %d tag %d" % (op.in_port, op.prio, op.out_port, op.queue, op.length, op.tag)
    if isinstance(op, RelOp):
        text += " ect %d" % op.ect
    return text


class Record:
    __slots__ = ("edge", "enq", "rel", "verdicts", "responses", "cfg", "shape")

    def __init__(self, edge, enq, rel, verdicts, responses, cfg, shape):
        self.edge = edge
        self.enq = enq
        self.rel = rel
        self.verdicts = verdicts
        self.responses = responses
        self.cfg = cfg
        self.shape = shape

    def stimulus(self):
        return "batch %d (%s): enq0 %s, enq1 %s, rel0 %s, rel1 %s" % (
            self.edge, self.shape, describe(self.enq[0]), describe(self.enq[1]),
            describe(self.rel[0]), describe(self.rel[1]))


class Bench:
    def __init__(self, dut, seed, profile):
        self.dut = dut
        ports = env_int("BV_NUM_PORTS", 4)
        prios = env_int("BV_NUM_PRIOS", 8)
        cells = env_int("BV_NUM_CELLS", 16384)
        self.build = regs.build(ports, prios, cells)
        self.ports = ports
        self.prios = prios
        self.groups = self.build.NUM_GROUPS
        self.width = self.build.CNT_W
        self.limits = Limits(self.build)
        self.rng = random.Random(seed)
        self.profile = profile
        self.model = BvModel(ports, prios, cells)
        self.traffic = Traffic(random.Random(seed * 7919 + 1), self.build)
        self.pfc_ready = (1 << ports) - 1

        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.outputs = {}
        for name in list(FLAG_WIDTHS) + list(PAYLOAD_OUTPUTS):
            self.outputs[name] = getattr(dut, name)
        self.counter_layout = []
        group_index = [divmod(g, prios) for g in range(self.groups)]
        port_index = list(range(ports))
        # the last field says which set of touched indices changes the bus
        for bus, name, indices, kind in (
            ("acct_g_res_use", "g_res", group_index, 0), ("acct_g_sh_use", "g_sh", group_index, 0),
            ("acct_g_hr_use", "g_hr", group_index, 0), ("acct_q_res_use", "q_res", group_index, 1),
            ("acct_q_sh_use", "q_sh", group_index, 1), ("acct_in_total", "in_total", port_index, 2),
            ("acct_out_total", "out_total", port_index, 3), ("acct_in_sh_use", "sh_use_in", [None], None),
            ("acct_out_sh_use", "sh_use_out", [None], None), ("acct_hr_use", "hdrm_use", [None], None),
        ):
            self.counter_layout.append((bus, name, indices, getattr(dut, bus), kind))

        self.inputs = {}
        for prefix in ("top_enq", "top_rel"):
            for field in ("valid",) + tuple(field for field, _, _ in LANE_FIELDS):
                name = "%s_%s_s0" % (prefix, field)
                self.inputs[name] = getattr(dut, name)
        self.inputs["top_rel_ect_s0"] = dut.top_rel_ect_s0
        self.cfg_handles = {}
        self.driven = {}
        self.enables = {name: getattr(dut, name) for name in LANE_ENABLES + BATCH_ENABLES + SET_ENABLES}
        self.enable_widths = dict.fromkeys(LANE_ENABLES, 2)
        self.enable_widths.update(dict.fromkeys(BATCH_ENABLES + ("pwr_pool_en",), 1))
        self.enable_widths.update(pwr_group_en=self.groups, pwr_queue_en=self.groups,
                                  pwr_in_total_en=ports, pwr_out_total_en=ports)
        # own generator, so the enables leave the stimulus of a seed as it was
        self.enable_rng = random.Random(seed * 104729 + 3)
        self.lanes_seen = deque(maxlen=3)
        self.forced_until = -1

        self.cycle = 0
        self.records = {}
        self.history = deque(maxlen=8)
        self.touched = {}
        self.expected = None
        self.depth_end_pending = None
        self.prev_shared_use = 0
        self.cfg_active = Config(self.build)
        self.cfg_shadow = Config(self.build)
        self.fresh = True
        self.apb_pending = []
        self.apb_next = 0
        self.commit_due = None
        self.commit_rate = 1 / 150
        self.phase_end = 0
        self.stale = []

        self.failures = 0
        self.reports = []
        self.stats = Counter()
        self.splits = Counter()
        self.pairs = Counter()

    # setup

    def bind_cfg(self):
        """Configuration inputs of the unit, a subset of the active set's buses."""
        for name in self.cfg_active.buses():
            if hasattr(self.dut, name):
                self.cfg_handles[name] = getattr(self.dut, name)
        assert "cfg_shared_size" in self.cfg_handles, "the unit has no configuration inputs"

    def drive(self, name, handle, value):
        if self.driven.get(name) != value:
            handle.value = value
            self.driven[name] = value

    def drive_cfg(self):
        buses = self.cfg_active.bus_values
        if buses is None:
            buses = self.cfg_active.bus_values = self.cfg_active.buses()
        for name, handle in self.cfg_handles.items():
            self.drive(name, handle, buses[name])

    def drive_ops(self, enq, rel):
        rng = self.rng
        for prefix, ops in (("top_enq", enq), ("top_rel", rel)):
            valid = 0
            packed = {field: 0 for field, _, _ in LANE_FIELDS}
            for lane, op in enumerate(ops):
                if op is None:
                    # an empty lane carries noise
                    for field, _, width in LANE_FIELDS:
                        packed[field] |= rng.getrandbits(width) << (lane * width)
                    continue
                valid |= 1 << lane
                for field, attribute, width in LANE_FIELDS:
                    packed[field] |= getattr(op, attribute) << (lane * width)
            self.drive(prefix + "_valid_s0", self.inputs[prefix + "_valid_s0"], valid)
            for field, _, _ in LANE_FIELDS:
                name = "%s_%s_s0" % (prefix, field)
                self.drive(name, self.inputs[name], packed[field])
        ect = 0
        for lane, op in enumerate(rel):
            ect |= (op.ect if op is not None else rng.getrandbits(1)) << lane
        self.drive("top_rel_ect_s0", self.inputs["top_rel_ect_s0"], ect)

    def lane_state(self, enq, rel):
        """Valid lanes of a batch and the counter sets it can update three cycles later."""
        enq_mask = sum(1 << lane for lane, op in enumerate(enq) if op is not None)
        rel_mask = sum(1 << lane for lane, op in enumerate(rel) if op is not None)
        groups = queues = in_ports = out_ports = 0
        for op in tuple(enq) + tuple(rel):
            if op is None:
                continue
            if op.in_port < self.ports and op.prio < self.prios:
                groups |= 1 << (op.in_port * self.prios + op.prio)
                in_ports |= 1 << op.in_port
            if op.out_port < self.ports and op.queue < self.prios:
                queues |= 1 << (op.out_port * self.prios + op.queue)
                out_ports |= 1 << op.out_port
        return enq_mask, rel_mask, groups, queues, in_ports, out_ports

    def drive_enables_forced(self):
        for name, handle in self.enables.items():
            self.drive(name, handle, (1 << self.enable_widths[name]) - 1)

    def drive_enables(self, enq, rel):
        """Enables as bv_pwr forms them, each stage from the lanes of the stage before.

        An operation with an index outside the build never changes a counter, so
        it enables no counter set. Extra enabled cycles and forced stretches are
        mixed in, since they must not change anything.
        """
        seen = self.lanes_seen
        now = self.lane_state(enq, rel)
        idle = (0, 0, 0, 0, 0, 0)
        s1 = now
        s2 = seen[-1] if len(seen) >= 1 else idle
        s3 = seen[-2] if len(seen) >= 2 else idle
        s4 = seen[-3] if len(seen) >= 3 else idle
        seen.append(now)

        rng = self.enable_rng
        if self.forced_until < self.cycle and rng.random() < FORCE_START:
            self.forced_until = self.cycle + rng.randint(1, 200)
            self.stats["forced enable stretches"] += 1
        if self.cycle <= self.forced_until:
            self.drive_enables_forced()
            return
        values = {
            "pwr_enq_s1_en": s1[0], "pwr_rel_s1_en": s1[1],
            "pwr_enq_s2_en": s2[0], "pwr_rel_s2_en": s2[1],
            "pwr_enq_s3_en": s3[0], "pwr_rel_s3_en": s3[1],
            "pwr_batch_s1_en": int(bool(s1[0] | s1[1])),
            "pwr_batch_s2_en": int(bool(s2[0] | s2[1])),
            "pwr_batch_s3_en": int(bool(s3[0] | s3[1])),
            "pwr_group_en": s4[2], "pwr_queue_en": s4[3],
            "pwr_in_total_en": s4[4], "pwr_out_total_en": s4[5],
            "pwr_pool_en": int(bool(s4[0] | s4[1])),
        }
        for name, handle in self.enables.items():
            value = values[name]
            if rng.random() < EXTRA_ENABLE:
                value |= rng.getrandbits(self.enable_widths[name])
            self.drive(name, handle, value)

    async def start(self):
        self.bind_cfg()
        self.drive_ops((None, None), (None, None))
        self.drive_enables_forced()
        self.drive_cfg()
        # the clock starts only after a falling reset edge, so no flop or
        # checker sees a clock edge with its random initial state
        self.clk.value = 0
        self.rst_n.value = 1
        await Timer(1, unit="ns")
        self.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(self.clk, CLOCK_NS, unit="ns").start()
        await self.hold_reset(4)
        self.rst_n.value = 1

    async def hold_reset(self, cycles):
        # as in bv_pwr, every enable stays high up to the first edge after the release
        self.lanes_seen.clear()
        for _ in range(cycles):
            await FallingEdge(self.clk)
            self.check_reset_state()
            self.drive_ops((None, None), (None, None))
            self.drive_enables_forced()

    async def reset_midrun(self):
        """Assert the reset at a random point of a cycle, hold it, then release it."""
        await Timer(self.rng.randint(1, CLOCK_NS * 1000 - 1), unit="ps")
        self.rst_n.value = 0
        self.model.reset()
        self.records.clear()
        self.history.clear()
        self.touched.clear()
        self.expected = None
        self.depth_end_pending = None
        self.stale = [(flow, packet[0]) for flow, packets in self.traffic.flush() for packet in packets]
        self.cfg_active = Config(self.build)
        self.cfg_shadow = Config(self.build)
        self.fresh = True
        self.apb_pending = []
        self.commit_due = None
        self.drive_cfg()
        self.drive_ops((None, None), (None, None))
        self.stats["resets"] += 1
        await self.hold_reset(self.rng.randint(1, 5))
        self.rst_n.value = 1
        self.prev_shared_use = 0
        # the first batch after the release is the next cycle
        self.cycle += 1

    # per cycle

    def sample(self):
        return {name: int(handle.value) for name, handle in self.outputs.items()}

    def check_reset_state(self):
        seen = self.sample()
        for name in FLAG_WIDTHS:
            if seen[name]:
                self.fail("reset", "%s expected 0 seen %#x" % (name, seen[name]))
        for bus, _, _, handle, _ in self.counter_layout:
            value = int(handle.value)
            if value:
                self.fail("reset", "%s expected 0 seen %#x" % (bus, value))

    async def run(self, cycles):
        end = self.cycle + cycles
        while self.cycle < end and self.failures < MAX_FAILURES:
            await FallingEdge(self.clk)
            self.tick()

    def tick(self):
        edge = self.cycle
        seen = self.sample()
        counters = {bus: int(handle.value) for bus, _, _, handle, _ in self.counter_layout}

        commit = self.apb_edge(edge)
        if edge >= self.phase_end:
            self.new_phase(edge)
        enq, rel, books, shape = self.traffic.batch(self.profile)
        rel = self.add_stale(rel, books)
        self.drive_ops(enq, rel)
        self.drive_enables(enq, rel)
        if commit:
            self.drive_cfg()
        verdicts, responses = self.model.step(edge, enq=tuple(enq), rel=tuple(rel), pfc_ready=self.pfc_ready)
        self.traffic.retire(enq, verdicts, rel, responses, books)
        if any(enq) or any(rel):
            record = Record(edge, enq, rel, verdicts, responses, self.cfg_active, shape)
            self.records[edge] = record
            self.history.append(record)
        self.count_batch(enq, rel, verdicts, responses, shape)
        self.note_touched(edge, enq, rel)

        self.check_counters(edge, counters)
        self.check_depth_end(edge)
        record = self.records.pop(edge - 3, None)
        self.check_batch(edge, record, seen)
        self.prev_shared_use = self.model.counter("sh_use_in")
        self.cycle += 1

    # configuration

    def apb_edge(self, edge):
        """At most one APB access completes at an edge. Returns 1 when it is a commit."""
        model = self.model
        rng = self.rng
        if edge < self.apb_next:
            return 0
        if self.apb_pending:
            address, data = self.apb_pending.pop()
            assert model.apb_write(edge, address, data, 0xF) == 0, "model refused %#06x" % address
            self.apb_next = edge + rng.randint(2, 4)
            if not self.apb_pending:
                self.commit_due = edge + rng.choice((1, 2, 3, rng.randint(4, 40)))
            return 0
        if self.commit_due is not None and edge >= self.commit_due:
            assert model.apb_write(edge, regs.REG_COMMIT, 1 << regs.COMMIT_BIT, 0xF) == 0
            self.note_commit(self.cfg_active, self.cfg_shadow)
            self.cfg_active = self.cfg_shadow.copy()
            self.commit_due = None
            self.apb_next = edge + 2
            return 1
        if rng.random() < self.commit_rate:
            if self.fresh:
                new = random_config(rng, self.build, self.limits)
                labels = ["full"]
                self.fresh = False
            else:
                live = {"shared": model.counter("sh_use_in"), "hdrm": model.counter("hdrm_use")}
                new, labels = mutate(rng, self.cfg_shadow, self.limits, live)
            for label in labels:
                self.stats["change " + label] += 1
            writes = new.writes_from(self.cfg_shadow)
            rng.shuffle(writes)
            self.cfg_shadow = new
            if writes:
                self.apb_pending = writes
            else:
                self.commit_due = edge + 1
        return 0

    def note_commit(self, old, new):
        stats = self.stats
        stats["commits"] += 1
        if new.shared < self.model.exact("sh_use_in"):
            stats["commit shared pool below use"] += 1
        if new.hdrm < self.model.exact("hdrm_use"):
            stats["commit headroom pool below use"] += 1
        if new.g_alpha != old.g_alpha or new.q_alpha != old.q_alpha:
            stats["commit alpha change"] += 1
        if new.g_lossless != old.g_lossless or new.gsel != old.gsel:
            stats["commit group profile change"] += 1
        if any(new.g_reserve[p] < old.g_reserve[p] for p in range(regs.NUM_GPROF)):
            stats["commit reserve cut"] += 1

    def new_phase(self, edge):
        rng = self.rng
        cfg = self.cfg_active
        capacity = min(cfg.shared + cfg.hdrm + cfg.reserve_total(), self.build.NUM_CELLS)
        factor = rng.choice((0.0, 0.25, 0.6, 0.9, 1.1, 1.5))
        self.traffic.new_phase(int(capacity * factor))
        self.phase_end = edge + rng.randint(500, 5000)
        self.stats["phases"] += 1

    def add_stale(self, rel, books):
        """Replace a release with one of a packet admitted before the last reset."""
        if not self.stale or self.rng.random() > 0.2:
            return rel
        # lane 1 sees lane 0, so the tracked counts with lane 1's own take
        # added back say whether the stale release must fail
        (group, queue), length = self.stale.pop()
        traffic = self.traffic
        group_cells = traffic.group_cells[group]
        queue_cells = traffic.queue_cells[queue]
        if books[1] is not None:
            flow, taken = books[1]
            amount = sum(part for _, part in taken)
            group_cells += amount if flow[0] == group else 0
            queue_cells += amount if flow[1] == queue else 0
        if min(group_cells, queue_cells) >= length:
            return rel
        if books[1] is not None:
            traffic.put_back(*books[1])
            books[1] = None
        rel = list(rel)
        rel[1] = traffic.release_op(group, queue, length)
        self.stats["stale releases"] += 1
        return rel

    # checks

    def fail(self, where, what, context=""):
        self.failures += 1
        if len(self.reports) < MAX_REPORTED:
            text = "cycle %d %s: %s" % (self.cycle, where, what)
            if context:
                text += "\n    " + context
            self.reports.append(text)
            self.dut._log.error(text)

    def expected_counters(self, edge):
        """Counter buses as the model shows them in this cycle.

        Only the entries that batch edge - 4 can change are read again, and
        every entry is read every REFRESH cycles.
        """
        model = self.model
        width = self.width
        touched = self.touched.pop(edge - 4, None)
        full = self.expected is None or edge % REFRESH == 0
        if full:
            self.expected = {}
        mask = (1 << width) - 1
        for bus, name, indices, _, kind in self.counter_layout:
            if full:
                word = 0
                for slot in range(len(indices) - 1, -1, -1):
                    word = word << width | model.counter(name, indices[slot])
            elif kind is None:
                word = model.counter(name)
            elif touched:
                word = self.expected[bus]
                for slot in touched[kind]:
                    shift = slot * width
                    word = word & ~(mask << shift) | model.counter(name, indices[slot]) << shift
            else:
                continue
            self.expected[bus] = word
        return self.expected

    def note_touched(self, edge, enq, rel):
        groups, queues, in_ports, out_ports = set(), set(), set(), set()
        for op in list(enq) + list(rel):
            if op is not None and self.well_formed(op):
                groups.add(op.in_port * self.prios + op.prio)
                queues.add(op.out_port * self.prios + op.queue)
                in_ports.add(op.in_port)
                out_ports.add(op.out_port)
        if groups:
            self.touched[edge] = (groups, queues, in_ports, out_ports)

    def check_counters(self, edge, seen):
        expected = self.expected_counters(edge)
        mask = (1 << self.width) - 1
        for bus, name, indices, _, _ in self.counter_layout:
            if seen[bus] == expected[bus]:
                continue
            for slot, index in enumerate(indices):
                want = expected[bus] >> (slot * self.width) & mask
                got = seen[bus] >> (slot * self.width) & mask
                if want != got:
                    recent = [record.stimulus() for record in self.history if edge - 6 <= record.edge <= edge - 4]
                    self.fail("counters", "%s[%s] expected %d seen %d" % (bus, index, want, got),
                              "counts in this cycle include batch %d; last batches:\n      %s" % (
                                  edge - 4, "\n      ".join(recent)))

    def queue_depth(self, op):
        index = (op.out_port, op.queue)
        return self.model.counter("q_res", index) + self.model.counter("q_sh", index)

    def well_formed(self, op):
        return (op.length and op.in_port < self.ports and op.out_port < self.ports
                and op.prio < self.prios and op.queue < self.prios)

    def check_batch(self, edge, record, seen):
        expect = {name: [0, (1 << width) - 1] for name, width in FLAG_WIDTHS.items()}
        for name in PAYLOAD_OUTPUTS:
            expect[name] = [0, 0]

        def put(name, lane, width, value):
            entry = expect[name]
            entry[0] |= value << (lane * width)
            entry[1] |= ((1 << width) - 1) << (lane * width)

        depth_end = []
        if record is not None:
            cfg = record.cfg
            prios = self.prios
            for lane in (0, 1):
                op = record.enq[lane]
                if op is None:
                    continue
                verdict = record.verdicts[lane]
                put("adm_vrd_valid_s3", lane, 1, 1)
                put("adm_vrd_admit_s3", lane, 1, verdict.admit)
                put("adm_vrd_reason_s3", lane, regs.REASON_W, verdict.reason)
                put("adm_vrd_tag_s3", lane, regs.TAG_W, verdict.tag)
                if verdict.reason in (regs.RSN_DROP_THRESH, regs.RSN_DROP_POOL, regs.RSN_DROP_HDRM):
                    put("adm_drop_valid_s3", lane, 1, 1)
                    put("adm_drop_queue_s3", lane, self.build.QIDX_W, op.out_port * prios + op.queue)
                if verdict.reason == regs.RSN_DROP_HDRM:
                    put("adm_hovf_valid_s3", lane, 1, 1)
                    put("adm_hovf_group_s3", lane, self.build.GIDX_W, op.in_port * prios + op.prio)
                if verdict.reason == regs.RSN_MALFORMED:
                    put("adm_malformed_s3", lane, 1, 1)
            for lane in (0, 1):
                op = record.rel[lane]
                if op is None:
                    continue
                response = record.responses[lane]
                put("adm_rel_valid_s3", lane, 1, 1)
                put("adm_rel_ect_s3", lane, 1, op.ect)
                put("adm_rel_error_s3", lane, regs.RERR_W, response.error)
                put("adm_rel_tag_s3", lane, regs.TAG_W, response.tag)
                if response.error == regs.RERR_COUNT:
                    put("adm_relerr_valid_s3", lane, 1, 1)
                if response.error == regs.RERR_MALFORMED:
                    put("adm_malformed_s3", 2 + lane, 1, 1)
                    continue
                queue = op.out_port * prios + op.queue
                profile = cfg.qsel[queue]
                put("adm_rel_queue_s3", lane, self.build.QIDX_W, queue)
                put("adm_rel_curve_s3", lane, regs.CURVE_SEL_W, cfg.q_curve[profile])
                put("adm_rel_ecn_en_s3", lane, 1, cfg.q_ecn[profile])
                put("adm_rel_ewma_en_s3", lane, 1, cfg.q_ewma[profile])
                put("acct_rel_depth_s3", lane, self.width, self.queue_depth(op))
                depth_end.append((lane, op))
            if any(record.rel):
                put("adm_ewma_weight_s3", 0, regs.EWMA_WEIGHT_W, min(cfg.weight, regs.EWMA_WEIGHT_MAX))
            self.cover_split(record)

        bad = []
        for name, (value, mask) in expect.items():
            if seen[name] & mask != value:
                bad.append("%s expected %#x seen %#x (mask %#x)" % (name, value, seen[name] & mask, mask))
        if bad:
            context = record.stimulus() if record else "no batch %d" % (edge - 3)
            if record:
                context += "\n    model: %s %s" % (record.verdicts, record.responses)
                context += "\n    " + self.describe_state(record)
            self.fail("batch %d outputs" % (edge - 3), "; ".join(bad), context)
        if depth_end:
            self.depth_end_pending = (record, depth_end, seen["acct_rel_depth_end_s3"])

    def check_depth_end(self, edge):
        pending = self.depth_end_pending
        self.depth_end_pending = None
        if pending is None:
            return
        record, lanes, seen = pending
        mask = (1 << self.width) - 1
        for lane, op in lanes:
            want = self.queue_depth(op)
            got = seen >> (lane * self.width) & mask
            if want != got:
                self.fail("batch %d outputs" % record.edge,
                          "acct_rel_depth_end_s3 lane %d expected %d seen %d" % (lane, want, got),
                          record.stimulus())

    def describe_state(self, record):
        """Counts at the start of the batch and the configuration of its groups and queues."""
        model = self.model
        cfg = record.cfg
        parts = ["shared %d hdrm %d US(n-2) %d US %d UH %d" % (
            cfg.shared, cfg.hdrm, self.prev_shared_use, model.counter("sh_use_in"), model.counter("hdrm_use"))]
        seen = set()
        for op in list(record.enq) + list(record.rel):
            if op is None or not self.well_formed(op):
                continue
            group = op.in_port * self.prios + op.prio
            queue = op.out_port * self.prios + op.queue
            if ("g", group) not in seen:
                seen.add(("g", group))
                index = divmod(group, self.prios)
                gprof = cfg.gsel[group]
                parts.append("group %d: GR %d GS %d GH %d, profile %d reserve %d alpha %d lossless %d limit %d" % (
                    group, model.counter("g_res", index), model.counter("g_sh", index),
                    model.counter("g_hr", index), gprof, cfg.g_reserve[gprof], cfg.g_alpha[gprof],
                    cfg.g_lossless[gprof], cfg.g_limit[gprof]))
            if ("q", queue) not in seen:
                seen.add(("q", queue))
                index = divmod(queue, self.prios)
                qprof = cfg.qsel[queue]
                parts.append("queue %d: QR %d QS %d, profile %d reserve %d alpha %d" % (
                    queue, model.counter("q_res", index), model.counter("q_sh", index), qprof,
                    cfg.q_reserve[qprof], cfg.q_alpha[qprof]))
        return "; ".join(parts)

    # coverage

    def count_batch(self, enq, rel, verdicts, responses, shape):
        stats = self.stats
        stats["batches"] += 1
        if all(enq) and all(rel):
            stats["full 2+2 batches"] += 1
            flows = {(op.in_port, op.prio, op.out_port, op.queue) for op in list(enq) + list(rel)}
            if len(flows) == 1:
                stats["2+2 batches on one group and queue"] += 1
        for verdict in verdicts:
            if verdict is not None:
                stats["verdict " + VERDICT_NAMES[verdict.reason]] += 1
        for response in responses:
            if response is not None:
                stats["release error %d" % response.error] += 1

    def cover_split(self, record):
        """Bin enqueue lane 0's split when lane 1 is on its group.

        Runs in cycle n + 3, when the visible counts are those at the start of
        batch n and the previous cycle's shared use is the one of batch n - 2.
        """
        first, second = record.enq
        if first is None or second is None or not self.well_formed(first) or not self.well_formed(second):
            return
        if (first.in_port, first.prio) != (second.in_port, second.prio):
            return
        model = self.model
        cfg = record.cfg
        group = first.in_port * self.prios + first.prio
        index = (first.in_port, first.prio)
        length = first.length
        room = cfg.group_reserve(group) - model.counter("g_res", index)
        reserve_part = min(length, max(room, 0))
        remainder = length - reserve_part
        verdict = VERDICT_NAMES[record.verdicts[0].reason]
        if not cfg.group_lossless(group):
            kind = "lossy"
            parts = [name for name, size in (("reserve", reserve_part), ("shared", remainder)) if size]
        else:
            kind = "lossless"
            count_max = (1 << self.width) - 1
            free_lagged = max(cfg.shared - self.prev_shared_use, 0)
            free = max(cfg.shared - model.counter("sh_use_in"), 0)
            limit = threshold(free_lagged, cfg.group_alpha(group), count_max)
            shared = min(remainder, max(limit - model.counter("g_sh", index), 0), free)
            headroom = remainder - shared
            parts = [name for name, size in (("reserve", reserve_part), ("shared", shared),
                                             ("headroom", headroom)) if size]
        self.splits[(kind, "+".join(parts), verdict)] += 1
        self.pairs[(verdict, VERDICT_NAMES[record.verdicts[1].reason])] += 1

    def summary(self):
        log = self.dut._log
        for key in sorted(self.stats):
            log.info("%-40s %d", key, self.stats[key])
        for key in sorted(self.splits):
            log.info("lane 0 split %-36s %d", "/".join(key), self.splits[key])
        for key in sorted(self.pairs):
            log.info("same-group verdicts %-30s %d", "/".join(key), self.pairs[key])
        for shape, count in sorted(self.traffic.shapes.items()):
            log.info("shape %-34s %d", shape, count)


async def finish(bench, required_splits=()):
    bench.summary()
    problems = []
    if bench.traffic.mismatches:
        problems.append("release bookkeeping disagrees with the model %d times, first %s" % (
            len(bench.traffic.mismatches), bench.traffic.mismatches[0]))
    missing = [key for key in required_splits if not bench.splits[key]]
    if missing:
        problems.append("lane 0 split cases never seen: %s" % missing)
    if required_splits:
        missing = [key for key in REQUIRED_PAIRS if not bench.pairs[key]]
        if missing:
            problems.append("same-group verdict pairs never seen: %s" % missing)
    if bench.failures:
        problems.append("%d check failures, first:\n%s" % (bench.failures, "\n".join(bench.reports)))
    assert not problems, "\n".join(problems)


@cocotb.test()
async def full_rate(dut):
    """Two enqueues and two releases in every cycle with collisions and commits under traffic."""
    bench = Bench(dut, env_int("BV_SEED", 1), Profile())
    await bench.start()
    await bench.run(env_int("BV_CYCLES", 20000))
    required = REQUIRED_SPLITS if env_int("BV_REQUIRE_SPLITS", 0) else ()
    await finish(bench, required)


@cocotb.test()
async def mixed_lanes(dut):
    """Any combination of lanes, idle stretches and a faster commit rate."""
    bench = Bench(dut, env_int("BV_SEED", 2), Profile(enq_rate=0.6, rel_rate=0.6, malformed=0.04, over=0.08))
    bench.commit_rate = 1 / 60
    await bench.start()
    cycles = env_int("BV_CYCLES", 20000)
    done = 0
    while done < cycles:
        stretch = bench.rng.randint(200, 2000)
        if bench.rng.random() < 0.2:
            bench.profile = Profile(enq_rate=0.0, rel_rate=0.0)
            stretch = bench.rng.randint(1, 50)
        else:
            rate = bench.rng.choice((0.1, 0.5, 0.9))
            bench.profile = Profile(enq_rate=rate, rel_rate=bench.rng.choice((0.1, 0.5, 0.9)),
                                    malformed=0.04, over=0.08)
        await bench.run(min(stretch, cycles - done))
        done += stretch
    await finish(bench)


@cocotb.test()
async def reset_under_traffic(dut):
    """Full-rate traffic with resets at random points, and releases of packets from before each reset."""
    bench = Bench(dut, env_int("BV_SEED", 3), Profile())
    await bench.start()
    cycles = env_int("BV_CYCLES", 20000)
    resets = 4
    for _ in range(resets):
        await bench.run(cycles // (resets + 1))
        await bench.reset_midrun()
    await bench.run(cycles // (resets + 1))
    assert bench.stats["resets"] == resets
    await finish(bench)
