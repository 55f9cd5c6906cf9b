from collections import deque
from dataclasses import dataclass

try:
    from . import bv_regs as regs
except ImportError:
    import bv_regs as regs

# counts visible in cycle t include batches up to t - COUNTER_LAG
COUNTER_LAG = 4
# a mark is decided at S5 with its response, so it is counted two cycles later
MARK_LAG = 6

# BUILD.NUM_CELLS is given in units of 256 cells
BUILD_CELLS_UNIT = 256

PROB_MAX = (1 << regs.PROB_W) - 1
STAT_MAX = (1 << regs.STAT_W) - 1
# a read-to-clear value is matched against the counts of the cycles of its access, at most this many
# from the setup edge to the completing edge
APB_ACCESS_CYCLES = 8
# counts of past cycles are kept this far back
HISTORY_CYCLES = 16
ADDRESS_PRIOS = 1 << regs.PRIO_W
WORD_BYTES = regs.APB_DATA_W // 8

# visible counter arrays, addressed by code in the per-batch deltas
GR, GS, GH, QR, QS, IN_TOTAL, OUT_TOTAL, POOL, EWMA = range(9)
POOL_SHARED_IN, POOL_SHARED_OUT, POOL_HDRM = range(3)

COUNTER_NAMES = {
    "g_res": GR, "g_sh": GS, "g_hr": GH, "q_res": QR, "q_sh": QS,
    "q_ewma": EWMA, "in_total": IN_TOTAL, "out_total": OUT_TOTAL,
}
POOL_NAMES = {"sh_use_in": POOL_SHARED_IN, "sh_use_out": POOL_SHARED_OUT, "hdrm_use": POOL_HDRM}

ERROR_NAMES = ("hdrm_ovf", "rel_err", "malformed")
IRQ_BIT = {
    "hdrm_ovf": 1 << regs.IRQ_HDRM_OVF_BIT,
    "rel_err": 1 << regs.IRQ_REL_ERR_BIT,
    "malformed": 1 << regs.IRQ_MALFORMED_BIT,
}


@dataclass
class EnqOp:
    in_port: int
    prio: int
    out_port: int
    queue: int
    length: int
    tag: int


@dataclass
class RelOp:
    in_port: int
    prio: int
    out_port: int
    queue: int
    length: int
    ect: int
    tag: int


@dataclass(frozen=True)
class Verdict:
    tag: int
    admit: int
    reason: int


@dataclass(frozen=True)
class Response:
    tag: int
    mark: int
    error: int


def lfsr_step(word):
    return (word >> 1) ^ (regs.LFSR_POLY if word & 1 else 0)


_LEAP_TABLE = None


def lfsr_leap_table():
    global _LEAP_TABLE
    if _LEAP_TABLE is None:
        import numpy

        words = numpy.arange(1 << regs.PROB_W, dtype=numpy.uint32)
        for _ in range(regs.LFSR_LEAP):
            words = (words >> 1) ^ numpy.where(words & 1, regs.LFSR_POLY, 0).astype(numpy.uint32)
        _LEAP_TABLE = words.tolist()
    return _LEAP_TABLE


def threshold(free, alpha, count_max):
    if alpha < regs.ALPHA_ONE:
        return free >> (regs.ALPHA_ONE - alpha)
    return min(free << (alpha - regs.ALPHA_ONE), count_max)


def _field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def _slope_term(code):
    return (
        _field(code, regs.SLOPE_EN_BIT, 1),
        _field(code, regs.SLOPE_RIGHT_BIT, 1),
        _field(code, 0, regs.SLOPE_SHIFT_W),
    )


def curve_probability(curve, depth):
    knees, starts, slopes = curve
    if depth < knees[0]:
        return 0
    if depth >= knees[regs.NUM_SEGS]:
        return PROB_MAX
    segment = regs.NUM_SEGS - 1
    while knees[segment] > depth:
        segment -= 1
    offset = depth - knees[segment]
    rise = 0
    for enabled, right, shift in slopes[segment]:
        if enabled:
            rise += offset >> shift if right else offset << shift
    return min(starts[segment] + rise, PROB_MAX)


class _Config:
    """One decoded configuration set, rebuilt at every commit."""

    def __init__(self, values, model):
        prios = model.num_prios
        self.shared_pool = values[regs.REG_SHARED_POOL_SIZE]
        self.hdrm_pool = values[regs.REG_HDRM_POOL_SIZE]
        self.weight = min(values[regs.REG_EWMA_WEIGHT], regs.EWMA_WEIGHT_MAX)

        group_profiles = []
        for index in range(regs.NUM_GPROF):
            base = regs.REG_GPROF_BASE + regs.PROF_STRIDE * index
            control = values[base + regs.GPROF_CTRL]
            group_profiles.append((
                values[base + regs.GPROF_RESERVE],
                _field(control, regs.PROF_ALPHA_LSB, regs.ALPHA_W),
                _field(control, regs.GPROF_LOSSLESS_BIT, 1),
                values[base + regs.GPROF_HDRM_LIMIT],
                values[base + regs.GPROF_XON_OFFSET],
            ))

        queue_profiles = []
        for index in range(regs.NUM_QPROF):
            base = regs.REG_QPROF_BASE + regs.PROF_STRIDE * index
            control = values[base + regs.QPROF_CTRL]
            queue_profiles.append((
                values[base + regs.QPROF_RESERVE],
                _field(control, regs.PROF_ALPHA_LSB, regs.ALPHA_W),
                _field(control, regs.QPROF_ECN_EN_BIT, 1),
                _field(control, regs.QPROF_EWMA_EN_BIT, 1),
                _field(control, regs.QPROF_CURVE_LSB, regs.CURVE_SEL_W),
            ))

        self.curves = []
        for index in range(regs.NUM_CURVES):
            base = regs.REG_CURVE_BASE + regs.CURVE_STRIDE * index
            knees = [values[base + regs.CURVE_K0 + WORD_BYTES * k] for k in range(regs.NUM_SEGS + 1)]
            starts = [values[base + regs.CURVE_P0 + WORD_BYTES * k] for k in range(regs.NUM_SEGS)]
            slopes = []
            for k in range(regs.NUM_SEGS):
                code = values[base + regs.CURVE_SLOPE0 + WORD_BYTES * k]
                slopes.append((
                    _slope_term(_field(code, 0, regs.SLOPE_TERM_W)),
                    _slope_term(_field(code, regs.SLOPE_TERM1_LSB, regs.SLOPE_TERM_W)),
                ))
            self.curves.append((knees, starts, slopes))

        self.pfc_enable = []
        self.quanta = []
        self.refresh = []
        for port in range(model.num_ports):
            base = regs.REG_PFC_BASE + regs.PFC_STRIDE * port
            self.pfc_enable.append(_field(values[base + regs.PFC_CTRL], regs.PFC_ENABLE_BIT, 1))
            self.quanta.append(values[base + regs.PFC_QUANTA])
            self.refresh.append(values[base + regs.PFC_REFRESH])

        self.g_reserve, self.g_alpha, self.g_lossless, self.g_limit, self.g_xon = [], [], [], [], []
        self.q_reserve, self.q_alpha, self.q_ecn, self.q_ewma, self.q_curve = [], [], [], [], []
        for port in range(model.num_ports):
            group_select = values[regs.REG_GSEL_BASE + regs.SEL_STRIDE * port]
            queue_select = values[regs.REG_QSEL_BASE + regs.SEL_STRIDE * port]
            for prio in range(prios):
                reserve, alpha, lossless, limit, xon = group_profiles[
                    _field(group_select, regs.SEL_FIELD_STRIDE * prio, regs.PROF_SEL_W)]
                self.g_reserve.append(reserve)
                self.g_alpha.append(alpha)
                self.g_lossless.append(lossless)
                self.g_limit.append(limit)
                self.g_xon.append(xon)
                reserve, alpha, ecn, ewma, curve = queue_profiles[
                    _field(queue_select, regs.SEL_FIELD_STRIDE * prio, regs.PROF_SEL_W)]
                self.q_reserve.append(reserve)
                self.q_alpha.append(alpha)
                self.q_ecn.append(ecn)
                self.q_ewma.append(ewma)
                self.q_curve.append(self.curves[curve])

        self.eligible = [
            bool(self.g_lossless[group] and self.pfc_enable[group // prios])
            for group in range(model.num_groups)
        ]
        self.eligible_groups = frozenset(g for g, flag in enumerate(self.eligible) if flag)


class _Statistic:
    """Events of one statistic: all of them, those counted for reads, the sum of the reads and the cut.

    A read takes the events counted up to some cycle of its access, its cut. A read that returns STAT_MAX
    does not show which cycle that was, so the cut is kept as the range cut_lo to cut_hi of event counts,
    and the reads after it narrow the range. Events a read takes past STAT_MAX are lost, and the reads of
    a statistic add up to its total less those.
    """

    __slots__ = ("total", "counted", "cut_lo", "cut_hi", "read", "offset", "history")

    def __init__(self, size):
        self.total = [0] * size
        self.counted = [0] * size
        self.cut_lo = [0] * size
        self.cut_hi = [0] * size
        self.read = [0] * size
        # G_XOFF_CYCLES counts from the XOFF runs, and a preset moves it by an offset
        self.offset = [0] * size
        # counted increments by edge, slot to [[edge, amount], ...]
        self.history = {}

    def note(self, slot, edge, amount=1):
        history = self.history.get(slot)
        if history is None:
            history = self.history[slot] = []
        if history and history[-1][0] == edge:
            history[-1][1] += amount
        else:
            history.append([edge, amount])
            while history[0][0] <= edge - HISTORY_CYCLES:
                del history[0]

    def counted_at(self, slot, cycle):
        count = self.counted[slot]
        for edge, amount in self.history.get(slot, ()):
            if edge > cycle:
                count -= amount
        return count


class BvModel:
    def __init__(self, num_ports=4, num_prios=8, num_cells=16384):
        if not 1 <= num_ports <= 1 << regs.PORT_W:
            raise ValueError("num_ports outside the port field")
        if not 1 <= num_prios <= ADDRESS_PRIOS:
            raise ValueError("num_prios outside the priority field")
        self.num_ports = num_ports
        self.num_prios = num_prios
        self.num_cells = num_cells
        self.build = regs.build(num_ports, num_prios, num_cells)
        self.num_groups = self.build.NUM_GROUPS
        self.count_max = (1 << self.build.CNT_W) - 1
        self._leap = lfsr_leap_table()
        self._build_register_map()
        self.reset()

    # register map

    def _build_register_map(self):
        build = self.build
        count_mask = self.count_max
        prob_mask = PROB_MAX
        self._map = {}
        self._defaults = {}

        def shadow(address, mask, default=0):
            self._map[address] = ("shadow", mask)
            self._defaults[address] = default & mask

        self._map[regs.REG_ID] = ("const", regs.ID_VALUE)
        build_value = (
            (self.num_ports << regs.BUILD_PORTS_LSB)
            | (self.num_prios << regs.BUILD_PRIOS_LSB)
            | (build.CNT_W << regs.BUILD_CNT_W_LSB)
            | ((self.num_cells // BUILD_CELLS_UNIT) << regs.BUILD_CELLS_LSB)
        )
        self._map[regs.REG_BUILD] = ("const", build_value)
        self._map[regs.REG_COMMIT] = ("commit", 1 << regs.COMMIT_BIT)
        self._map[regs.REG_CTRL] = ("rw", 1 << regs.CTRL_CG_FORCE_BIT)
        irq_mask = (1 << regs.IRQ_W) - 1
        self._map[regs.REG_IRQ_STATUS] = ("w1c", irq_mask)
        self._map[regs.REG_IRQ_ENABLE] = ("rw", irq_mask)
        self._map[regs.REG_HDRM_OVF_COUNT] = ("error", "hdrm_ovf")
        self._map[regs.REG_REL_ERR_COUNT] = ("error", "rel_err")
        self._map[regs.REG_MALFORMED_COUNT] = ("error", "malformed")

        shadow(regs.REG_SHARED_POOL_SIZE, count_mask, self.num_cells)
        shadow(regs.REG_HDRM_POOL_SIZE, count_mask)
        shadow(regs.REG_EWMA_WEIGHT, (1 << regs.EWMA_WEIGHT_W) - 1)

        alpha_mask = ((1 << regs.ALPHA_W) - 1) << regs.PROF_ALPHA_LSB
        for index in range(regs.NUM_GPROF):
            base = regs.REG_GPROF_BASE + regs.PROF_STRIDE * index
            shadow(base + regs.GPROF_RESERVE, count_mask)
            shadow(base + regs.GPROF_CTRL, alpha_mask | (1 << regs.GPROF_LOSSLESS_BIT),
                   regs.ALPHA_ONE << regs.PROF_ALPHA_LSB)
            shadow(base + regs.GPROF_HDRM_LIMIT, count_mask)
            shadow(base + regs.GPROF_XON_OFFSET, count_mask)
        for index in range(regs.NUM_QPROF):
            base = regs.REG_QPROF_BASE + regs.PROF_STRIDE * index
            shadow(base + regs.QPROF_RESERVE, count_mask)
            control_mask = (
                alpha_mask
                | (1 << regs.QPROF_ECN_EN_BIT)
                | (1 << regs.QPROF_EWMA_EN_BIT)
                | (((1 << regs.CURVE_SEL_W) - 1) << regs.QPROF_CURVE_LSB)
            )
            shadow(base + regs.QPROF_CTRL, control_mask, regs.ALPHA_ONE << regs.PROF_ALPHA_LSB)
        slope_mask = ((1 << regs.SLOPE_TERM_W) - 1) | (((1 << regs.SLOPE_TERM_W) - 1) << regs.SLOPE_TERM1_LSB)
        for index in range(regs.NUM_CURVES):
            base = regs.REG_CURVE_BASE + regs.CURVE_STRIDE * index
            for k in range(regs.NUM_SEGS + 1):
                shadow(base + regs.CURVE_K0 + WORD_BYTES * k, count_mask)
            for k in range(regs.NUM_SEGS):
                shadow(base + regs.CURVE_P0 + WORD_BYTES * k, prob_mask)
                shadow(base + regs.CURVE_SLOPE0 + WORD_BYTES * k, slope_mask)

        select_mask = 0
        for prio in range(self.num_prios):
            select_mask |= ((1 << regs.PROF_SEL_W) - 1) << (regs.SEL_FIELD_STRIDE * prio)
        for port in range(self.num_ports):
            shadow(regs.REG_GSEL_BASE + regs.SEL_STRIDE * port, select_mask)
            shadow(regs.REG_QSEL_BASE + regs.SEL_STRIDE * port, select_mask)
            base = regs.REG_PFC_BASE + regs.PFC_STRIDE * port
            shadow(base + regs.PFC_CTRL, 1 << regs.PFC_ENABLE_BIT)
            shadow(base + regs.PFC_QUANTA, (1 << regs.QUANTA_W) - 1, (1 << regs.QUANTA_W) - 1)
            shadow(base + regs.PFC_REFRESH, (1 << regs.REFRESH_W) - 1)

        for port in range(self.num_ports):
            for prio in range(self.num_prios):
                slot = ADDRESS_PRIOS * port + prio
                index = port * self.num_prios + prio
                base = regs.REG_GCNT_BASE + regs.CNT_STRIDE * slot
                self._map[base + regs.GCNT_RESERVE_USE] = ("counter", (GR, index))
                self._map[base + regs.GCNT_SHARED_USE] = ("counter", (GS, index))
                self._map[base + regs.GCNT_HDRM_USE] = ("counter", (GH, index))
                self._map[base + regs.GCNT_STATE] = ("xoff", index)
                base = regs.REG_QCNT_BASE + regs.CNT_STRIDE * slot
                self._map[base + regs.QCNT_RESERVE_USE] = ("counter", (QR, index))
                self._map[base + regs.QCNT_SHARED_USE] = ("counter", (QS, index))
                self._map[base + regs.QCNT_EWMA] = ("counter", (EWMA, index))
                base = regs.REG_QSTAT_BASE + regs.STAT_STRIDE * slot
                self._map[base + regs.QSTAT_DROPS] = ("stat", ("q_drops", index))
                self._map[base + regs.QSTAT_MARKS] = ("stat", ("q_marks", index))
                base = regs.REG_GSTAT_BASE + regs.STAT_STRIDE * slot
                self._map[base + regs.GSTAT_XOFF_CYCLES] = ("stat", ("g_xoff_cycles", index))
                self._map[base + regs.GSTAT_HDRM_OVF] = ("stat", ("g_hdrm_ovf", index))
            base = regs.REG_PORT_TOTAL_BASE + regs.PORT_TOTAL_STRIDE * port
            self._map[base] = ("counter", (IN_TOTAL, port))
            self._map[base + WORD_BYTES] = ("counter", (OUT_TOTAL, port))
        self._map[regs.REG_SHARED_USE_IN] = ("counter", (POOL, POOL_SHARED_IN))
        self._map[regs.REG_SHARED_USE_OUT] = ("counter", (POOL, POOL_SHARED_OUT))
        self._map[regs.REG_HDRM_POOL_USE] = ("counter", (POOL, POOL_HDRM))

    # reset

    def reset(self):
        groups = self.num_groups
        ports = self.num_ports

        self._shadow = dict(self._defaults)
        self._cfg = _Config(self._shadow, self)
        self._cfg_prev = self._cfg
        self._ctrl = 0
        self._irq_status = 0
        self._irq_enable = 0

        self.gr = [0] * groups
        self.gs = [0] * groups
        self.gh = [0] * groups
        self.qr = [0] * groups
        self.qs = [0] * groups
        self.ewma = [0] * groups
        self.in_total = [0] * ports
        self.out_total = [0] * ports
        self.pool = [0, 0, 0]
        self._shared_lagged = 0

        self._visible = [
            [0] * groups, [0] * groups, [0] * groups, [0] * groups, [0] * groups,
            [0] * ports, [0] * ports, [0, 0, 0], [0] * groups,
        ]
        self._pipeline = deque()
        self._mark_pipeline = deque()

        self.lfsr = [regs.LFSR_SEED_0, regs.LFSR_SEED_1]

        self._xoff_state = [0] * groups
        self._xoff_next = [0] * groups
        self._pending = [0] * groups
        self._timer = [0] * groups
        self._pending_set = set()
        self._timer_set = set()
        self._change_set = set()
        self._xoff_groups = set()
        self._xoff_since = [0] * groups
        self._xoff_done = [0] * groups
        self._xoff_runs = [[] for _ in range(groups)]

        self._stats = {
            "q_drops": _Statistic(groups),
            "q_marks": _Statistic(groups),
            "g_hdrm_ovf": _Statistic(groups),
            "g_xoff_cycles": _Statistic(groups),
        }
        self._errors = {name: _Statistic(1) for name in ERROR_NAMES}

        self._edge = None

    # edges

    def _check_edge(self, edge):
        if self._edge is None:
            return
        expected = self._edge + 1
        if edge != expected:
            raise ValueError(f"edge {edge} out of order, expected {expected}")

    # APB

    def _decode(self, address):
        if address & 3 or not 0 <= address < 1 << regs.APB_ADDR_W:
            return None
        return self._map.get(address)

    def apb_write(self, edge, address, data, strb=0xF):
        self._check_edge(edge)
        entry = self._decode(address)
        if entry is None:
            return 1
        kind, argument = entry
        byte_mask = 0
        for lane in range(WORD_BYTES):
            if strb >> lane & 1:
                byte_mask |= 0xFF << (8 * lane)
        written = data & byte_mask

        if kind == "shadow":
            old = self._shadow[address]
            self._shadow[address] = ((old & ~byte_mask) | written) & argument
            return 0
        if kind == "commit":
            if written & argument:
                self._cfg = _Config(self._shadow, self)
            return 0
        if kind == "rw":
            if address == regs.REG_CTRL:
                self._ctrl = ((self._ctrl & ~byte_mask) | written) & argument
            else:
                self._irq_enable = ((self._irq_enable & ~byte_mask) | written) & argument
            return 0
        if kind == "w1c":
            self._irq_status &= ~(written & argument)
            return 0
        return 1

    def apb_read(self, edge, address):
        self._check_edge(edge)
        entry = self._decode(address)
        if entry is None:
            return 0, 1
        kind, argument = entry

        if kind == "const":
            return argument, 0
        if kind == "commit":
            return 0, 0
        if kind == "shadow":
            return self._shadow[address], 0
        if kind == "rw":
            return (self._ctrl if address == regs.REG_CTRL else self._irq_enable), 0
        if kind == "w1c":
            return self._irq_status, 0
        if kind == "counter":
            return self._counter_at(argument[0], argument[1], edge), 0
        if kind == "xoff":
            return self._xoff_state[argument] << regs.GSTATE_XOFF_BIT, 0
        if kind == "error":
            return self._read_clear(self._errors[argument], argument, 0, edge), 0
        name, index = argument
        return self._read_clear(self._stats[name], name, index, edge), 0

    def _counter_at(self, code, index, edge):
        value = self._visible[code][index]
        if self._pipeline and self._pipeline[0][0] <= edge - COUNTER_LAG:
            for entry_code, entry_index, amount in self._pipeline[0][1]:
                if entry_code == code and entry_index == index:
                    value = amount if code == EWMA else value + amount
        return value

    def _xoff_cycles_through(self, group, cycle):
        done = self._xoff_done[group]
        if self._xoff_state[group] and cycle >= self._xoff_since[group]:
            done += cycle - self._xoff_since[group] + 1
        for since, end in self._xoff_runs[group]:
            if end > cycle + 1:
                done -= end - max(since, cycle + 1)
        return done

    def _count_at(self, statistic, name, slot, cycle):
        if name == "g_xoff_cycles":
            return self._xoff_cycles_through(slot, cycle) + statistic.offset[slot]
        return statistic.counted_at(slot, cycle)

    def _unread_range(self, statistic, name, slot, cycle):
        count = self._count_at(statistic, name, slot, cycle)
        return (min(max(count - statistic.cut_hi[slot], 0), STAT_MAX),
                min(max(count - statistic.cut_lo[slot], 0), STAT_MAX))

    def _take(self, statistic, name, slot, value, first, last):
        """Move the cut for a read of value whose cut lies in one of the cycles first to last."""
        if not 0 <= value <= STAT_MAX:
            return False
        low = self._count_at(statistic, name, slot, first)
        high = self._count_at(statistic, name, slot, last)
        if value < STAT_MAX:
            cut_lo = max(statistic.cut_lo[slot] + value, low)
            cut_hi = min(statistic.cut_hi[slot] + value, high)
        else:
            # events counted after the cut stay for the next read, so the cut is open up to the last cycle
            cut_lo = max(statistic.cut_lo[slot] + STAT_MAX, low)
            cut_hi = high
        if cut_lo > cut_hi:
            return False
        statistic.cut_lo[slot] = cut_lo
        statistic.cut_hi[slot] = cut_hi
        statistic.read[slot] += value
        return True

    @staticmethod
    def _single(name, low, high):
        if low != high:
            raise ValueError(f"{name}: the cut of an earlier saturated read is still open, so a read has no "
                             "single value")
        return low

    def _read_clear(self, statistic, name, slot, edge):
        value = self._single(name, *self._unread_range(statistic, name, slot, edge - 1))
        self._take(statistic, name, slot, value, edge - 1, edge - 1)
        return value

    def rc_accept(self, edge, address, value, setup_edge=None):
        """Take a read-to-clear value observed on the bus instead of the model's own read.

        The read cuts at a cycle of its access, from its setup phase (the cycle that ends at setup_edge) to the
        cycle before its completing edge. Without setup_edge the longest access is assumed. Returns True when
        some such cut gives the value, and then moves the cut.
        """
        self._check_edge(edge)
        entry = self._decode(address)
        if entry is None or entry[0] not in ("error", "stat"):
            raise ValueError(f"{address:#06x} is not a read-to-clear register")
        kind, argument = entry
        if kind == "error":
            statistic, name, slot = self._errors[argument], argument, 0
        else:
            name, slot = argument
            statistic = self._stats[name]
        first = (edge - APB_ACCESS_CYCLES if setup_edge is None else setup_edge) - 1
        return self._take(statistic, name, slot, value, min(first, edge - 1), edge - 1)

    def _statistic(self, name, index):
        if index is None:
            return self._errors[name], 0
        return self._stats[name], self._index(index)

    def preset(self, name, index, value):
        """Set the unread count of a statistic or error counter, as a deposit into the engine's register does.

        Error counters take index None. Events not yet counted are added on top later, as in the engine. A cut
        left open by a saturated read is closed at its latest cycle.
        """
        if not 0 <= value <= STAT_MAX:
            raise ValueError(f"preset {value:#x} outside the 32-bit range")
        statistic, slot = self._statistic(name, index)
        cut = statistic.cut_hi[slot]
        change = value - (self._count_at(statistic, name, slot, self._cycle()) - cut)
        if name == "g_xoff_cycles":
            statistic.offset[slot] += change
        else:
            statistic.total[slot] += change
            statistic.counted[slot] += change
        statistic.cut_lo[slot] = cut

    def _cycle(self):
        return self._edge if self._edge is not None else -1

    # batch

    def step(self, edge, enq=(None, None), rel=(None, None), pfc_ready=0):
        self._check_edge(edge)
        self._edge = edge
        cfg = self._cfg
        prios = self.num_prios
        ports = self.num_ports
        gr, gs, gh, qr, qs = self.gr, self.gs, self.gh, self.qr, self.qs
        pool = self.pool
        delta = []
        events = []
        marks = []
        irq = 0
        verdicts = [None, None]
        responses = [None, None]
        port_mask = (1 << regs.PORT_W) - 1
        prio_mask = (1 << regs.PRIO_W) - 1
        length_mask = (1 << regs.LEN_W) - 1
        tag_mask = (1 << regs.TAG_W) - 1
        shared_at_start = pool[POOL_SHARED_IN]

        # releases against the state at the start of the batch
        returns = []
        ewma_queues = None
        for lane in (0, 1):
            op = rel[lane]
            if op is None:
                continue
            in_port = op.in_port & port_mask
            prio = op.prio & prio_mask
            out_port = op.out_port & port_mask
            queue = op.queue & prio_mask
            length = op.length & length_mask
            tag = op.tag & tag_mask
            if length == 0 or in_port >= ports or out_port >= ports or prio >= prios or queue >= prios:
                responses[lane] = Response(tag, 0, regs.RERR_MALFORMED)
                self._errors["malformed"].total[0] += 1
                events.append(("malformed", 0))
                irq |= IRQ_BIT["malformed"]
                continue
            group = in_port * prios + prio
            qindex = out_port * prios + queue
            group_hdrm, group_shared, group_reserve = gh[group], gs[group], gr[group]
            queue_shared, queue_reserve = qs[qindex], qr[qindex]
            for r_group, r_queue, _, _, _, r_gh, r_gs, r_gr, r_qs, r_qr in returns:
                if r_group == group:
                    group_hdrm -= r_gh
                    group_shared -= r_gs
                    group_reserve -= r_gr
                if r_queue == qindex:
                    queue_shared -= r_qs
                    queue_reserve -= r_qr
            if length > group_hdrm + group_shared + group_reserve or length > queue_shared + queue_reserve:
                responses[lane] = Response(tag, 0, regs.RERR_COUNT)
                self._errors["rel_err"].total[0] += 1
                events.append(("rel_err", 0))
                irq |= IRQ_BIT["rel_err"]
                continue
            part_hdrm = min(length, group_hdrm)
            part_shared = min(length - part_hdrm, group_shared)
            part_reserve = length - part_hdrm - part_shared
            part_queue_shared = min(length, queue_shared)
            returns.append((
                group, qindex, in_port, out_port, length, part_hdrm, part_shared, part_reserve,
                part_queue_shared, length - part_queue_shared,
            ))

            mark = 0
            if op.ect & 1 and cfg.q_ecn[qindex]:
                if cfg.q_ewma[qindex]:
                    depth = self.ewma[qindex] >> regs.EWMA_FRAC
                else:
                    depth = qr[qindex] + qs[qindex]
                probability = curve_probability(cfg.q_curve[qindex], depth)
                word = self.lfsr[lane]
                mark = 1 if word <= probability else 0
                self.lfsr[lane] = self._leap[word]
                if mark:
                    self._stats["q_marks"].total[qindex] += 1
                    marks.append(qindex)
            if cfg.q_ewma[qindex]:
                if ewma_queues is None:
                    ewma_queues = []
                if qindex not in ewma_queues:
                    ewma_queues.append(qindex)
            responses[lane] = Response(tag, mark, regs.RERR_NONE)

        # enqueues, lane 1 after lane 0
        if enq[0] is not None or enq[1] is not None:
            free_lagged = cfg.shared_pool - self._shared_lagged
            if free_lagged < 0:
                free_lagged = 0
            count_max = self.count_max
            for lane in (0, 1):
                op = enq[lane]
                if op is None:
                    continue
                in_port = op.in_port & port_mask
                prio = op.prio & prio_mask
                out_port = op.out_port & port_mask
                queue = op.queue & prio_mask
                length = op.length & length_mask
                tag = op.tag & tag_mask
                if length == 0 or in_port >= ports or out_port >= ports or prio >= prios or queue >= prios:
                    verdicts[lane] = Verdict(tag, 0, regs.RSN_MALFORMED)
                    self._errors["malformed"].total[0] += 1
                    events.append(("malformed", 0))
                    irq |= IRQ_BIT["malformed"]
                    continue
                group = in_port * prios + prio
                qindex = out_port * prios + queue

                room = cfg.g_reserve[group] - gr[group]
                reserve_part = min(length, room) if room > 0 else 0
                remainder = length - reserve_part
                room = cfg.q_reserve[qindex] - qr[qindex]
                queue_reserve_part = min(length, room) if room > 0 else 0
                excess = length - queue_reserve_part
                free = cfg.shared_pool - pool[POOL_SHARED_IN]
                if free < 0:
                    free = 0

                shared_part = remainder
                hdrm_part = 0
                if cfg.g_lossless[group]:
                    group_threshold = threshold(free_lagged, cfg.g_alpha[group], count_max)
                    room = group_threshold - gs[group]
                    shared_part = min(remainder, room if room > 0 else 0, free)
                    hdrm_part = remainder - shared_part
                    free_hdrm = cfg.hdrm_pool - pool[POOL_HDRM]
                    if hdrm_part == 0 or (gh[group] + hdrm_part <= cfg.g_limit[group] and hdrm_part <= free_hdrm):
                        reason = regs.RSN_ADMIT
                    else:
                        reason = regs.RSN_DROP_HDRM
                else:
                    if excess and qs[qindex] + excess > threshold(free_lagged, cfg.q_alpha[qindex], count_max):
                        reason = regs.RSN_DROP_THRESH
                    elif remainder > free:
                        reason = regs.RSN_DROP_POOL
                    else:
                        reason = regs.RSN_ADMIT

                if reason != regs.RSN_ADMIT:
                    verdicts[lane] = Verdict(tag, 0, reason)
                    self._stats["q_drops"].total[qindex] += 1
                    events.append(("q_drops", qindex))
                    if reason == regs.RSN_DROP_HDRM:
                        self._stats["g_hdrm_ovf"].total[group] += 1
                        events.append(("g_hdrm_ovf", group))
                        self._errors["hdrm_ovf"].total[0] += 1
                        events.append(("hdrm_ovf", 0))
                        irq |= IRQ_BIT["hdrm_ovf"]
                    continue

                verdicts[lane] = Verdict(tag, 1, regs.RSN_ADMIT)
                gr[group] += reserve_part
                gs[group] += shared_part
                gh[group] += hdrm_part
                qr[qindex] += queue_reserve_part
                qs[qindex] += excess
                self.in_total[in_port] += length
                self.out_total[out_port] += length
                pool[POOL_SHARED_IN] += shared_part
                pool[POOL_SHARED_OUT] += excess
                pool[POOL_HDRM] += hdrm_part
                if reserve_part:
                    delta.append((GR, group, reserve_part))
                if shared_part:
                    delta.append((GS, group, shared_part))
                    delta.append((POOL, POOL_SHARED_IN, shared_part))
                if hdrm_part:
                    delta.append((GH, group, hdrm_part))
                    delta.append((POOL, POOL_HDRM, hdrm_part))
                if queue_reserve_part:
                    delta.append((QR, qindex, queue_reserve_part))
                if excess:
                    delta.append((QS, qindex, excess))
                    delta.append((POOL, POOL_SHARED_OUT, excess))
                delta.append((IN_TOTAL, in_port, length))
                delta.append((OUT_TOTAL, out_port, length))

        # releases take effect at the end of the batch
        for group, qindex, in_port, out_port, length, part_hdrm, part_shared, part_reserve, part_qs, part_qr in returns:
            gr[group] -= part_reserve
            gs[group] -= part_shared
            gh[group] -= part_hdrm
            qr[qindex] -= part_qr
            qs[qindex] -= part_qs
            self.in_total[in_port] -= length
            self.out_total[out_port] -= length
            pool[POOL_SHARED_IN] -= part_shared
            pool[POOL_SHARED_OUT] -= part_qs
            pool[POOL_HDRM] -= part_hdrm
            if part_reserve:
                delta.append((GR, group, -part_reserve))
            if part_shared:
                delta.append((GS, group, -part_shared))
                delta.append((POOL, POOL_SHARED_IN, -part_shared))
            if part_hdrm:
                delta.append((GH, group, -part_hdrm))
                delta.append((POOL, POOL_HDRM, -part_hdrm))
            if part_qr:
                delta.append((QR, qindex, -part_qr))
            if part_qs:
                delta.append((QS, qindex, -part_qs))
                delta.append((POOL, POOL_SHARED_OUT, -part_qs))
            delta.append((IN_TOTAL, in_port, -length))
            delta.append((OUT_TOTAL, out_port, -length))

        # one EWMA update per released queue
        if ewma_queues:
            gain = regs.EWMA_FRAC - cfg.weight
            for qindex in ewma_queues:
                average = self.ewma[qindex]
                average += (qr[qindex] + qs[qindex] - (average >> regs.EWMA_FRAC)) << gain
                self.ewma[qindex] = average
                delta.append((EWMA, qindex, average))

        # the use left by batch n - 1 feeds the thresholds of batch n + 1
        self._shared_lagged = shared_at_start

        if delta or events or irq:
            self._pipeline.append((edge, delta, events, irq))
        if marks:
            self._mark_pipeline.append((edge, marks))

        flipped = self._pfc_edge(edge, pfc_ready)
        self._advance_visible(edge, flipped)
        self._cfg_prev = cfg
        return verdicts, responses

    # visibility and PFC

    def _advance_visible(self, edge, flipped):
        cfg = self._cfg
        visible = self._visible
        dirty = flipped
        all_dirty = cfg is not self._cfg_prev
        while self._pipeline and self._pipeline[0][0] <= edge - COUNTER_LAG:
            _, delta, events, irq = self._pipeline.popleft()
            for code, index, amount in delta:
                if code == EWMA:
                    visible[EWMA][index] = amount
                    continue
                visible[code][index] += amount
                if code == GS or code == GH:
                    dirty.add(index)
                elif code == POOL and index == POOL_SHARED_IN:
                    all_dirty = True
            for name, index in events:
                statistic = self._errors[name] if name in self._errors else self._stats[name]
                statistic.counted[index] += 1
                statistic.note(index, edge)
            self._irq_status |= irq
        marks = self._stats["q_marks"]
        while self._mark_pipeline and self._mark_pipeline[0][0] <= edge - MARK_LAG:
            for qindex in self._mark_pipeline.popleft()[1]:
                marks.counted[qindex] += 1
                marks.note(qindex, edge)

        # xoff of cycle t, seen as X from edge t + 1
        xoff_state = self._xoff_state
        xoff_next = self._xoff_next
        if all_dirty:
            candidates = cfg.eligible_groups | self._xoff_groups
        else:
            candidates = dirty
        if not candidates:
            return
        eligible = cfg.eligible
        free = cfg.shared_pool - visible[POOL][POOL_SHARED_IN]
        if free < 0:
            free = 0
        shared = visible[GS]
        hdrm = visible[GH]
        change = self._change_set
        for group in candidates:
            state = xoff_state[group]
            if not eligible[group]:
                value = 0
            elif hdrm[group] > 0:
                value = 1
            else:
                group_shared = shared[group]
                group_threshold = threshold(free, cfg.g_alpha[group], self.count_max)
                if group_shared > 0 and group_shared >= group_threshold:
                    value = 1
                elif state:
                    level = group_threshold - cfg.g_xon[group]
                    value = 0 if group_shared == 0 or group_shared < level else 1
                else:
                    value = 0
            xoff_next[group] = value
            if value != state:
                change.add(group)
            else:
                change.discard(group)

    def _pfc_edge(self, edge, ready):
        change = self._change_set
        pending_set = self._pending_set
        timer_set = self._timer_set
        if not (change or pending_set or timer_set):
            return set()
        prios = self.num_prios
        refresh = self._cfg_prev.refresh
        pending = self._pending
        timer = self._timer
        xoff_state = self._xoff_state
        xoff_next = self._xoff_next
        touched = change | pending_set | timer_set
        for group in touched:
            port = group // prios
            was_pending = pending[group]
            state = xoff_state[group]
            count = timer[group]
            take = was_pending and (ready >> port) & 1
            expire = state and count == 1 and not take
            new_state = xoff_next[group]
            now_pending = 1 if ((was_pending and not take) or new_state != state or expire) else 0
            if take and state:
                count = refresh[port]
            elif state and count > 0:
                count -= 1
            timer[group] = count
            pending[group] = now_pending
            if now_pending:
                pending_set.add(group)
            else:
                pending_set.discard(group)
            if new_state != state:
                if new_state:
                    self._xoff_since[group] = edge
                    self._xoff_groups.add(group)
                else:
                    self._xoff_done[group] += edge - self._xoff_since[group]
                    self._xoff_groups.discard(group)
                    runs = self._xoff_runs[group]
                    runs.append((self._xoff_since[group], edge))
                    while runs[0][1] <= edge - HISTORY_CYCLES:
                        del runs[0]
                xoff_state[group] = new_state
            if new_state and count > 0:
                timer_set.add(group)
            else:
                timer_set.discard(group)
        flipped = set(change)
        change.clear()
        return flipped

    # observation

    def pfc_presented(self, port):
        classes = [0] * regs.PFC_CLASSES
        if not 0 <= port < self.num_ports:
            return 0, 0, classes
        class_enable = 0
        base = port * self.num_prios
        quanta = self._cfg.quanta[port]
        for prio in range(self.num_prios):
            if self._pending[base + prio]:
                class_enable |= 1 << prio
                if self._xoff_state[base + prio]:
                    classes[prio] = quanta
        return (1 if class_enable else 0), class_enable, classes

    def _index(self, index):
        port, prio = index
        if not (0 <= port < self.num_ports and 0 <= prio < self.num_prios):
            raise IndexError(f"{index} outside the build")
        return port * self.num_prios + prio

    def counter(self, name, index=None):
        if name == "g_xoff":
            return self._xoff_state[self._index(index)]
        if name in POOL_NAMES:
            return self._visible[POOL][POOL_NAMES[name]]
        code = COUNTER_NAMES[name]
        if code in (IN_TOTAL, OUT_TOTAL):
            if not 0 <= index < self.num_ports:
                raise IndexError(f"port {index} outside the build")
            return self._visible[code][index]
        return self._visible[code][self._index(index)]

    def exact(self, name, index=None):
        """Counter as left by the last batch, without the visibility lag."""
        if name in POOL_NAMES:
            return self.pool[POOL_NAMES[name]]
        table = {
            "g_res": self.gr, "g_sh": self.gs, "g_hr": self.gh, "q_res": self.qr,
            "q_sh": self.qs, "q_ewma": self.ewma, "in_total": self.in_total,
            "out_total": self.out_total,
        }[name]
        if name in ("in_total", "out_total"):
            return table[index]
        return table[self._index(index)]

    def stat(self, name, index):
        """Events of a statistic that its reads add up to: every event less those lost by saturated reads."""
        statistic, slot = self._statistic(name, index)
        if name == "g_xoff_cycles":
            total = self._count_at(statistic, name, slot, self._cycle())
        else:
            total = statistic.total[slot]
        return total - (statistic.cut_lo[slot] - statistic.read[slot])

    def errors(self, name):
        return self.stat(name, None)

    def counted(self, name, index=None):
        """Events of a statistic or error counter counted so far, read or not. Error counters take index None."""
        statistic, slot = self._statistic(name, index)
        return self._count_at(statistic, name, slot, self._cycle())

    def unread_range(self, name, index=None):
        """Least and most that a read of a statistic or error counter completing at the next edge returns.

        The two differ only while the cut of a saturated read is open.
        """
        statistic, slot = self._statistic(name, index)
        return self._unread_range(statistic, name, slot, self._cycle())

    def unread(self, name, index=None):
        """What a read of a statistic or error counter completing at the next edge returns."""
        return self._single(name, *self.unread_range(name, index))

    def irq_status(self):
        return self._irq_status

    def irq_enable(self):
        return self._irq_enable

    def irq(self):
        return 1 if self._irq_status & self._irq_enable else 0

    def probability(self, curve, depth):
        return curve_probability(self._cfg.curves[curve], depth)
