import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFS = ROOT / "rtl" / "include" / "bv_defs.vh"

_LOCALPARAM = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"\d*'([hdbo])([0-9a-fA-F_]+)")
_RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}


def parse_defs(path=DEFS):
    values = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("//", 1)[0]
        match = _LOCALPARAM.match(line)
        if not match:
            continue
        name, expr = match.group(1), match.group(2).strip()
        expr = _SIZED.sub(lambda m: str(int(m.group(2).replace("_", ""), _RADIX[m.group(1)])), expr)
        try:
            values[name] = int(eval(expr, {"__builtins__": {}}, dict(values)))
        except Exception:
            # derived from build parameters, computed per build below
            pass
    return values


def _load():
    try:
        from model import bv_regs
    except ImportError:
        return parse_defs()
    for attr in ("DEFS", "defs", "VALUES", "values"):
        table = getattr(bv_regs, attr, None)
        if isinstance(table, dict) and "REG_ID" in table:
            return dict(table)
    return parse_defs()


D = _load()

# register kinds
RO, RW, WO, W1C, RC = "RO", "RW", "WO", "W1C", "RC"


class RegMap:
    def __init__(self, ports, prios, cells):
        self.ports = ports
        self.prios = prios
        self.cells = cells
        self.cnt_w = (cells).bit_length()
        self.cnt_mask = (1 << self.cnt_w) - 1
        self.num_stat = 4 * ports * prios

    # addresses
    def gprof(self, profile, field):
        return D["REG_GPROF_BASE"] + D["PROF_STRIDE"] * profile + D["GPROF_" + field]

    def qprof(self, profile, field):
        return D["REG_QPROF_BASE"] + D["PROF_STRIDE"] * profile + D["QPROF_" + field]

    def curve_k(self, curve, k):
        return D["REG_CURVE_BASE"] + D["CURVE_STRIDE"] * curve + D["CURVE_K0"] + 4 * k

    def curve_p(self, curve, i):
        return D["REG_CURVE_BASE"] + D["CURVE_STRIDE"] * curve + D["CURVE_P0"] + 4 * i

    def curve_slope(self, curve, i):
        return D["REG_CURVE_BASE"] + D["CURVE_STRIDE"] * curve + D["CURVE_SLOPE0"] + 4 * i

    def gsel(self, port):
        return D["REG_GSEL_BASE"] + D["SEL_STRIDE"] * port

    def qsel(self, port):
        return D["REG_QSEL_BASE"] + D["SEL_STRIDE"] * port

    def pfc(self, port, field):
        return D["REG_PFC_BASE"] + D["PFC_STRIDE"] * port + D["PFC_" + field]

    @staticmethod
    def index(port, prio):
        return D["PFC_CLASSES"] * port + prio

    def gcnt(self, port, prio, field):
        return D["REG_GCNT_BASE"] + D["CNT_STRIDE"] * self.index(port, prio) + D["GCNT_" + field]

    def qcnt(self, port, queue, field):
        return D["REG_QCNT_BASE"] + D["CNT_STRIDE"] * self.index(port, queue) + D["QCNT_" + field]

    def in_total(self, port):
        return D["REG_PORT_TOTAL_BASE"] + D["PORT_TOTAL_STRIDE"] * port

    def out_total(self, port):
        return D["REG_PORT_TOTAL_BASE"] + D["PORT_TOTAL_STRIDE"] * port + 4

    def qstat(self, port, queue, field):
        return D["REG_QSTAT_BASE"] + D["STAT_STRIDE"] * self.index(port, queue) + D["QSTAT_" + field]

    def gstat(self, port, prio, field):
        return D["REG_GSTAT_BASE"] + D["STAT_STRIDE"] * self.index(port, prio) + D["GSTAT_" + field]

    # tables
    def groups(self):
        return [(p, i) for p in range(self.ports) for i in range(self.prios)]

    def live_counters(self):
        """(address, model counter name, index) of every live counter in the build."""
        rows = []
        for p, i in self.groups():
            rows.append((self.gcnt(p, i, "RESERVE_USE"), "g_res", (p, i)))
            rows.append((self.gcnt(p, i, "SHARED_USE"), "g_sh", (p, i)))
            rows.append((self.gcnt(p, i, "HDRM_USE"), "g_hr", (p, i)))
            rows.append((self.gcnt(p, i, "STATE"), "g_xoff", (p, i)))
        for p, q in self.groups():
            rows.append((self.qcnt(p, q, "RESERVE_USE"), "q_res", (p, q)))
            rows.append((self.qcnt(p, q, "SHARED_USE"), "q_sh", (p, q)))
            rows.append((self.qcnt(p, q, "EWMA"), "q_ewma", (p, q)))
        for p in range(self.ports):
            rows.append((self.in_total(p), "in_total", p))
            rows.append((self.out_total(p), "out_total", p))
        rows.append((D["REG_SHARED_USE_IN"], "sh_use_in", None))
        rows.append((D["REG_SHARED_USE_OUT"], "sh_use_out", None))
        rows.append((D["REG_HDRM_POOL_USE"], "hdrm_use", None))
        return rows

    def statistics(self):
        """(address, model statistic name, index) of every statistic and error counter."""
        rows = []
        for p, q in self.groups():
            rows.append((self.qstat(p, q, "DROPS"), "q_drops", (p, q)))
            rows.append((self.qstat(p, q, "MARKS"), "q_marks", (p, q)))
        for p, i in self.groups():
            rows.append((self.gstat(p, i, "XOFF_CYCLES"), "g_xoff_cycles", (p, i)))
            rows.append((self.gstat(p, i, "HDRM_OVF"), "g_hdrm_ovf", (p, i)))
        rows.append((D["REG_HDRM_OVF_COUNT"], "hdrm_ovf", None))
        rows.append((D["REG_REL_ERR_COUNT"], "rel_err", None))
        rows.append((D["REG_MALFORMED_COUNT"], "malformed", None))
        return rows

    def rc_addresses(self):
        return {address for address, _, _ in self.statistics()}

    def config_registers(self):
        """(address, name) of every shadowed register in the build."""
        rows = [
            (D["REG_SHARED_POOL_SIZE"], "SHARED_POOL_SIZE"),
            (D["REG_HDRM_POOL_SIZE"], "HDRM_POOL_SIZE"),
            (D["REG_EWMA_WEIGHT"], "EWMA_WEIGHT"),
        ]
        for g in range(D["NUM_GPROF"]):
            for field in ("RESERVE", "CTRL", "HDRM_LIMIT", "XON_OFFSET"):
                rows.append((self.gprof(g, field), "GPROF%d_%s" % (g, field)))
        for q in range(D["NUM_QPROF"]):
            for field in ("RESERVE", "CTRL"):
                rows.append((self.qprof(q, field), "QPROF%d_%s" % (q, field)))
        for c in range(D["NUM_CURVES"]):
            for k in range(D["NUM_SEGS"] + 1):
                rows.append((self.curve_k(c, k), "CURVE%d_K%d" % (c, k)))
            for i in range(D["NUM_SEGS"]):
                rows.append((self.curve_p(c, i), "CURVE%d_P%d" % (c, i)))
            for i in range(D["NUM_SEGS"]):
                rows.append((self.curve_slope(c, i), "CURVE%d_SLOPE%d" % (c, i)))
        for p in range(self.ports):
            rows.append((self.gsel(p), "GSEL%d" % p))
            rows.append((self.qsel(p), "QSEL%d" % p))
            for field in ("CTRL", "QUANTA", "REFRESH"):
                rows.append((self.pfc(p, field), "PFC%d_%s" % (p, field)))
        return rows

    def global_registers(self):
        return [
            (D["REG_ID"], "ID", RO),
            (D["REG_BUILD"], "BUILD", RO),
            (D["REG_COMMIT"], "COMMIT", WO),
            (D["REG_CTRL"], "CTRL", RW),
            (D["REG_IRQ_STATUS"], "IRQ_STATUS", W1C),
            (D["REG_IRQ_ENABLE"], "IRQ_ENABLE", RW),
            (D["REG_HDRM_OVF_COUNT"], "HDRM_OVF_COUNT", RC),
            (D["REG_REL_ERR_COUNT"], "REL_ERR_COUNT", RC),
            (D["REG_MALFORMED_COUNT"], "MALFORMED_COUNT", RC),
        ]

    def all_registers(self):
        """(address, name, kind) of every register in the build."""
        rows = list(self.global_registers())
        rows += [(address, name, RW) for address, name in self.config_registers()]
        rows += [(address, "%s%s" % (name, index), RO) for address, name, index in self.live_counters()]
        for address, name, index in self.statistics():
            if index is not None:
                rows.append((address, "%s%s" % (name, index), RC))
        return rows

    def out_of_build(self):
        """Addresses of block entries outside the build (ports and priorities)."""
        rows = []
        for p in range(self.ports, 8):
            rows += [self.gsel(p), self.qsel(p), self.pfc(p, "CTRL"), self.pfc(p, "QUANTA"),
                     self.pfc(p, "REFRESH"), self.in_total(p), self.out_total(p)]
        for p in range(8):
            for i in range(8):
                if p < self.ports and i < self.prios:
                    continue
                rows += [self.gcnt(p, i, "RESERVE_USE"), self.gcnt(p, i, "STATE"),
                         self.qcnt(p, i, "SHARED_USE"), self.qcnt(p, i, "EWMA"),
                         self.qstat(p, i, "DROPS"), self.gstat(p, i, "HDRM_OVF")]
        return rows
